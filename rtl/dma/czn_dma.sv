// DMA: AXI4 manager with independent load and store engines
//
// The load engine moves DRAM tensors into the scratchpad and the store engine
// moves them back, each with its own walkers, realigners, packing and
// transpose stages. Both share the AXI channels with the command unit's
// descriptor reads and completion writes through the read and write muxes,
// which also hold the 16-burst limit of each direction.
module czn_dma
  import czn_pkg::*;
#(
    parameter czn_build_e BUILD = CZN_BUILD_SMALL
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    // AXI4 manager
    output logic        [                    AXI_ID_W-1:0] m_axi_awid,
    output logic        [                  AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic        [                   AXI_LEN_W-1:0] m_axi_awlen,
    output logic        [                             2:0] m_axi_awsize,
    output logic        [                             1:0] m_axi_awburst,
    output logic                                           m_axi_awlock,
    output logic        [                             3:0] m_axi_awcache,
    output logic        [                             2:0] m_axi_awprot,
    output logic        [                             3:0] m_axi_awqos,
    output logic                                           m_axi_awvalid,
    input  logic                                           m_axi_awready,
    output logic        [     build_axi_data_w(BUILD)-1:0] m_axi_wdata,
    output logic        [   build_axi_data_w(BUILD)/8-1:0] m_axi_wstrb,
    output logic                                           m_axi_wlast,
    output logic                                           m_axi_wvalid,
    input  logic                                           m_axi_wready,
    input  logic        [                    AXI_ID_W-1:0] m_axi_bid,
    input  logic        [                             1:0] m_axi_bresp,
    input  logic                                           m_axi_bvalid,
    output logic                                           m_axi_bready,
    output logic        [                    AXI_ID_W-1:0] m_axi_arid,
    output logic        [                  AXI_ADDR_W-1:0] m_axi_araddr,
    output logic        [                   AXI_LEN_W-1:0] m_axi_arlen,
    output logic        [                             2:0] m_axi_arsize,
    output logic        [                             1:0] m_axi_arburst,
    output logic                                           m_axi_arlock,
    output logic        [                             3:0] m_axi_arcache,
    output logic        [                             2:0] m_axi_arprot,
    output logic        [                             3:0] m_axi_arqos,
    output logic                                           m_axi_arvalid,
    input  logic                                           m_axi_arready,
    input  logic        [                    AXI_ID_W-1:0] m_axi_rid,
    input  logic        [     build_axi_data_w(BUILD)-1:0] m_axi_rdata,
    input  logic        [                             1:0] m_axi_rresp,
    input  logic                                           m_axi_rlast,
    input  logic                                           m_axi_rvalid,
    output logic                                           m_axi_rready,
    // Command port
    input  logic                                           cmd_dma_rd_req_valid,
    output logic                                           cmd_dma_rd_req_ready,
    input  cmd_rd_req_t                                    cmd_dma_rd_req,
    output logic                                           dma_cmd_rd_rsp_valid,
    input  logic                                           cmd_dma_rd_rsp_ready,
    output cmd_rd_rsp_t                                    dma_cmd_rd_rsp,
    input  logic                                           cmd_dma_wr_req_valid,
    output logic                                           cmd_dma_wr_req_ready,
    input  cmd_wr_req_t                                    cmd_dma_wr_req,
    output logic                                           dma_cmd_wr_rsp_valid,
    input  logic                                           cmd_dma_wr_rsp_ready,
    output cmd_wr_rsp_t                                    dma_cmd_wr_rsp,
    // Jobs
    input  logic                                           cmd_load_job_valid,
    output logic                                           load_cmd_job_ready,
    input  job_t                                           cmd_load_job,
    output logic                                           load_cmd_done_valid,
    input  logic                                           cmd_load_done_ready,
    output job_done_t                                      load_cmd_done,
    input  logic                                           cmd_store_job_valid,
    output logic                                           store_cmd_job_ready,
    input  job_t                                           cmd_store_job,
    output logic                                           store_cmd_done_valid,
    input  logic                                           cmd_store_done_ready,
    output job_done_t                                      store_cmd_done,
    // Scratchpad write port
    output logic                                           dma_wr_spm_req_valid,
    input  logic                                           spm_dma_wr_req_ready,
    input  logic                                           spm_dma_wr_grant,
    output spm_cmd_t                                       dma_wr_spm_req,
    output logic        [build_wide_port_words(BUILD)-1:0] dma_wr_spm_req_word_en,
    output spm_word_t   [build_wide_port_words(BUILD)-1:0] dma_wr_spm_req_wdata,
    output spm_mask_t   [build_wide_port_words(BUILD)-1:0] dma_wr_spm_req_wmask,
    // Scratchpad read port
    output logic                                           dma_rd_spm_req_valid,
    input  logic                                           spm_dma_rd_req_ready,
    output spm_cmd_t                                       dma_rd_spm_req,
    output logic        [build_wide_port_words(BUILD)-1:0] dma_rd_spm_req_word_en,
    input  logic                                           spm_dma_rd_rsp_valid,
    input  spm_word_t   [build_wide_port_words(BUILD)-1:0] spm_dma_rd_rsp_rdata,
    // Status
    output logic        [                             1:0] dma_busy,
    output logic                                           dma_pwr_outstanding
);

  localparam int unsigned DATA_W = build_axi_data_w(BUILD);
  localparam logic [2:0] AXI_SIZE = 3'($clog2(DATA_W / 8));
  localparam logic [3:0] AXI_CACHE = 4'b0011;

  logic load_ar_valid;
  logic load_ar_ready;
  logic [AXI_ADDR_W-1:0] load_ar_addr;
  logic [AXI_LEN_W-1:0] load_ar_len;
  logic load_r_valid;
  logic load_r_ready;
  logic [DATA_W-1:0] load_r_data;
  axi_resp_e load_r_resp;
  logic store_aw_valid;
  logic store_aw_ready;
  logic [AXI_ADDR_W-1:0] store_aw_addr;
  logic [AXI_LEN_W-1:0] store_aw_len;
  logic store_w_valid;
  logic store_w_ready;
  logic [DATA_W-1:0] store_w_data;
  logic [DATA_W/8-1:0] store_w_strb;
  logic store_w_last;
  logic store_b_valid;
  logic store_b_ready;
  axi_resp_e store_b_resp;
  logic rd_outstanding;
  logic wr_outstanding;
  logic load_busy;
  logic store_busy;

  // Fixed AXI attributes
  assign m_axi_awsize  = AXI_SIZE;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = AXI_CACHE;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awqos   = 4'd0;
  assign m_axi_arsize  = AXI_SIZE;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = AXI_CACHE;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_arqos   = 4'd0;

  // Engines
  czn_dma_load #(
      .BUILD(BUILD)
  ) u_load (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .job_valid             (cmd_load_job_valid),
      .job_ready             (load_cmd_job_ready),
      .job                   (cmd_load_job),
      .done_valid            (load_cmd_done_valid),
      .done_ready            (cmd_load_done_ready),
      .done                  (load_cmd_done),
      .ar_valid              (load_ar_valid),
      .ar_ready              (load_ar_ready),
      .ar_addr               (load_ar_addr),
      .ar_len                (load_ar_len),
      .r_valid               (load_r_valid),
      .r_ready               (load_r_ready),
      .r_data                (load_r_data),
      .r_resp                (load_r_resp),
      .dma_wr_spm_req_valid  (dma_wr_spm_req_valid),
      .spm_dma_wr_req_ready  (spm_dma_wr_req_ready),
      .spm_dma_wr_grant      (spm_dma_wr_grant),
      .dma_wr_spm_req        (dma_wr_spm_req),
      .dma_wr_spm_req_word_en(dma_wr_spm_req_word_en),
      .dma_wr_spm_req_wdata  (dma_wr_spm_req_wdata),
      .dma_wr_spm_req_wmask  (dma_wr_spm_req_wmask),
      .busy                  (load_busy)
  );

  czn_dma_store #(
      .BUILD(BUILD)
  ) u_store (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .job_valid             (cmd_store_job_valid),
      .job_ready             (store_cmd_job_ready),
      .job                   (cmd_store_job),
      .done_valid            (store_cmd_done_valid),
      .done_ready            (cmd_store_done_ready),
      .done                  (store_cmd_done),
      .aw_valid              (store_aw_valid),
      .aw_ready              (store_aw_ready),
      .aw_addr               (store_aw_addr),
      .aw_len                (store_aw_len),
      .w_valid               (store_w_valid),
      .w_ready               (store_w_ready),
      .w_data                (store_w_data),
      .w_strb                (store_w_strb),
      .w_last                (store_w_last),
      .b_valid               (store_b_valid),
      .b_ready               (store_b_ready),
      .b_resp                (store_b_resp),
      .dma_rd_spm_req_valid  (dma_rd_spm_req_valid),
      .spm_dma_rd_req_ready  (spm_dma_rd_req_ready),
      .dma_rd_spm_req        (dma_rd_spm_req),
      .dma_rd_spm_req_word_en(dma_rd_spm_req_word_en),
      .spm_dma_rd_rsp_valid  (spm_dma_rd_rsp_valid),
      .spm_dma_rd_rsp_rdata  (spm_dma_rd_rsp_rdata),
      .busy                  (store_busy)
  );

  // Shared channels
  czn_dma_rd_mux #(
      .BUILD(BUILD)
  ) u_rd_mux (
      .clk                 (clk),
      .rst_n               (rst_n),
      .load_ar_valid       (load_ar_valid),
      .load_ar_ready       (load_ar_ready),
      .load_ar_addr        (load_ar_addr),
      .load_ar_len         (load_ar_len),
      .load_r_valid        (load_r_valid),
      .load_r_ready        (load_r_ready),
      .load_r_data         (load_r_data),
      .load_r_resp         (load_r_resp),
      .cmd_dma_rd_req_valid(cmd_dma_rd_req_valid),
      .cmd_dma_rd_req_ready(cmd_dma_rd_req_ready),
      .cmd_dma_rd_req      (cmd_dma_rd_req),
      .dma_cmd_rd_rsp_valid(dma_cmd_rd_rsp_valid),
      .cmd_dma_rd_rsp_ready(cmd_dma_rd_rsp_ready),
      .dma_cmd_rd_rsp      (dma_cmd_rd_rsp),
      .m_axi_arid          (m_axi_arid),
      .m_axi_araddr        (m_axi_araddr),
      .m_axi_arlen         (m_axi_arlen),
      .m_axi_arvalid       (m_axi_arvalid),
      .m_axi_arready       (m_axi_arready),
      .m_axi_rid           (m_axi_rid),
      .m_axi_rdata         (m_axi_rdata),
      .m_axi_rresp         (m_axi_rresp),
      .m_axi_rlast         (m_axi_rlast),
      .m_axi_rvalid        (m_axi_rvalid),
      .m_axi_rready        (m_axi_rready),
      .outstanding         (rd_outstanding)
  );

  czn_dma_wr_mux #(
      .BUILD(BUILD)
  ) u_wr_mux (
      .clk                 (clk),
      .rst_n               (rst_n),
      .store_aw_valid      (store_aw_valid),
      .store_aw_ready      (store_aw_ready),
      .store_aw_addr       (store_aw_addr),
      .store_aw_len        (store_aw_len),
      .store_w_valid       (store_w_valid),
      .store_w_ready       (store_w_ready),
      .store_w_data        (store_w_data),
      .store_w_strb        (store_w_strb),
      .store_w_last        (store_w_last),
      .store_b_valid       (store_b_valid),
      .store_b_ready       (store_b_ready),
      .store_b_resp        (store_b_resp),
      .cmd_dma_wr_req_valid(cmd_dma_wr_req_valid),
      .cmd_dma_wr_req_ready(cmd_dma_wr_req_ready),
      .cmd_dma_wr_req      (cmd_dma_wr_req),
      .dma_cmd_wr_rsp_valid(dma_cmd_wr_rsp_valid),
      .cmd_dma_wr_rsp_ready(cmd_dma_wr_rsp_ready),
      .dma_cmd_wr_rsp      (dma_cmd_wr_rsp),
      .m_axi_awid          (m_axi_awid),
      .m_axi_awaddr        (m_axi_awaddr),
      .m_axi_awlen         (m_axi_awlen),
      .m_axi_awvalid       (m_axi_awvalid),
      .m_axi_awready       (m_axi_awready),
      .m_axi_wdata         (m_axi_wdata),
      .m_axi_wstrb         (m_axi_wstrb),
      .m_axi_wlast         (m_axi_wlast),
      .m_axi_wvalid        (m_axi_wvalid),
      .m_axi_wready        (m_axi_wready),
      .m_axi_bid           (m_axi_bid),
      .m_axi_bresp         (m_axi_bresp),
      .m_axi_bvalid        (m_axi_bvalid),
      .m_axi_bready        (m_axi_bready),
      .outstanding         (wr_outstanding)
  );

  assign dma_busy = {store_busy, load_busy};
  assign dma_pwr_outstanding = rd_outstanding || wr_outstanding;

endmodule
