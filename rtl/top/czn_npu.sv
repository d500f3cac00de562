// Chaozhou-NPU top level. The command unit takes descriptors from DRAM through the DMA's
// command port and hands jobs to the DMA, the matrix path (opf, dpe, acc), the quantizer and
// the vector unit, which all work out of the scratchpad. The power unit gates each engine's
// clock and runs the Q-Channel.
module czn_npu
  import czn_pkg::*;
#(
    parameter czn_build_e BUILD = CZN_BUILD_SMALL
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // AXI4-Lite registers
    input  logic [              AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [                          2:0] s_axil_awprot,
    input  logic                                 s_axil_awvalid,
    output logic                                 s_axil_awready,
    input  logic [              AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input  logic                                 s_axil_wvalid,
    output logic                                 s_axil_wready,
    output logic [                          1:0] s_axil_bresp,
    output logic                                 s_axil_bvalid,
    input  logic                                 s_axil_bready,
    input  logic [              AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [                          2:0] s_axil_arprot,
    input  logic                                 s_axil_arvalid,
    output logic                                 s_axil_arready,
    output logic [              AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [                          1:0] s_axil_rresp,
    output logic                                 s_axil_rvalid,
    input  logic                                 s_axil_rready,
    // AXI4 manager
    output logic [                 AXI_ID_W-1:0] m_axi_awid,
    output logic [               AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [                AXI_LEN_W-1:0] m_axi_awlen,
    output logic [                          2:0] m_axi_awsize,
    output logic [                          1:0] m_axi_awburst,
    output logic                                 m_axi_awlock,
    output logic [                          3:0] m_axi_awcache,
    output logic [                          2:0] m_axi_awprot,
    output logic [                          3:0] m_axi_awqos,
    output logic                                 m_axi_awvalid,
    input  logic                                 m_axi_awready,
    output logic [  build_axi_data_w(BUILD)-1:0] m_axi_wdata,
    output logic [build_axi_data_w(BUILD)/8-1:0] m_axi_wstrb,
    output logic                                 m_axi_wlast,
    output logic                                 m_axi_wvalid,
    input  logic                                 m_axi_wready,
    input  logic [                 AXI_ID_W-1:0] m_axi_bid,
    input  logic [                          1:0] m_axi_bresp,
    input  logic                                 m_axi_bvalid,
    output logic                                 m_axi_bready,
    output logic [                 AXI_ID_W-1:0] m_axi_arid,
    output logic [               AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [                AXI_LEN_W-1:0] m_axi_arlen,
    output logic [                          2:0] m_axi_arsize,
    output logic [                          1:0] m_axi_arburst,
    output logic                                 m_axi_arlock,
    output logic [                          3:0] m_axi_arcache,
    output logic [                          2:0] m_axi_arprot,
    output logic [                          3:0] m_axi_arqos,
    output logic                                 m_axi_arvalid,
    input  logic                                 m_axi_arready,
    input  logic [                 AXI_ID_W-1:0] m_axi_rid,
    input  logic [  build_axi_data_w(BUILD)-1:0] m_axi_rdata,
    input  logic [                          1:0] m_axi_rresp,
    input  logic                                 m_axi_rlast,
    input  logic                                 m_axi_rvalid,
    output logic                                 m_axi_rready,
    // Interrupts
    output logic                                 irq_done,
    output logic                                 irq_error,
    // Q-Channel
    input  logic                                 qreq_n,
    output logic                                 qaccept_n,
    output logic                                 qdeny,
    output logic                                 qactive
);

  localparam int unsigned GRID = build_grid(BUILD);
  localparam int unsigned WIDE_WORDS = build_wide_port_words(BUILD);
  localparam int unsigned OPF_WORDS = build_opf_port_words(BUILD);
  localparam int unsigned QNT_WR_WORDS = 1;

  logic                                            rst_n_sync;

  // Gated clocks
  logic                                            dma_clk;
  logic                                            spm_clk;
  logic                                            matrix_clk;
  logic                                            qnt_clk;
  logic                                            vpu_clk;
  logic                                            pwr_dma_clock_enable;
  logic                                            pwr_spm_clock_enable;
  logic                                            pwr_matrix_clock_enable;
  logic                                            pwr_qnt_clock_enable;
  logic                                            pwr_vpu_clock_enable;

  // Power control
  logic                                            pwr_cmd_stop;
  logic                                            pwr_cmd_axil_close;
  logic                                            cmd_pwr_axil_busy;
  logic                                            cmd_pwr_idle;
  logic                                            cmd_pwr_active;
  logic        [              15:0]                pwr_cmd_status;
  logic                                            s_axil_request;
  logic                                            cmd_pwr_dma_pending;
  logic                                            spm_pwr_pending;
  logic                                            cmd_pwr_matrix_pending;
  logic                                            cmd_pwr_qnt_pending;
  logic                                            cmd_pwr_vpu_pending;

  // Command port
  logic                                            cmd_dma_rd_req_valid;
  logic                                            cmd_dma_rd_req_ready;
  cmd_rd_req_t                                     cmd_dma_rd_req;
  logic                                            dma_cmd_rd_rsp_valid;
  logic                                            cmd_dma_rd_rsp_ready;
  cmd_rd_rsp_t                                     dma_cmd_rd_rsp;
  logic                                            cmd_dma_wr_req_valid;
  logic                                            cmd_dma_wr_req_ready;
  cmd_wr_req_t                                     cmd_dma_wr_req;
  logic                                            dma_cmd_wr_rsp_valid;
  logic                                            cmd_dma_wr_rsp_ready;
  cmd_wr_rsp_t                                     dma_cmd_wr_rsp;

  // Jobs and completions
  logic                                            cmd_load_job_valid;
  logic                                            load_cmd_job_ready;
  job_t                                            cmd_load_job;
  logic                                            cmd_store_job_valid;
  logic                                            store_cmd_job_ready;
  job_t                                            cmd_store_job;
  logic                                            cmd_gemm_job_valid;
  logic                                            gemm_cmd_job_ready;
  job_t                                            cmd_gemm_job;
  logic                                            cmd_quant_job_valid;
  logic                                            quant_cmd_job_ready;
  job_t                                            cmd_quant_job;
  logic                                            cmd_vector_job_valid;
  logic                                            vector_cmd_job_ready;
  job_t                                            cmd_vector_job;
  logic                                            load_cmd_done_valid;
  logic                                            cmd_load_done_ready;
  job_done_t                                       load_cmd_done;
  logic                                            store_cmd_done_valid;
  logic                                            cmd_store_done_ready;
  job_done_t                                       store_cmd_done;
  logic                                            gemm_cmd_done_valid;
  logic                                            cmd_gemm_done_ready;
  job_done_t                                       gemm_cmd_done;
  logic                                            quant_cmd_done_valid;
  logic                                            cmd_quant_done_ready;
  job_done_t                                       quant_cmd_done;
  logic                                            vector_cmd_done_valid;
  logic                                            cmd_vector_done_ready;
  job_done_t                                       vector_cmd_done;
  logic                                            opf_cmd_done_valid;
  logic                                            cmd_opf_done_ready;
  job_done_t                                       opf_cmd_done;
  logic                                            acc_cmd_done_valid;
  logic                                            cmd_acc_done_ready;
  job_done_t                                       acc_cmd_done;

  // Activity
  logic        [               1:0]                dma_busy;
  logic                                            dma_pwr_outstanding;
  logic                                            spm_busy;
  logic                                            opf_cmd_busy;
  logic        [              15:0]                opf_cmd_macs;
  logic                                            dpe_busy;
  logic                                            acc_busy;
  logic                                            qnt_busy;
  logic                                            vpu_busy;
  logic                                            matrix_busy;
  logic        [       ENGINES-1:0]                engine_cmd_busy;

  // Scratchpad ports
  logic                                            dma_wr_spm_req_valid;
  logic                                            spm_dma_wr_req_ready;
  spm_cmd_t                                        dma_wr_spm_req;
  logic        [    WIDE_WORDS-1:0]                dma_wr_spm_req_word_en;
  spm_word_t   [    WIDE_WORDS-1:0]                dma_wr_spm_req_wdata;
  spm_mask_t   [    WIDE_WORDS-1:0]                dma_wr_spm_req_wmask;
  logic                                            dma_rd_spm_req_valid;
  logic                                            spm_dma_rd_req_ready;
  spm_cmd_t                                        dma_rd_spm_req;
  logic        [    WIDE_WORDS-1:0]                dma_rd_spm_req_word_en;
  logic                                            spm_dma_rd_rsp_valid;
  spm_word_t   [    WIDE_WORDS-1:0]                spm_dma_rd_rsp_rdata;
  logic                                            opf_a_spm_req_valid;
  logic                                            spm_opf_a_req_ready;
  spm_cmd_t                                        opf_a_spm_req;
  logic        [     OPF_WORDS-1:0]                opf_a_spm_req_word_en;
  logic                                            spm_opf_a_rsp_valid;
  spm_word_t   [     OPF_WORDS-1:0]                spm_opf_a_rsp_rdata;
  logic                                            opf_b_spm_req_valid;
  logic                                            spm_opf_b_req_ready;
  spm_cmd_t                                        opf_b_spm_req;
  logic        [     OPF_WORDS-1:0]                opf_b_spm_req_word_en;
  logic                                            spm_opf_b_rsp_valid;
  spm_word_t   [     OPF_WORDS-1:0]                spm_opf_b_rsp_rdata;
  logic                                            acc_wr_spm_req_valid;
  logic                                            spm_acc_wr_req_ready;
  spm_cmd_t                                        acc_wr_spm_req;
  logic        [    WIDE_WORDS-1:0]                acc_wr_spm_req_word_en;
  spm_word_t   [    WIDE_WORDS-1:0]                acc_wr_spm_req_wdata;
  spm_mask_t   [    WIDE_WORDS-1:0]                acc_wr_spm_req_wmask;
  logic                                            qnt_rd_spm_req_valid;
  logic                                            spm_qnt_rd_req_ready;
  spm_cmd_t                                        qnt_rd_spm_req;
  logic        [  QNT_RD_WORDS-1:0]                qnt_rd_spm_req_word_en;
  logic                                            spm_qnt_rd_rsp_valid;
  spm_word_t   [  QNT_RD_WORDS-1:0]                spm_qnt_rd_rsp_rdata;
  logic                                            qnt_row_wr_spm_req_valid;
  logic                                            spm_qnt_row_wr_req_ready;
  spm_cmd_t                                        qnt_row_wr_spm_req;
  logic        [  QNT_WR_WORDS-1:0]                qnt_row_wr_spm_req_word_en;
  spm_word_t   [  QNT_WR_WORDS-1:0]                qnt_row_wr_spm_req_wdata;
  spm_mask_t   [  QNT_WR_WORDS-1:0]                qnt_row_wr_spm_req_wmask;
  logic                                            qnt_row_wr_spm_req_scale_en;
  spm_waddr_t                                      qnt_row_wr_spm_req_scale_addr;
  spm_word_t                                       qnt_row_wr_spm_req_scale_wdata;
  logic                                            qnt_col_wr_spm_req_valid;
  logic                                            spm_qnt_col_wr_req_ready;
  spm_cmd_t                                        qnt_col_wr_spm_req;
  logic        [  QNT_WR_WORDS-1:0]                qnt_col_wr_spm_req_word_en;
  spm_word_t   [  QNT_WR_WORDS-1:0]                qnt_col_wr_spm_req_wdata;
  spm_mask_t   [  QNT_WR_WORDS-1:0]                qnt_col_wr_spm_req_wmask;
  logic                                            qnt_col_wr_spm_req_scale_en;
  spm_waddr_t                                      qnt_col_wr_spm_req_scale_addr;
  spm_word_t                                       qnt_col_wr_spm_req_scale_wdata;
  logic                                            vpu_rd_spm_req_valid;
  logic                                            spm_vpu_rd_req_ready;
  spm_cmd_t                                        vpu_rd_spm_req;
  logic        [VPU_PORT_WORDS-1:0]                vpu_rd_spm_req_word_en;
  logic                                            spm_vpu_rd_rsp_valid;
  spm_word_t   [VPU_PORT_WORDS-1:0]                spm_vpu_rd_rsp_rdata;
  logic                                            vpu_wr_spm_req_valid;
  logic                                            spm_vpu_wr_req_ready;
  spm_cmd_t                                        vpu_wr_spm_req;
  logic        [VPU_PORT_WORDS-1:0]                vpu_wr_spm_req_word_en;
  spm_word_t   [VPU_PORT_WORDS-1:0]                vpu_wr_spm_req_wdata;
  spm_mask_t   [VPU_PORT_WORDS-1:0]                vpu_wr_spm_req_wmask;
  logic                                            opf_s_spm_req_valid;
  logic                                            spm_opf_s_req_ready;
  spm_cmd_t                                        opf_s_spm_req;
  logic                                            spm_opf_s_rsp_valid;
  spm_word_t                                       spm_opf_s_rsp_rdata;
  logic                                            opf_a_spm_urgent;
  logic                                            opf_b_spm_urgent;
  logic                                            opf_s_spm_urgent;
  logic                                            spm_dma_wr_grant;
  logic                                            spm_dma_rd_grant;
  logic                                            spm_opf_a_grant;
  logic                                            spm_opf_b_grant;
  logic                                            spm_opf_s_grant;
  logic                                            spm_acc_wr_grant;
  logic                                            spm_qnt_rd_grant;
  logic                                            spm_qnt_row_wr_grant;
  logic                                            spm_qnt_col_wr_grant;
  logic                                            spm_vpu_rd_grant;
  logic                                            spm_vpu_wr_grant;

  // Matrix path buses
  opnd_bus_t   [          GRID-1:0]                opf_dpe_a_bus;
  opnd_bus_t   [          GRID-1:0]                opf_dpe_b_bus;
  opnd_meta_t  [          GRID-1:0]                opf_dpe_b_meta;
  grid_ctrl_t                                      opf_dpe_ctrl;
  dpe_result_t [          GRID-1:0][GRID-1:0][1:0] dpe_acc_result;
  logic                                            opf_acc_tile_valid;
  logic                                            acc_opf_tile_ready;
  acc_tile_t                                       opf_acc_tile;
  logic        [ TILE_COLS_MAX-1:0][    31:0]      opf_acc_tile_bias;
  logic                                            acc_opf_credit;

  // Reset
  czn_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_sync)
  );

  // Activity and pending requests
  assign matrix_busy = opf_cmd_busy || dpe_busy || acc_busy;
  assign engine_cmd_busy = {vpu_busy, qnt_busy, matrix_busy, dma_busy[1], dma_busy[0]};
  assign s_axil_request = s_axil_awvalid || s_axil_wvalid || s_axil_arvalid;

  // A unit's clock also stays on while any of its own outputs is valid, so a handshake
  // never completes on one side only.
  assign cmd_pwr_dma_pending = cmd_dma_rd_req_valid || cmd_dma_wr_req_valid ||
      cmd_load_job_valid || cmd_store_job_valid || load_cmd_done_valid ||
      store_cmd_done_valid || dma_cmd_rd_rsp_valid || dma_cmd_wr_rsp_valid ||
      m_axi_awvalid || m_axi_wvalid || m_axi_arvalid || m_axi_rvalid || m_axi_bvalid ||
      dma_wr_spm_req_valid || dma_rd_spm_req_valid || spm_dma_wr_grant || spm_dma_rd_grant;
  assign spm_pwr_pending = dma_wr_spm_req_valid || dma_rd_spm_req_valid ||
      opf_a_spm_req_valid || opf_b_spm_req_valid || opf_s_spm_req_valid ||
      acc_wr_spm_req_valid || qnt_rd_spm_req_valid || qnt_row_wr_spm_req_valid ||
      qnt_col_wr_spm_req_valid || vpu_rd_spm_req_valid || vpu_wr_spm_req_valid ||
      spm_dma_rd_rsp_valid || spm_opf_a_rsp_valid || spm_opf_b_rsp_valid ||
      spm_opf_s_rsp_valid || spm_qnt_rd_rsp_valid || spm_vpu_rd_rsp_valid;
  assign cmd_pwr_matrix_pending = cmd_gemm_job_valid || opf_cmd_done_valid ||
      acc_cmd_done_valid || opf_a_spm_req_valid || opf_b_spm_req_valid ||
      opf_s_spm_req_valid || acc_wr_spm_req_valid || spm_opf_a_rsp_valid ||
      spm_opf_b_rsp_valid || spm_opf_s_rsp_valid || spm_opf_a_grant || spm_opf_b_grant ||
      spm_opf_s_grant || spm_acc_wr_grant;
  assign cmd_pwr_qnt_pending = cmd_quant_job_valid || quant_cmd_done_valid ||
      qnt_rd_spm_req_valid || qnt_row_wr_spm_req_valid || qnt_col_wr_spm_req_valid ||
      spm_qnt_rd_rsp_valid || spm_qnt_rd_grant || spm_qnt_row_wr_grant ||
      spm_qnt_col_wr_grant;
  assign cmd_pwr_vpu_pending = cmd_vector_job_valid || vector_cmd_done_valid ||
      vpu_rd_spm_req_valid || vpu_wr_spm_req_valid || spm_vpu_rd_rsp_valid ||
      spm_vpu_rd_grant || spm_vpu_wr_grant;

  // Power control
  czn_pwr u_pwr (
      .clk                    (clk),
      .rst_n                  (rst_n_sync),
      .qreq_n                 (qreq_n),
      .qaccept_n              (qaccept_n),
      .qdeny                  (qdeny),
      .qactive                (qactive),
      .pwr_cmd_axil_close     (pwr_cmd_axil_close),
      .cmd_pwr_axil_busy      (cmd_pwr_axil_busy),
      .cmd_pwr_idle           (cmd_pwr_idle),
      .cmd_pwr_active         (cmd_pwr_active),
      .pwr_cmd_stop           (pwr_cmd_stop),
      .pwr_cmd_status         (pwr_cmd_status),
      .s_axil_request         (s_axil_request),
      .dma_pwr_busy           (|dma_busy),
      .dma_pwr_outstanding    (dma_pwr_outstanding),
      .spm_pwr_busy           (spm_busy),
      .matrix_pwr_busy        (matrix_busy),
      .qnt_pwr_busy           (qnt_busy),
      .vpu_pwr_busy           (vpu_busy),
      .cmd_pwr_dma_pending    (cmd_pwr_dma_pending),
      .spm_pwr_pending        (spm_pwr_pending),
      .cmd_pwr_matrix_pending (cmd_pwr_matrix_pending),
      .cmd_pwr_qnt_pending    (cmd_pwr_qnt_pending),
      .cmd_pwr_vpu_pending    (cmd_pwr_vpu_pending),
      .pwr_dma_clock_enable   (pwr_dma_clock_enable),
      .pwr_spm_clock_enable   (pwr_spm_clock_enable),
      .pwr_matrix_clock_enable(pwr_matrix_clock_enable),
      .pwr_qnt_clock_enable   (pwr_qnt_clock_enable),
      .pwr_vpu_clock_enable   (pwr_vpu_clock_enable)
  );

  czn_clock_gate u_dma_clock_gate (
      .clk        (clk),
      .enable     (pwr_dma_clock_enable),
      .test_enable(1'b0),
      .gated_clk  (dma_clk)
  );

  czn_clock_gate u_spm_clock_gate (
      .clk        (clk),
      .enable     (pwr_spm_clock_enable),
      .test_enable(1'b0),
      .gated_clk  (spm_clk)
  );

  czn_clock_gate u_matrix_clock_gate (
      .clk        (clk),
      .enable     (pwr_matrix_clock_enable),
      .test_enable(1'b0),
      .gated_clk  (matrix_clk)
  );

  czn_clock_gate u_qnt_clock_gate (
      .clk        (clk),
      .enable     (pwr_qnt_clock_enable),
      .test_enable(1'b0),
      .gated_clk  (qnt_clk)
  );

  czn_clock_gate u_vpu_clock_gate (
      .clk        (clk),
      .enable     (pwr_vpu_clock_enable),
      .test_enable(1'b0),
      .gated_clk  (vpu_clk)
  );

  // Command unit
  czn_cmd #(
      .BUILD(BUILD)
  ) u_cmd (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .s_axil_awaddr        (s_axil_awaddr),
      .s_axil_awprot        (s_axil_awprot),
      .s_axil_awvalid       (s_axil_awvalid),
      .s_axil_awready       (s_axil_awready),
      .s_axil_wdata         (s_axil_wdata),
      .s_axil_wstrb         (s_axil_wstrb),
      .s_axil_wvalid        (s_axil_wvalid),
      .s_axil_wready        (s_axil_wready),
      .s_axil_bresp         (s_axil_bresp),
      .s_axil_bvalid        (s_axil_bvalid),
      .s_axil_bready        (s_axil_bready),
      .s_axil_araddr        (s_axil_araddr),
      .s_axil_arprot        (s_axil_arprot),
      .s_axil_arvalid       (s_axil_arvalid),
      .s_axil_arready       (s_axil_arready),
      .s_axil_rdata         (s_axil_rdata),
      .s_axil_rresp         (s_axil_rresp),
      .s_axil_rvalid        (s_axil_rvalid),
      .s_axil_rready        (s_axil_rready),
      .cmd_dma_rd_req_valid (cmd_dma_rd_req_valid),
      .cmd_dma_rd_req_ready (cmd_dma_rd_req_ready),
      .cmd_dma_rd_req       (cmd_dma_rd_req),
      .dma_cmd_rd_rsp_valid (dma_cmd_rd_rsp_valid),
      .dma_cmd_rd_rsp_ready (cmd_dma_rd_rsp_ready),
      .dma_cmd_rd_rsp       (dma_cmd_rd_rsp),
      .cmd_dma_wr_req_valid (cmd_dma_wr_req_valid),
      .cmd_dma_wr_req_ready (cmd_dma_wr_req_ready),
      .cmd_dma_wr_req       (cmd_dma_wr_req),
      .dma_cmd_wr_rsp_valid (dma_cmd_wr_rsp_valid),
      .dma_cmd_wr_rsp_ready (cmd_dma_wr_rsp_ready),
      .dma_cmd_wr_rsp       (dma_cmd_wr_rsp),
      .cmd_load_job_valid   (cmd_load_job_valid),
      .load_cmd_job_ready   (load_cmd_job_ready),
      .cmd_load_job         (cmd_load_job),
      .cmd_store_job_valid  (cmd_store_job_valid),
      .store_cmd_job_ready  (store_cmd_job_ready),
      .cmd_store_job        (cmd_store_job),
      .cmd_gemm_job_valid   (cmd_gemm_job_valid),
      .gemm_cmd_job_ready   (gemm_cmd_job_ready),
      .cmd_gemm_job         (cmd_gemm_job),
      .cmd_quant_job_valid  (cmd_quant_job_valid),
      .quant_cmd_job_ready  (quant_cmd_job_ready),
      .cmd_quant_job        (cmd_quant_job),
      .cmd_vector_job_valid (cmd_vector_job_valid),
      .vector_cmd_job_ready (vector_cmd_job_ready),
      .cmd_vector_job       (cmd_vector_job),
      .load_cmd_done_valid  (load_cmd_done_valid),
      .cmd_load_done_ready  (cmd_load_done_ready),
      .load_cmd_done        (load_cmd_done),
      .store_cmd_done_valid (store_cmd_done_valid),
      .cmd_store_done_ready (cmd_store_done_ready),
      .store_cmd_done       (store_cmd_done),
      .gemm_cmd_done_valid  (gemm_cmd_done_valid),
      .cmd_gemm_done_ready  (cmd_gemm_done_ready),
      .gemm_cmd_done        (gemm_cmd_done),
      .quant_cmd_done_valid (quant_cmd_done_valid),
      .cmd_quant_done_ready (cmd_quant_done_ready),
      .quant_cmd_done       (quant_cmd_done),
      .vector_cmd_done_valid(vector_cmd_done_valid),
      .cmd_vector_done_ready(cmd_vector_done_ready),
      .vector_cmd_done      (vector_cmd_done),
      .irq_done             (irq_done),
      .irq_error            (irq_error),
      .pwr_cmd_stop         (pwr_cmd_stop),
      .pwr_cmd_axil_close   (pwr_cmd_axil_close),
      .cmd_pwr_axil_busy    (cmd_pwr_axil_busy),
      .cmd_pwr_idle         (cmd_pwr_idle),
      .cmd_pwr_active       (cmd_pwr_active),
      .engine_cmd_busy      (engine_cmd_busy),
      .opf_cmd_busy         (opf_cmd_busy),
      .opf_cmd_macs         (opf_cmd_macs),
      .pwr_cmd_status       (pwr_cmd_status)
  );

  // DMA
  czn_dma #(
      .BUILD(BUILD)
  ) u_dma (
      .clk                   (dma_clk),
      .rst_n                 (rst_n_sync),
      .m_axi_awid            (m_axi_awid),
      .m_axi_awaddr          (m_axi_awaddr),
      .m_axi_awlen           (m_axi_awlen),
      .m_axi_awsize          (m_axi_awsize),
      .m_axi_awburst         (m_axi_awburst),
      .m_axi_awlock          (m_axi_awlock),
      .m_axi_awcache         (m_axi_awcache),
      .m_axi_awprot          (m_axi_awprot),
      .m_axi_awqos           (m_axi_awqos),
      .m_axi_awvalid         (m_axi_awvalid),
      .m_axi_awready         (m_axi_awready),
      .m_axi_wdata           (m_axi_wdata),
      .m_axi_wstrb           (m_axi_wstrb),
      .m_axi_wlast           (m_axi_wlast),
      .m_axi_wvalid          (m_axi_wvalid),
      .m_axi_wready          (m_axi_wready),
      .m_axi_bid             (m_axi_bid),
      .m_axi_bresp           (m_axi_bresp),
      .m_axi_bvalid          (m_axi_bvalid),
      .m_axi_bready          (m_axi_bready),
      .m_axi_arid            (m_axi_arid),
      .m_axi_araddr          (m_axi_araddr),
      .m_axi_arlen           (m_axi_arlen),
      .m_axi_arsize          (m_axi_arsize),
      .m_axi_arburst         (m_axi_arburst),
      .m_axi_arlock          (m_axi_arlock),
      .m_axi_arcache         (m_axi_arcache),
      .m_axi_arprot          (m_axi_arprot),
      .m_axi_arqos           (m_axi_arqos),
      .m_axi_arvalid         (m_axi_arvalid),
      .m_axi_arready         (m_axi_arready),
      .m_axi_rid             (m_axi_rid),
      .m_axi_rdata           (m_axi_rdata),
      .m_axi_rresp           (m_axi_rresp),
      .m_axi_rlast           (m_axi_rlast),
      .m_axi_rvalid          (m_axi_rvalid),
      .m_axi_rready          (m_axi_rready),
      .cmd_dma_rd_req_valid  (cmd_dma_rd_req_valid),
      .cmd_dma_rd_req_ready  (cmd_dma_rd_req_ready),
      .cmd_dma_rd_req        (cmd_dma_rd_req),
      .dma_cmd_rd_rsp_valid  (dma_cmd_rd_rsp_valid),
      .cmd_dma_rd_rsp_ready  (cmd_dma_rd_rsp_ready),
      .dma_cmd_rd_rsp        (dma_cmd_rd_rsp),
      .cmd_dma_wr_req_valid  (cmd_dma_wr_req_valid),
      .cmd_dma_wr_req_ready  (cmd_dma_wr_req_ready),
      .cmd_dma_wr_req        (cmd_dma_wr_req),
      .dma_cmd_wr_rsp_valid  (dma_cmd_wr_rsp_valid),
      .cmd_dma_wr_rsp_ready  (cmd_dma_wr_rsp_ready),
      .dma_cmd_wr_rsp        (dma_cmd_wr_rsp),
      .cmd_load_job_valid    (cmd_load_job_valid),
      .load_cmd_job_ready    (load_cmd_job_ready),
      .cmd_load_job          (cmd_load_job),
      .load_cmd_done_valid   (load_cmd_done_valid),
      .cmd_load_done_ready   (cmd_load_done_ready),
      .load_cmd_done         (load_cmd_done),
      .cmd_store_job_valid   (cmd_store_job_valid),
      .store_cmd_job_ready   (store_cmd_job_ready),
      .cmd_store_job         (cmd_store_job),
      .store_cmd_done_valid  (store_cmd_done_valid),
      .cmd_store_done_ready  (cmd_store_done_ready),
      .store_cmd_done        (store_cmd_done),
      .dma_wr_spm_req_valid  (dma_wr_spm_req_valid),
      .spm_dma_wr_req_ready  (spm_dma_wr_req_ready),
      .spm_dma_wr_grant      (spm_dma_wr_grant),
      .dma_wr_spm_req        (dma_wr_spm_req),
      .dma_wr_spm_req_word_en(dma_wr_spm_req_word_en),
      .dma_wr_spm_req_wdata  (dma_wr_spm_req_wdata),
      .dma_wr_spm_req_wmask  (dma_wr_spm_req_wmask),
      .dma_rd_spm_req_valid  (dma_rd_spm_req_valid),
      .spm_dma_rd_req_ready  (spm_dma_rd_req_ready),
      .dma_rd_spm_req        (dma_rd_spm_req),
      .dma_rd_spm_req_word_en(dma_rd_spm_req_word_en),
      .spm_dma_rd_rsp_valid  (spm_dma_rd_rsp_valid),
      .spm_dma_rd_rsp_rdata  (spm_dma_rd_rsp_rdata),
      .dma_busy              (dma_busy),
      .dma_pwr_outstanding   (dma_pwr_outstanding)
  );

  // Scratchpad
  czn_spm #(
      .BUILD(BUILD)
  ) u_spm (
      .clk                           (spm_clk),
      .rst_n                         (rst_n_sync),
      .dma_wr_spm_req_valid          (dma_wr_spm_req_valid),
      .spm_dma_wr_req_ready          (spm_dma_wr_req_ready),
      .spm_dma_wr_grant              (spm_dma_wr_grant),
      .dma_wr_spm_req                (dma_wr_spm_req),
      .dma_wr_spm_req_word_en        (dma_wr_spm_req_word_en),
      .dma_wr_spm_req_wdata          (dma_wr_spm_req_wdata),
      .dma_wr_spm_req_wmask          (dma_wr_spm_req_wmask),
      .dma_rd_spm_req_valid          (dma_rd_spm_req_valid),
      .spm_dma_rd_req_ready          (spm_dma_rd_req_ready),
      .spm_dma_rd_grant              (spm_dma_rd_grant),
      .dma_rd_spm_req                (dma_rd_spm_req),
      .dma_rd_spm_req_word_en        (dma_rd_spm_req_word_en),
      .spm_dma_rd_rsp_valid          (spm_dma_rd_rsp_valid),
      .spm_dma_rd_rsp_rdata          (spm_dma_rd_rsp_rdata),
      .opf_a_spm_req_valid           (opf_a_spm_req_valid),
      .spm_opf_a_req_ready           (spm_opf_a_req_ready),
      .spm_opf_a_grant               (spm_opf_a_grant),
      .opf_a_spm_req                 (opf_a_spm_req),
      .opf_a_spm_req_word_en         (opf_a_spm_req_word_en),
      .spm_opf_a_rsp_valid           (spm_opf_a_rsp_valid),
      .spm_opf_a_rsp_rdata           (spm_opf_a_rsp_rdata),
      .opf_b_spm_req_valid           (opf_b_spm_req_valid),
      .spm_opf_b_req_ready           (spm_opf_b_req_ready),
      .spm_opf_b_grant               (spm_opf_b_grant),
      .opf_b_spm_req                 (opf_b_spm_req),
      .opf_b_spm_req_word_en         (opf_b_spm_req_word_en),
      .spm_opf_b_rsp_valid           (spm_opf_b_rsp_valid),
      .spm_opf_b_rsp_rdata           (spm_opf_b_rsp_rdata),
      .opf_s_spm_req_valid           (opf_s_spm_req_valid),
      .spm_opf_s_req_ready           (spm_opf_s_req_ready),
      .opf_s_spm_req                 (opf_s_spm_req),
      .spm_opf_s_grant               (spm_opf_s_grant),
      .spm_opf_s_rsp_valid           (spm_opf_s_rsp_valid),
      .spm_opf_s_rsp_rdata           (spm_opf_s_rsp_rdata),
      .opf_a_spm_urgent              (opf_a_spm_urgent),
      .opf_b_spm_urgent              (opf_b_spm_urgent),
      .opf_s_spm_urgent              (opf_s_spm_urgent),
      .acc_wr_spm_req_valid          (acc_wr_spm_req_valid),
      .spm_acc_wr_req_ready          (spm_acc_wr_req_ready),
      .spm_acc_wr_grant              (spm_acc_wr_grant),
      .acc_wr_spm_req                (acc_wr_spm_req),
      .acc_wr_spm_req_word_en        (acc_wr_spm_req_word_en),
      .acc_wr_spm_req_wdata          (acc_wr_spm_req_wdata),
      .acc_wr_spm_req_wmask          (acc_wr_spm_req_wmask),
      .qnt_rd_spm_req_valid          (qnt_rd_spm_req_valid),
      .spm_qnt_rd_req_ready          (spm_qnt_rd_req_ready),
      .spm_qnt_rd_grant              (spm_qnt_rd_grant),
      .qnt_rd_spm_req                (qnt_rd_spm_req),
      .qnt_rd_spm_req_word_en        (qnt_rd_spm_req_word_en),
      .spm_qnt_rd_rsp_valid          (spm_qnt_rd_rsp_valid),
      .spm_qnt_rd_rsp_rdata          (spm_qnt_rd_rsp_rdata),
      .qnt_row_wr_spm_req_valid      (qnt_row_wr_spm_req_valid),
      .spm_qnt_row_wr_req_ready      (spm_qnt_row_wr_req_ready),
      .spm_qnt_row_wr_grant          (spm_qnt_row_wr_grant),
      .qnt_row_wr_spm_req            (qnt_row_wr_spm_req),
      .qnt_row_wr_spm_req_word_en    (qnt_row_wr_spm_req_word_en),
      .qnt_row_wr_spm_req_wdata      (qnt_row_wr_spm_req_wdata),
      .qnt_row_wr_spm_req_wmask      (qnt_row_wr_spm_req_wmask),
      .qnt_row_wr_spm_req_scale_en   (qnt_row_wr_spm_req_scale_en),
      .qnt_row_wr_spm_req_scale_addr (qnt_row_wr_spm_req_scale_addr),
      .qnt_row_wr_spm_req_scale_wdata(qnt_row_wr_spm_req_scale_wdata),
      .qnt_col_wr_spm_req_valid      (qnt_col_wr_spm_req_valid),
      .spm_qnt_col_wr_req_ready      (spm_qnt_col_wr_req_ready),
      .spm_qnt_col_wr_grant          (spm_qnt_col_wr_grant),
      .qnt_col_wr_spm_req            (qnt_col_wr_spm_req),
      .qnt_col_wr_spm_req_word_en    (qnt_col_wr_spm_req_word_en),
      .qnt_col_wr_spm_req_wdata      (qnt_col_wr_spm_req_wdata),
      .qnt_col_wr_spm_req_wmask      (qnt_col_wr_spm_req_wmask),
      .qnt_col_wr_spm_req_scale_en   (qnt_col_wr_spm_req_scale_en),
      .qnt_col_wr_spm_req_scale_addr (qnt_col_wr_spm_req_scale_addr),
      .qnt_col_wr_spm_req_scale_wdata(qnt_col_wr_spm_req_scale_wdata),
      .vpu_rd_spm_req_valid          (vpu_rd_spm_req_valid),
      .spm_vpu_rd_req_ready          (spm_vpu_rd_req_ready),
      .spm_vpu_rd_grant              (spm_vpu_rd_grant),
      .vpu_rd_spm_req                (vpu_rd_spm_req),
      .vpu_rd_spm_req_word_en        (vpu_rd_spm_req_word_en),
      .spm_vpu_rd_rsp_valid          (spm_vpu_rd_rsp_valid),
      .spm_vpu_rd_rsp_rdata          (spm_vpu_rd_rsp_rdata),
      .vpu_wr_spm_req_valid          (vpu_wr_spm_req_valid),
      .spm_vpu_wr_req_ready          (spm_vpu_wr_req_ready),
      .spm_vpu_wr_grant              (spm_vpu_wr_grant),
      .vpu_wr_spm_req                (vpu_wr_spm_req),
      .vpu_wr_spm_req_word_en        (vpu_wr_spm_req_word_en),
      .vpu_wr_spm_req_wdata          (vpu_wr_spm_req_wdata),
      .vpu_wr_spm_req_wmask          (vpu_wr_spm_req_wmask),
      .spm_busy                      (spm_busy)
  );

  // Operand fetch
  czn_opf #(
      .BUILD(BUILD)
  ) u_opf (
      .clk                  (matrix_clk),
      .rst_n                (rst_n_sync),
      .cmd_gemm_job_valid   (cmd_gemm_job_valid),
      .gemm_cmd_job_ready   (gemm_cmd_job_ready),
      .cmd_gemm_job         (cmd_gemm_job),
      .opf_cmd_done_valid   (opf_cmd_done_valid),
      .cmd_opf_done_ready   (cmd_opf_done_ready),
      .opf_cmd_done         (opf_cmd_done),
      .opf_cmd_busy         (opf_cmd_busy),
      .opf_cmd_macs         (opf_cmd_macs),
      .opf_a_spm_req_valid  (opf_a_spm_req_valid),
      .spm_opf_a_req_ready  (spm_opf_a_req_ready),
      .spm_opf_a_grant      (spm_opf_a_grant),
      .opf_a_spm_req        (opf_a_spm_req),
      .opf_a_spm_req_word_en(opf_a_spm_req_word_en),
      .spm_opf_a_rsp_valid  (spm_opf_a_rsp_valid),
      .spm_opf_a_rsp_rdata  (spm_opf_a_rsp_rdata),
      .opf_b_spm_req_valid  (opf_b_spm_req_valid),
      .spm_opf_b_req_ready  (spm_opf_b_req_ready),
      .spm_opf_b_grant      (spm_opf_b_grant),
      .opf_b_spm_req        (opf_b_spm_req),
      .opf_b_spm_req_word_en(opf_b_spm_req_word_en),
      .spm_opf_b_rsp_valid  (spm_opf_b_rsp_valid),
      .spm_opf_b_rsp_rdata  (spm_opf_b_rsp_rdata),
      .opf_s_spm_req_valid  (opf_s_spm_req_valid),
      .spm_opf_s_req_ready  (spm_opf_s_req_ready),
      .opf_s_spm_req        (opf_s_spm_req),
      .spm_opf_s_grant      (spm_opf_s_grant),
      .spm_opf_s_rsp_valid  (spm_opf_s_rsp_valid),
      .spm_opf_s_rsp_rdata  (spm_opf_s_rsp_rdata),
      .opf_a_spm_urgent     (opf_a_spm_urgent),
      .opf_b_spm_urgent     (opf_b_spm_urgent),
      .opf_s_spm_urgent     (opf_s_spm_urgent),
      .opf_dpe_a_bus        (opf_dpe_a_bus),
      .opf_dpe_b_bus        (opf_dpe_b_bus),
      .opf_dpe_b_meta       (opf_dpe_b_meta),
      .opf_dpe_ctrl         (opf_dpe_ctrl),
      .opf_acc_tile_valid   (opf_acc_tile_valid),
      .acc_opf_tile_ready   (acc_opf_tile_ready),
      .opf_acc_tile         (opf_acc_tile),
      .opf_acc_tile_bias    (opf_acc_tile_bias),
      .acc_opf_credit       (acc_opf_credit)
  );

  // Dot-product grid
  czn_dpe_grid #(
      .BUILD(BUILD)
  ) u_dpe (
      .clk           (matrix_clk),
      .rst_n         (rst_n_sync),
      .opf_dpe_a_bus (opf_dpe_a_bus),
      .opf_dpe_b_bus (opf_dpe_b_bus),
      .opf_dpe_b_meta(opf_dpe_b_meta),
      .opf_dpe_ctrl  (opf_dpe_ctrl),
      .dpe_acc_result(dpe_acc_result),
      .dpe_busy      (dpe_busy)
  );

  // Accumulators
  czn_acc #(
      .BUILD(BUILD)
  ) u_acc (
      .clk                   (matrix_clk),
      .rst_n                 (rst_n_sync),
      .dpe_acc_result        (dpe_acc_result),
      .opf_acc_tile_valid    (opf_acc_tile_valid),
      .acc_opf_tile_ready    (acc_opf_tile_ready),
      .opf_acc_tile          (opf_acc_tile),
      .opf_acc_tile_bias     (opf_acc_tile_bias),
      .acc_opf_credit        (acc_opf_credit),
      .acc_wr_spm_req_valid  (acc_wr_spm_req_valid),
      .spm_acc_wr_req_ready  (spm_acc_wr_req_ready),
      .spm_acc_wr_grant      (spm_acc_wr_grant),
      .acc_wr_spm_req        (acc_wr_spm_req),
      .acc_wr_spm_req_word_en(acc_wr_spm_req_word_en),
      .acc_wr_spm_req_wdata  (acc_wr_spm_req_wdata),
      .acc_wr_spm_req_wmask  (acc_wr_spm_req_wmask),
      .acc_cmd_done_valid    (acc_cmd_done_valid),
      .cmd_acc_done_ready    (cmd_acc_done_ready),
      .acc_cmd_done          (acc_cmd_done),
      .acc_busy              (acc_busy)
  );

  // GEMM completions: refused descriptors from opf, finished jobs from acc
  czn_done_merge u_gemm_done_merge (
      .clk                    (clk),
      .rst_n                  (rst_n_sync),
      .first_merge_done_valid (acc_cmd_done_valid),
      .merge_first_done_ready (cmd_acc_done_ready),
      .first_merge_done       (acc_cmd_done),
      .second_merge_done_valid(opf_cmd_done_valid),
      .merge_second_done_ready(cmd_opf_done_ready),
      .second_merge_done      (opf_cmd_done),
      .merge_cmd_done_valid   (gemm_cmd_done_valid),
      .cmd_merge_done_ready   (cmd_gemm_done_ready),
      .merge_cmd_done         (gemm_cmd_done)
  );

  // Quantizer
  czn_qnt #(
      .BUILD(BUILD)
  ) u_qnt (
      .clk                           (qnt_clk),
      .rst_n                         (rst_n_sync),
      .cmd_quant_job_valid           (cmd_quant_job_valid),
      .quant_cmd_job_ready           (quant_cmd_job_ready),
      .cmd_quant_job                 (cmd_quant_job),
      .quant_cmd_done_valid          (quant_cmd_done_valid),
      .cmd_quant_done_ready          (cmd_quant_done_ready),
      .quant_cmd_done                (quant_cmd_done),
      .qnt_rd_spm_req_valid          (qnt_rd_spm_req_valid),
      .spm_qnt_rd_req_ready          (spm_qnt_rd_req_ready),
      .spm_qnt_rd_grant              (spm_qnt_rd_grant),
      .qnt_rd_spm_req                (qnt_rd_spm_req),
      .qnt_rd_spm_req_word_en        (qnt_rd_spm_req_word_en),
      .spm_qnt_rd_rsp_valid          (spm_qnt_rd_rsp_valid),
      .spm_qnt_rd_rsp_rdata          (spm_qnt_rd_rsp_rdata),
      .qnt_row_wr_spm_req_valid      (qnt_row_wr_spm_req_valid),
      .spm_qnt_row_wr_req_ready      (spm_qnt_row_wr_req_ready),
      .spm_qnt_row_wr_grant          (spm_qnt_row_wr_grant),
      .qnt_row_wr_spm_req            (qnt_row_wr_spm_req),
      .qnt_row_wr_spm_req_word_en    (qnt_row_wr_spm_req_word_en),
      .qnt_row_wr_spm_req_wdata      (qnt_row_wr_spm_req_wdata),
      .qnt_row_wr_spm_req_wmask      (qnt_row_wr_spm_req_wmask),
      .qnt_row_wr_spm_req_scale_en   (qnt_row_wr_spm_req_scale_en),
      .qnt_row_wr_spm_req_scale_addr (qnt_row_wr_spm_req_scale_addr),
      .qnt_row_wr_spm_req_scale_wdata(qnt_row_wr_spm_req_scale_wdata),
      .qnt_col_wr_spm_req_valid      (qnt_col_wr_spm_req_valid),
      .spm_qnt_col_wr_req_ready      (spm_qnt_col_wr_req_ready),
      .spm_qnt_col_wr_grant          (spm_qnt_col_wr_grant),
      .qnt_col_wr_spm_req            (qnt_col_wr_spm_req),
      .qnt_col_wr_spm_req_word_en    (qnt_col_wr_spm_req_word_en),
      .qnt_col_wr_spm_req_wdata      (qnt_col_wr_spm_req_wdata),
      .qnt_col_wr_spm_req_wmask      (qnt_col_wr_spm_req_wmask),
      .qnt_col_wr_spm_req_scale_en   (qnt_col_wr_spm_req_scale_en),
      .qnt_col_wr_spm_req_scale_addr (qnt_col_wr_spm_req_scale_addr),
      .qnt_col_wr_spm_req_scale_wdata(qnt_col_wr_spm_req_scale_wdata),
      .qnt_busy                      (qnt_busy)
  );

  // Vector unit
  czn_vpu #(
      .BUILD(BUILD)
  ) u_vpu (
      .clk                   (vpu_clk),
      .rst_n                 (rst_n_sync),
      .cmd_vector_job_valid  (cmd_vector_job_valid),
      .vector_cmd_job_ready  (vector_cmd_job_ready),
      .cmd_vector_job        (cmd_vector_job),
      .vector_cmd_done_valid (vector_cmd_done_valid),
      .cmd_vector_done_ready (cmd_vector_done_ready),
      .vector_cmd_done       (vector_cmd_done),
      .vpu_rd_spm_req_valid  (vpu_rd_spm_req_valid),
      .spm_vpu_rd_req_ready  (spm_vpu_rd_req_ready),
      .spm_vpu_rd_grant      (spm_vpu_rd_grant),
      .vpu_rd_spm_req        (vpu_rd_spm_req),
      .vpu_rd_spm_req_word_en(vpu_rd_spm_req_word_en),
      .spm_vpu_rd_rsp_valid  (spm_vpu_rd_rsp_valid),
      .spm_vpu_rd_rsp_rdata  (spm_vpu_rd_rsp_rdata),
      .vpu_wr_spm_req_valid  (vpu_wr_spm_req_valid),
      .spm_vpu_wr_req_ready  (spm_vpu_wr_req_ready),
      .spm_vpu_wr_grant      (spm_vpu_wr_grant),
      .vpu_wr_spm_req        (vpu_wr_spm_req),
      .vpu_wr_spm_req_word_en(vpu_wr_spm_req_word_en),
      .vpu_wr_spm_req_wdata  (vpu_wr_spm_req_wdata),
      .vpu_wr_spm_req_wmask  (vpu_wr_spm_req_wmask),
      .vpu_busy              (vpu_busy)
  );

endmodule
