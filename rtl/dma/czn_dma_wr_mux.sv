// AXI write channels shared by the store engine and completion records
//
// Store bursts and record writes take turns on AW while fewer than 16 write
// bursts are outstanding. W follows the order in which AW was accepted, one
// whole burst at a time, and B is steered back by ID.
module czn_dma_wr_mux
  import czn_pkg::*;
  import czn_dma_pkg::*;
#(
    parameter czn_build_e BUILD = CZN_BUILD_SMALL
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        store_aw_valid,
    output logic                                        store_aw_ready,
    input  logic        [               DMA_ADDR_W-1:0] store_aw_addr,
    input  logic        [                AXI_LEN_W-1:0] store_aw_len,
    input  logic                                        store_w_valid,
    output logic                                        store_w_ready,
    input  logic        [  build_axi_data_w(BUILD)-1:0] store_w_data,
    input  logic        [build_axi_data_w(BUILD)/8-1:0] store_w_strb,
    input  logic                                        store_w_last,
    output logic                                        store_b_valid,
    input  logic                                        store_b_ready,
    output axi_resp_e                                   store_b_resp,
    input  logic                                        cmd_dma_wr_req_valid,
    output logic                                        cmd_dma_wr_req_ready,
    input  cmd_wr_req_t                                 cmd_dma_wr_req,
    output logic                                        dma_cmd_wr_rsp_valid,
    input  logic                                        cmd_dma_wr_rsp_ready,
    output cmd_wr_rsp_t                                 dma_cmd_wr_rsp,
    output logic        [                 AXI_ID_W-1:0] m_axi_awid,
    output logic        [               AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic        [                AXI_LEN_W-1:0] m_axi_awlen,
    output logic                                        m_axi_awvalid,
    input  logic                                        m_axi_awready,
    output logic        [  build_axi_data_w(BUILD)-1:0] m_axi_wdata,
    output logic        [build_axi_data_w(BUILD)/8-1:0] m_axi_wstrb,
    output logic                                        m_axi_wlast,
    output logic                                        m_axi_wvalid,
    input  logic                                        m_axi_wready,
    input  logic        [                 AXI_ID_W-1:0] m_axi_bid,
    input  logic        [                          1:0] m_axi_bresp,
    input  logic                                        m_axi_bvalid,
    output logic                                        m_axi_bready,
    output logic                                        outstanding
);

  localparam int unsigned DATA_W = build_axi_data_w(BUILD);
  localparam int unsigned BYTES = DATA_W / 8;
  localparam int unsigned LANE_W = $clog2(BYTES);
  localparam int unsigned RECORD_BYTES = 8;
  localparam int unsigned COUNT_W = $clog2(AXI_MAX_OUTSTANDING + 1);
  localparam int unsigned AW_W = AXI_ID_W + AXI_ADDR_W + AXI_LEN_W;
  localparam int unsigned W_W = DATA_W + BYTES + 1;
  localparam int unsigned B_W = AXI_ID_W + 2;
  localparam int unsigned CMD_W_DEPTH = 2;
  localparam int unsigned ORDER_LEVEL_W = $clog2(AXI_MAX_OUTSTANDING + 1);

  logic alive_q;
  logic [COUNT_W-1:0] count_q;
  logic room;
  logic prefer_cmd_q;
  logic grant_cmd;
  logic grant_store;
  logic aw_in_ready;
  logic aw_push;
  logic [AW_W-1:0] aw_data;
  logic b_fire_axi;
  logic [1:0] store_errors_q;
  logic store_error_in;
  logic store_error_out;
  logic store_request;

  logic record_push_ready;
  logic record_valid;
  logic record_ready;
  logic [DATA_W+BYTES-1:0] record;
  logic [DATA_W-1:0] record_data;
  logic [BYTES-1:0] record_strb;
  logic [LANE_W-4:0] record_lane;
  logic ring_push_ready;
  logic ring_valid;
  logic ring_ready;
  logic [RING_W-1:0] ring;

  logic order_push;
  logic order_push_cmd;
  logic [ORDER_LEVEL_W-1:0] order_level_q;
  logic [ORDER_LEVEL_W-1:0] order_write_slot;
  logic [AXI_MAX_OUTSTANDING-1:0] order_cmd_q;
  logic order_valid;
  logic order_ready;
  logic order_cmd;
  logic w_in_valid;
  logic w_in_ready;
  logic [W_W-1:0] w_in_data;
  logic w_in_last;

  logic b_valid;
  logic b_ready;
  logic [AXI_ID_W-1:0] b_id;
  logic [1:0] b_resp;
  logic b_to_cmd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // Arbitration
  // A store request waits while a job's error response sits in the B slice, because the
  // store engine learns of the error only as the response leaves the slice. Otherwise
  // bursts granted meanwhile would follow the error response out.
  assign store_request = store_aw_valid && (store_errors_q == '0);
  assign room = (count_q < COUNT_W'(AXI_MAX_OUTSTANDING)) && aw_in_ready && alive_q;
  assign grant_cmd = room && cmd_dma_wr_req_valid && record_push_ready && ring_push_ready &&
      (prefer_cmd_q || !store_request);
  assign grant_store = room && store_request && !grant_cmd;
  assign cmd_dma_wr_req_ready = grant_cmd;
  assign store_aw_ready = grant_store;
  assign aw_push = grant_cmd || grant_store;
  assign aw_data = grant_cmd ?
      {AXI_ID_CMD, cmd_dma_wr_req.addr & ~AXI_ADDR_W'(BYTES - 1), AXI_LEN_W'(0)} :
      {AXI_ID_JOB, store_aw_addr, store_aw_len};
  assign b_fire_axi = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      prefer_cmd_q <= 1'b0;
      store_errors_q <= '0;
    end else begin
      count_q <= count_q + COUNT_W'(aw_push) - COUNT_W'(b_fire_axi);
      if (aw_push) begin
        prefer_cmd_q <= grant_store;
      end
      store_errors_q <= store_errors_q + 2'(store_error_in) - 2'(store_error_out);
    end
  end

  czn_skid #(
      .WIDTH(AW_W)
  ) u_aw_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_push),
      .in_ready (aw_in_ready),
      .in_data  (aw_data),
      .out_valid(m_axi_awvalid),
      .out_ready(m_axi_awready),
      .out_data ({m_axi_awid, m_axi_awaddr, m_axi_awlen})
  );

  // Completion record beat
  assign record_lane = cmd_dma_wr_req.addr[LANE_W-1:3];
  assign record_data = DATA_W'(cmd_dma_wr_req.record) << {record_lane, 6'd0};
  assign record_strb = BYTES'({RECORD_BYTES{1'b1}}) << {record_lane, 3'd0};

  czn_fifo #(
      .WIDTH(DATA_W + BYTES),
      .DEPTH(CMD_W_DEPTH)
  ) u_record_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(grant_cmd),
      .push_ready(record_push_ready),
      .push_data ({record_data, record_strb}),
      .pop_valid (record_valid),
      .pop_ready (record_ready),
      .pop_data  (record),
      .level     ()
  );

  czn_fifo #(
      .WIDTH(RING_W),
      .DEPTH(AXI_MAX_OUTSTANDING)
  ) u_ring_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(grant_cmd),
      .push_ready(ring_push_ready),
      .push_data (cmd_dma_wr_req.ring),
      .pop_valid (ring_valid),
      .pop_ready (ring_ready),
      .pop_data  (ring),
      .level     ()
  );

  // W order follows AW as accepted on the bus
  // The order queue shifts towards its head on every pop, so the W steering starts from a
  // flop rather than a read select. That select reached the store engine's W ready and, through
  // it, the realigner's load enables. It holds one entry per outstanding write burst, so it
  // never overflows.
  assign order_push = m_axi_awvalid && m_axi_awready;
  assign order_push_cmd = (m_axi_awid == AXI_ID_CMD);
  assign order_valid = (order_level_q != '0);
  assign order_cmd = order_cmd_q[0];
  assign order_write_slot = order_level_q - ORDER_LEVEL_W'(order_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_level_q <= '0;
    end else if (order_push != order_ready) begin
      order_level_q <= order_push ? order_level_q + 1'b1 : order_level_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < AXI_MAX_OUTSTANDING; slot++) begin
      if (order_push && (order_write_slot == ORDER_LEVEL_W'(slot))) begin
        order_cmd_q[slot] <= order_push_cmd;
      end else if (order_ready && (slot < AXI_MAX_OUTSTANDING - 1)) begin
        order_cmd_q[slot] <= order_cmd_q[(slot+1)%AXI_MAX_OUTSTANDING];
      end
    end
  end

  assign w_in_valid = order_valid && (order_cmd ? record_valid : store_w_valid);
  assign w_in_last = order_cmd ? 1'b1 : store_w_last;
  assign w_in_data = order_cmd ? {record, 1'b1} : {store_w_data, store_w_strb, store_w_last};
  assign record_ready = order_valid && order_cmd && w_in_ready;
  assign store_w_ready = order_valid && !order_cmd && w_in_ready;
  assign order_ready = w_in_valid && w_in_ready && w_in_last;

  czn_skid #(
      .WIDTH(W_W)
  ) u_w_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_in_valid),
      .in_ready (w_in_ready),
      .in_data  (w_in_data),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data ({m_axi_wdata, m_axi_wstrb, m_axi_wlast})
  );

  // Write responses
  czn_skid #(
      .WIDTH(B_W)
  ) u_b_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_axi_bvalid),
      .in_ready (m_axi_bready),
      .in_data  ({m_axi_bid, m_axi_bresp}),
      .out_valid(b_valid),
      .out_ready(b_ready),
      .out_data ({b_id, b_resp})
  );

  // Job error responses in the B slice
  assign store_error_in = b_fire_axi && (m_axi_bid == AXI_ID_JOB) && m_axi_bresp[1];
  assign store_error_out = b_valid && b_ready && !b_to_cmd && b_resp[1];

  assign b_to_cmd = (b_id == AXI_ID_CMD);
  assign store_b_valid = b_valid && !b_to_cmd;
  assign store_b_resp = axi_resp_e'(b_resp);
  assign dma_cmd_wr_rsp_valid = b_valid && b_to_cmd && ring_valid;
  assign dma_cmd_wr_rsp.ring = ring;
  assign dma_cmd_wr_rsp.resp = axi_resp_e'(b_resp[1] ? b_resp : 2'b00);
  assign b_ready = b_to_cmd ? (ring_valid && cmd_dma_wr_rsp_ready) : store_b_ready;
  assign ring_ready = b_valid && b_to_cmd && ring_valid && cmd_dma_wr_rsp_ready;

  // Outstanding until the last response has left the block
  assign outstanding = (count_q != '0) || b_valid;

endmodule
