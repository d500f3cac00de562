// AXI read channels shared by the load engine and descriptor fetches
//
// Load bursts and descriptor reads take turns on AR while fewer than 16 read
// bursts are outstanding. R beats are steered by ID: job data to the load
// engine, descriptor beats into a 64-byte response for the command unit.
module czn_dma_rd_mux
  import czn_pkg::*;
  import czn_dma_pkg::*;
#(
    parameter czn_build_e BUILD = CZN_BUILD_SMALL
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      load_ar_valid,
    output logic                                      load_ar_ready,
    input  logic        [             DMA_ADDR_W-1:0] load_ar_addr,
    input  logic        [              AXI_LEN_W-1:0] load_ar_len,
    output logic                                      load_r_valid,
    input  logic                                      load_r_ready,
    output logic        [build_axi_data_w(BUILD)-1:0] load_r_data,
    output axi_resp_e                                 load_r_resp,
    input  logic                                      cmd_dma_rd_req_valid,
    output logic                                      cmd_dma_rd_req_ready,
    input  cmd_rd_req_t                               cmd_dma_rd_req,
    output logic                                      dma_cmd_rd_rsp_valid,
    input  logic                                      cmd_dma_rd_rsp_ready,
    output cmd_rd_rsp_t                               dma_cmd_rd_rsp,
    output logic        [               AXI_ID_W-1:0] m_axi_arid,
    output logic        [             AXI_ADDR_W-1:0] m_axi_araddr,
    output logic        [              AXI_LEN_W-1:0] m_axi_arlen,
    output logic                                      m_axi_arvalid,
    input  logic                                      m_axi_arready,
    input  logic        [               AXI_ID_W-1:0] m_axi_rid,
    input  logic        [build_axi_data_w(BUILD)-1:0] m_axi_rdata,
    input  logic        [                        1:0] m_axi_rresp,
    input  logic                                      m_axi_rlast,
    input  logic                                      m_axi_rvalid,
    output logic                                      m_axi_rready,
    output logic                                      outstanding
);

  localparam int unsigned DATA_W = build_axi_data_w(BUILD);
  localparam int unsigned BYTES = DATA_W / 8;
  localparam int unsigned DESC_BEATS = DESC_BYTES / BYTES;
  localparam int unsigned COUNT_W = $clog2(AXI_MAX_OUTSTANDING + 1);
  localparam int unsigned AR_W = AXI_ID_W + AXI_ADDR_W + AXI_LEN_W;
  localparam int unsigned R_W = AXI_ID_W + DATA_W + 2 + 1;

  typedef struct packed {
    logic [RING_W-1:0] ring;
    logic              slot;
  } fetch_t;

  logic alive_q;
  logic [COUNT_W-1:0] count_q;
  logic room;
  logic prefer_cmd_q;
  logic grant_cmd;
  logic grant_load;
  logic skid_in_ready;
  logic [AR_W-1:0] ar_data;
  logic ar_push;
  logic fetch_push_ready;
  logic fetch_valid;
  logic fetch_ready;
  fetch_t fetch;
  fetch_t fetch_push;
  logic r_last_fire;
  logic [1:0] load_errors_q;
  logic load_error_in;
  logic load_error_out;
  logic load_request;

  logic r_valid;
  logic r_ready;
  logic [AXI_ID_W-1:0] r_id;
  logic [DATA_W-1:0] r_data;
  logic [1:0] r_resp;
  logic r_last;
  logic r_to_cmd;
  logic cmd_beat_ready;
  logic cmd_beat_fire;
  logic [$clog2(DESC_BEATS+1)-1:0] desc_beat_q;
  logic [DESC_W-1:0] desc_q;
  logic [1:0] worst_q;
  logic [1:0] beat_worst;
  logic unused_fetch_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // Arbitration
  // A load request waits while a job's error beat sits in the R slice, because the load
  // engine learns of the error only as the beat leaves the slice. Otherwise bursts
  // granted meanwhile would follow the error response out.
  assign load_request = load_ar_valid && (load_errors_q == '0);
  assign room = (count_q < COUNT_W'(AXI_MAX_OUTSTANDING)) && skid_in_ready && alive_q;
  assign grant_cmd = room && cmd_dma_rd_req_valid && fetch_push_ready &&
      (prefer_cmd_q || !load_request);
  assign grant_load = room && load_request && !grant_cmd;
  assign cmd_dma_rd_req_ready = grant_cmd;
  assign load_ar_ready = grant_load;
  assign ar_push = grant_cmd || grant_load;
  assign ar_data = grant_cmd ?
      {AXI_ID_CMD, cmd_dma_rd_req.addr & ~AXI_ADDR_W'(DESC_BYTES - 1), AXI_LEN_W'(DESC_BEATS - 1)} :
      {AXI_ID_JOB, load_ar_addr, load_ar_len};
  assign r_last_fire = m_axi_rvalid && m_axi_rready && m_axi_rlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      prefer_cmd_q <= 1'b0;
      load_errors_q <= '0;
    end else begin
      count_q <= count_q + COUNT_W'(ar_push) - COUNT_W'(r_last_fire);
      if (ar_push) begin
        prefer_cmd_q <= grant_load;
      end
      load_errors_q <= load_errors_q + 2'(load_error_in) - 2'(load_error_out);
    end
  end

  czn_skid #(
      .WIDTH(AR_W)
  ) u_ar_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_push),
      .in_ready (skid_in_ready),
      .in_data  (ar_data),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data ({m_axi_arid, m_axi_araddr, m_axi_arlen})
  );

  assign fetch_push.ring = cmd_dma_rd_req.ring;
  assign fetch_push.slot = cmd_dma_rd_req.slot;

  czn_fifo #(
      .WIDTH($bits(fetch_t)),
      .DEPTH(AXI_MAX_OUTSTANDING)
  ) u_fetch_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(grant_cmd),
      .push_ready(fetch_push_ready),
      .push_data (fetch_push),
      .pop_valid (fetch_valid),
      .pop_ready (fetch_ready),
      .pop_data  (fetch),
      .level     ()
  );

  // Read data
  czn_skid #(
      .WIDTH(R_W)
  ) u_r_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_axi_rvalid),
      .in_ready (m_axi_rready),
      .in_data  ({m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}),
      .out_valid(r_valid),
      .out_ready(r_ready),
      .out_data ({r_id, r_data, r_resp, r_last})
  );

  // Job error beats in the R slice
  assign load_error_in = m_axi_rvalid && m_axi_rready && (m_axi_rid == AXI_ID_JOB) &&
      m_axi_rresp[1];
  assign load_error_out = r_valid && r_ready && !r_to_cmd && r_resp[1];

  assign r_to_cmd = (r_id == AXI_ID_CMD);
  assign load_r_valid = r_valid && !r_to_cmd;
  assign load_r_data = r_data;
  assign load_r_resp = axi_resp_e'(r_resp);
  assign cmd_beat_ready = !dma_cmd_rd_rsp_valid;
  assign r_ready = r_to_cmd ? cmd_beat_ready : load_r_ready;
  assign cmd_beat_fire = r_valid && r_to_cmd && cmd_beat_ready;

  // Descriptor assembly
  assign beat_worst = r_resp[1] ? r_resp : 2'b00;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_beat_q <= '0;
      dma_cmd_rd_rsp_valid <= 1'b0;
    end else begin
      if (cmd_beat_fire) begin
        desc_beat_q <= r_last ? '0 : desc_beat_q + 1'b1;
      end
      if (cmd_beat_fire && r_last) begin
        dma_cmd_rd_rsp_valid <= 1'b1;
      end else if (cmd_dma_rd_rsp_ready) begin
        dma_cmd_rd_rsp_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_beat_fire) begin
      desc_q[desc_beat_q*DATA_W+:DATA_W] <= r_data;
      worst_q <= ((desc_beat_q == '0) || (beat_worst > worst_q)) ? beat_worst : worst_q;
    end
  end

  assign unused_fetch_valid = fetch_valid;
  assign fetch_ready = dma_cmd_rd_rsp_valid && cmd_dma_rd_rsp_ready;

  // Outstanding until the last response has left the block
  assign outstanding = (count_q != '0) || r_valid || dma_cmd_rd_rsp_valid;
  assign dma_cmd_rd_rsp.ring = fetch.ring;
  assign dma_cmd_rd_rsp.slot = fetch.slot;
  assign dma_cmd_rd_rsp.resp = axi_resp_e'(worst_q);
  assign dma_cmd_rd_rsp.desc = desc_t'(desc_q);

endmodule
