// Formal harness of descriptor prefetch against an in-order command read port
module czn_cmd_fetch_formal
  import czn_pkg::*;
  import czn_cmd_pkg::*;
#(
    parameter int unsigned READS_OUT = 3
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   pwr_cmd_stop,
    input logic       [RINGS-1:0][AXI_ADDR_W-1:0] regs_ring_base,
    input ring_size_t [RINGS-1:0]                 regs_ring_size,
    input logic       [RINGS-1:0]                 tail_judge,
    input ring_ptr_t  [RINGS-1:0]                 tail_new,
    input logic       [RINGS-1:0]                 regs_ring_aborting,
    input logic       [RINGS-1:0]                 regs_ring_flush,
    input logic                                   dispatch_fetch_take_valid,
    input ring_idx_t                              dispatch_fetch_take_ring,
    input logic                                   cmd_dma_rd_req_ready,
    input logic                                   dma_cmd_rd_rsp_valid,
    input axi_resp_e                              dma_cmd_rd_rsp_resp,
    input desc_sync_t                             dma_cmd_rd_rsp_sync,
    input logic       [      3:0]                 dma_cmd_rd_rsp_opcode
);

  localparam int unsigned OUT_W = $clog2(READS_OUT + 1);

  logic cmd_live_q;
  logic started_q;
  ring_ptr_t [RINGS-1:0] head_q;
  ring_ptr_t [RINGS-1:0] tail_q;
  logic cmd_dma_rd_req_valid;
  cmd_rd_req_t cmd_dma_rd_req;
  logic dma_cmd_rd_rsp_ready;
  cmd_rd_rsp_t dma_cmd_rd_rsp;
  logic [OUT_W-1:0] reads_out_q;
  cmd_rd_req_t reads_q[READS_OUT];
  logic read_request_fire;
  logic read_response_fire;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [RINGS-1:0] fetch_dispatch_valid;
  logic [RINGS-1:0] fetch_dispatch_read_ok;
  logic [RINGS-1:0] fetch_ring_caught_up;
  logic [RINGS-1:0] fetch_ring_idle;
  ring_ptr_t [RINGS-1:0] fetch_ring_count;
  logic [RINGS-1:0] tail_accept;
  desc_t [RINGS-1:0] fetch_dispatch_desc;
  desc_info_t [RINGS-1:0] fetch_dispatch_info;
  sem_op_t [RINGS-1:0] fetch_ring_wait0;
  sem_op_t [RINGS-1:0] fetch_ring_wait1;
  sem_select_t [RINGS-1:0] fetch_ring_wait0_select;
  sem_select_t [RINGS-1:0] fetch_ring_wait1_select;
  logic fetch_cmd_idle;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_live_q <= 1'b0;
    end else begin
      cmd_live_q <= 1'b1;
    end
  end

  czn_cmd_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_live(cmd_live_q),
      .pwr_cmd_stop(pwr_cmd_stop),
      .regs_ring_base(regs_ring_base),
      .regs_ring_size(regs_ring_size),
      .regs_ring_tail(tail_q),
      .regs_ring_tail_hold(tail_judge),
      .regs_ring_aborting(regs_ring_aborting),
      .dispatch_ring_head(head_q),
      .regs_ring_flush(regs_ring_flush),
      .dispatch_fetch_take_valid(dispatch_fetch_take_valid),
      .dispatch_fetch_take_ring(dispatch_fetch_take_ring),
      .cmd_dma_rd_req_valid(cmd_dma_rd_req_valid),
      .cmd_dma_rd_req_ready(cmd_dma_rd_req_ready),
      .cmd_dma_rd_req(cmd_dma_rd_req),
      .dma_cmd_rd_rsp_valid(dma_cmd_rd_rsp_valid),
      .dma_cmd_rd_rsp_ready(dma_cmd_rd_rsp_ready),
      .dma_cmd_rd_rsp(dma_cmd_rd_rsp),
      .fetch_dispatch_valid(fetch_dispatch_valid),
      .fetch_dispatch_read_ok(fetch_dispatch_read_ok),
      .fetch_ring_caught_up(fetch_ring_caught_up),
      .fetch_ring_idle(fetch_ring_idle),
      .fetch_ring_count(fetch_ring_count),
      .fetch_dispatch_desc(fetch_dispatch_desc),
      .fetch_dispatch_info(fetch_dispatch_info),
      .fetch_ring_wait0(fetch_ring_wait0),
      .fetch_ring_wait1(fetch_ring_wait1),
      .fetch_ring_wait0_select(fetch_ring_wait0_select),
      .fetch_ring_wait1_select(fetch_ring_wait1_select),
      .fetch_cmd_idle(fetch_cmd_idle)
  );

  // Dispatch heads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
    end else if (dispatch_fetch_take_valid) begin
      head_q[dispatch_fetch_take_ring] <= head_q[dispatch_fetch_take_ring] + 1'b1;
    end
  end

  // Host tail writes, judged as the register file does: at most a whole ring ahead of the head,
  // never behind the fetch count, never while the ring aborts. The fetch unit sees the judge
  // cycle, so a write may move the tail back over descriptors not yet read.
  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      tail_accept[r] = tail_judge[r] && !regs_ring_aborting[r] &&
          (ring_ptr_t'(tail_new[r] - head_q[r]) <= ring_ptr_t'(1 << RING_SIZE_LOG2_MAX)) &&
          (ring_ptr_t'(tail_new[r] - head_q[r]) >= ring_ptr_t'(fetch_ring_count[r] - head_q[r]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= '0;
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        if (tail_accept[r]) begin
          tail_q[r] <= tail_new[r];
        end
      end
    end
  end

  // Command read port
  // Descriptor reads share one AXI ID, so they are answered in the order they were taken.
  always_comb begin
    dma_cmd_rd_rsp = '0;
    dma_cmd_rd_rsp.ring = reads_q[0].ring;
    dma_cmd_rd_rsp.slot = reads_q[0].slot;
    dma_cmd_rd_rsp.resp = dma_cmd_rd_rsp_resp;
    dma_cmd_rd_rsp.desc.sync = dma_cmd_rd_rsp_sync;
    dma_cmd_rd_rsp.desc.ctrl.opcode = dma_cmd_rd_rsp_opcode;
  end

  assign read_request_fire  = cmd_dma_rd_req_valid && cmd_dma_rd_req_ready;
  assign read_response_fire = dma_cmd_rd_rsp_valid && dma_cmd_rd_rsp_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_out_q <= '0;
      for (int i = 0; i < READS_OUT; i++) begin
        reads_q[i] <= '0;
      end
    end else begin
      reads_out_q <= reads_out_q + read_request_fire - read_response_fire;
      for (int i = 0; i < READS_OUT; i++) begin
        if (read_response_fire) begin
          if (read_request_fire && (i == int'(reads_out_q) - 1)) begin
            reads_q[i] <= cmd_dma_rd_req;
          end else if (i < READS_OUT - 1) begin
            reads_q[i] <= reads_q[i+1];
          end
        end else if (read_request_fire && (i == int'(reads_out_q))) begin
          reads_q[i] <= cmd_dma_rd_req;
        end
      end
    end
  end

  // Assumptions
  // Dispatch takes a head only once it has arrived, except that an abort may take one that was
  // never fetched. The register file flushes a ring only while it is empty and nothing of it is
  // being fetched.
  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (dispatch_fetch_take_valid) begin
      assume (fetch_dispatch_valid[dispatch_fetch_take_ring] ||
              (regs_ring_aborting[dispatch_fetch_take_ring] &&
               fetch_ring_caught_up[dispatch_fetch_take_ring]));
      assume (!regs_ring_flush[dispatch_fetch_take_ring]);
      assume (tail_q[dispatch_fetch_take_ring] != head_q[dispatch_fetch_take_ring]);
    end
    for (int r = 0; r < RINGS; r++) begin
      // A take and an accepted tail write of one ring never meet, because the head only moves
      // up to the tail and the write is judged against the head of the same cycle
      if (dispatch_fetch_take_valid && (dispatch_fetch_take_ring == RING_W'(r))) begin
        assume (!tail_accept[r] || (ring_ptr_t'(tail_new[r] - head_q[r]) != '0));
      end
      if (regs_ring_flush[r]) begin
        assume (fetch_ring_idle[r] && (tail_q[r] == head_q[r]));
      end
    end
    if (reads_out_q == READS_OUT) begin
      assume (!cmd_dma_rd_req_ready);
    end
    if (reads_out_q == 0) begin
      assume (!dma_cmd_rd_rsp_valid);
    end
  end

  // Induction lemmas
  // Per ring, the slots fill in ring order: the valid slots hold the descriptors from the head
  // on, and the reads still owed (queued at the port or in the request register) follow them.
  logic [RINGS-1:0] ring_consistent;

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      logic [1:0] valid_count;
      logic [2:0] owed;
      logic [1:0] next;
      valid_count = 2'(u_fetch.slot_valid_q[r][0]) + 2'(u_fetch.slot_valid_q[r][1]);
      owed = '0;
      ring_consistent[r] = (ring_ptr_t'(tail_q[r] - head_q[r]) >= ring_ptr_t'(u_fetch.ahead_q[r])) &&
          (ring_ptr_t'(tail_q[r] - head_q[r]) <= ring_ptr_t'(1 << RING_SIZE_LOG2_MAX)) &&
          (u_fetch.head_slot_q[r] == head_q[r][0]) &&
          (u_fetch.head_valid_q[r] == u_fetch.slot_valid_q[r][head_q[r][0]]) &&
          ((valid_count != 2'd1) || u_fetch.slot_valid_q[r][head_q[r][0]]);
      for (int i = 0; i < READS_OUT; i++) begin
        if ((i < int'(reads_out_q)) && (reads_q[i].ring == RING_W'(r))) begin
          next = 2'(head_q[r][0]) + valid_count + 2'(owed);
          if (reads_q[i].slot != next[0]) ring_consistent[r] = 1'b0;
          owed = owed + 1'b1;
        end
      end
      if (u_fetch.request_valid_q && (u_fetch.request_q.ring == RING_W'(r))) begin
        next = 2'(head_q[r][0]) + valid_count + 2'(owed);
        if (u_fetch.request_q.slot != next[0]) ring_consistent[r] = 1'b0;
        owed = owed + 1'b1;
      end
      if (3'(u_fetch.pending_q[r]) != owed) ring_consistent[r] = 1'b0;
      if (3'(u_fetch.ahead_q[r]) != owed + 3'(valid_count)) ring_consistent[r] = 1'b0;
    end
  end

  always_comb begin
    if (rst_n) begin
      lemma_reads_out : assert (reads_out_q <= READS_OUT);
      lemma_ring_order : assert (ring_consistent == '1);
    end
  end

endmodule
