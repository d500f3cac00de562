// Prefetch checks: at most two ahead, never past the tail, consistent counts, responses into
// empty slots, slot descriptors kept across their clock gates, read errors kept with the head
module czn_cmd_fetch_chk
  import czn_pkg::*;
  import czn_cmd_pkg::*;
#(
    parameter int unsigned AHEAD_W = 2
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic        [RINGS-1:0][AHEAD_W-1:0] ahead_q,
    input ring_ptr_t   [RINGS-1:0]              fetch_count_q,
    input ring_ptr_t   [RINGS-1:0]              dispatch_ring_head,
    input ring_ptr_t   [RINGS-1:0]              regs_ring_tail,
    input logic        [RINGS-1:0]              head_slot_q,
    input logic        [RINGS-1:0][  SLOTS-1:0] slot_valid_q,
    input logic                                 response_fire,
    input ring_idx_t                            rd_rsp_ring,
    input logic                                 rd_rsp_slot,
    input axi_resp_e                            rd_rsp_resp,
    input logic        [RINGS-1:0][  SLOTS-1:0] slot_read_ok_q,
    input logic        [RINGS-1:0]              head_read_ok_q,
    input logic                                 cmd_dma_rd_req_valid,
    input logic                                 cmd_dma_rd_req_ready,
    input cmd_rd_req_t                          cmd_dma_rd_req,
    input logic        [RINGS-1:0][  SLOTS-1:0] slot_fill,
    input desc_t       [RINGS-1:0][  SLOTS-1:0] slot_desc,
    input desc_t                                rd_rsp_desc,
    input sem_op_t     [RINGS-1:0]              head_wait0_q,
    input sem_op_t     [RINGS-1:0]              head_wait1_q,
    input sem_select_t [RINGS-1:0]              head_wait0_select_q,
    input sem_select_t [RINGS-1:0]              head_wait1_select_q
);

  logic within_slots;
  logic within_tail;
  logic counts_agree;
  logic slot_free;
  logic request_held_q;
  logic selects_agree;
  logic [RINGS-1:0][SLOTS-1:0] shadow_read_ok_q;
  logic read_ok_agree;
  cmd_rd_req_t request_q;
  // Read only by the formal properties, which have no $stable
  /* verilator lint_off UNUSEDSIGNAL */
  logic request_stable;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    within_slots = 1'b1;
    within_tail  = 1'b1;
    counts_agree = 1'b1;
    for (int r = 0; r < RINGS; r++) begin
      if (ahead_q[r] > AHEAD_W'(SLOTS)) within_slots = 1'b0;
      if ((regs_ring_tail[r] - dispatch_ring_head[r]) < (fetch_count_q[r] - dispatch_ring_head[r]))
        within_tail = 1'b0;
      if (fetch_count_q[r] - dispatch_ring_head[r] != RING_PTR_W'(ahead_q[r])) counts_agree = 1'b0;
      if (head_slot_q[r] != dispatch_ring_head[r][0]) counts_agree = 1'b0;
    end
  end

  assign slot_free = !response_fire || !slot_valid_q[rd_rsp_ring][rd_rsp_slot];
  assign request_stable = !request_held_q ||
      (cmd_dma_rd_req_valid && (cmd_dma_rd_req == request_q));

  // A request offered and not taken must be offered again unchanged
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_held_q <= 1'b0;
    end else begin
      request_held_q <= cmd_dma_rd_req_valid && !cmd_dma_rd_req_ready;
    end
  end

  always_ff @(posedge clk) begin
    request_q <= cmd_dma_rd_req;
  end

  // The head waits' one-hot selects follow the waits they were decoded from
  always_comb begin
    selects_agree = 1'b1;
    for (int r = 0; r < RINGS; r++) begin
      if ((head_wait0_select_q[r] != sem_select(
              head_wait0_q[r].enable, head_wait0_q[r].sem
          )) || (head_wait1_select_q[r] != sem_select(
              head_wait1_q[r].enable, head_wait1_q[r].sem
          ))) begin
        selects_agree = 1'b0;
      end
    end
  end

  // Shadow of the read responses per slot
  // The head may offer its fields to a completion only if its slot is full and was filled
  // without SLVERR or DECERR.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_read_ok_q <= '0;
    end else if (response_fire) begin
      shadow_read_ok_q[rd_rsp_ring][rd_rsp_slot] <=
          (rd_rsp_resp != AXI_RESP_SLVERR) && (rd_rsp_resp != AXI_RESP_DECERR);
    end
  end

  always_comb begin
    read_ok_agree = 1'b1;
    for (int r = 0; r < RINGS; r++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_valid_q[r][s] && (slot_read_ok_q[r][s] != shadow_read_ok_q[r][s])) begin
          read_ok_agree = 1'b0;
        end
      end
      if (head_read_ok_q[r] !=
          (slot_valid_q[r][head_slot_q[r]] && shadow_read_ok_q[r][head_slot_q[r]])) begin
        read_ok_agree = 1'b0;
      end
    end
  end

`ifndef FORMAL
  read_ok_kept :
  assert property (@(posedge clk) disable iff (!rst_n) read_ok_agree)
  else $error("a head's read OK flag does not follow the response that filled its slot");

  head_selects :
  assert property (@(posedge clk) disable iff (!rst_n) selects_agree)
  else $error("head wait select does not match its wait");

  // Shadow slots on the free-running clock
  // A full slot must hold the descriptor that last filled it. The proofs step every flop on one
  // clock and ignore the gates, so this check runs in simulation only.
  desc_t [RINGS-1:0][SLOTS-1:0] shadow_desc_q;
  logic slots_kept;

  always_ff @(posedge clk) begin
    for (int r = 0; r < RINGS; r++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_fill[r][s]) begin
          shadow_desc_q[r][s] <= rd_rsp_desc;
        end
      end
    end
  end

  always_comb begin
    slots_kept = 1'b1;
    for (int r = 0; r < RINGS; r++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_valid_q[r][s] && (slot_desc[r][s] != shadow_desc_q[r][s])) slots_kept = 1'b0;
      end
    end
  end

  slot_desc_kept :
  assert property (@(posedge clk) disable iff (!rst_n) slots_kept)
  else $error("a descriptor slot lost a write");

  prefetch_within_slots :
  assert property (@(posedge clk) disable iff (!rst_n) within_slots)
  else $error("a ring fetched more than two descriptors ahead");

  prefetch_within_tail :
  assert property (@(posedge clk) disable iff (!rst_n) within_tail)
  else $error("a ring read a descriptor at or past its tail");

  prefetch_counts_agree :
  assert property (@(posedge clk) disable iff (!rst_n) counts_agree)
  else $error("prefetch counts and head disagree");

  response_to_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) slot_free)
  else $error("descriptor response overwrites a full slot");

  request_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_dma_rd_req_valid && !cmd_dma_rd_req_ready |=> cmd_dma_rd_req_valid && $stable(
      cmd_dma_rd_req
  ))
  else $error("descriptor request changed before it was taken");
`else
  formal_read_ok_kept :
  assert property (@(posedge clk) !rst_n || read_ok_agree);

  formal_head_selects :
  assert property (@(posedge clk) !rst_n || selects_agree);

  formal_prefetch_within_slots :
  assert property (@(posedge clk) !rst_n || within_slots);

  formal_prefetch_within_tail :
  assert property (@(posedge clk) !rst_n || within_tail);

  formal_prefetch_counts_agree :
  assert property (@(posedge clk) !rst_n || counts_agree);

  formal_response_to_free_slot :
  assert property (@(posedge clk) !rst_n || slot_free);

  formal_request_stable :
  assert property (@(posedge clk) !rst_n || request_stable);
`endif

endmodule
