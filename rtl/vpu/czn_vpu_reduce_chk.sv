// Assertions for czn_vpu_reduce: handshake, the slot schedule and the write port
module czn_vpu_reduce_chk
  import czn_vpu_pkg::*;
  import czn_vpu_func_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           issue_reduce_valid,
    input logic           reduce_issue_ready,
    input reg_idx_t       issue_reduce_rd,
    input logic           reduce_write_valid,
    input reg_idx_t       reduce_write_rd,
    input logic           reduce_busy,
    // Internal state
    input logic     [7:0] level1_slots,
    input logic     [7:0] level2_slots,
    input logic           level4_valid,
    input logic           level5_valid,
    input logic           last_unit_out_valid,
    input logic           last_unit_result_last
);

  localparam int unsigned LATENCY = REDUCE_WRITE_SLOT + 1;

  logic issue_accept;
  logic settled_q;
  logic checks_off;
  logic [LATENCY-1:0] accept_history_q;
  reg_idx_t [LATENCY-1:0] rd_history_q;

  assign issue_accept = issue_reduce_valid && reduce_issue_ready;

  // Slots of each unit in the schedule
  function automatic logic [LATENCY-1:0] slot_range(int unsigned first, int unsigned count);
    logic [LATENCY-1:0] mask;
    mask = '0;
    for (int unsigned slot = first; slot < first + count; slot++) begin
      mask[slot] = 1'b1;
    end
    return mask;
  endfunction

  // Bit k is set where a reduction taken k + 1 cycles ago would meet a new one in the unit
  function automatic logic [LATENCY-1:0] meeting_history(logic [LATENCY-1:0] unit_slots);
    logic [LATENCY-1:0] history;
    history = '0;
    for (int unsigned early = 0; early < LATENCY; early++) begin
      for (int unsigned late = early + 1; late < LATENCY; late++) begin
        if (unit_slots[early] && unit_slots[late]) begin
          history[late-early-1] = 1'b1;
        end
      end
    end
    return history;
  endfunction

  localparam logic [LATENCY-1:0] LEVEL1_SLOTS = slot_range(0, LANES / 4);
  localparam logic [LATENCY-1:0] LEVEL2_SLOTS = slot_range(REDUCE_LEVEL2_SLOT, LANES / 4);
  localparam logic [LATENCY-1:0] LEVEL3_SLOTS = slot_range(REDUCE_LEVEL3_SLOT, LANES / 8);
  localparam logic [LATENCY-1:0] LEVEL4_SLOTS = slot_range(REDUCE_LEVEL4_SLOT, LANES / 16);
  localparam logic [LATENCY-1:0] LEVEL5_SLOTS = slot_range(REDUCE_LEVEL5_SLOT, 1);
  localparam logic [LATENCY-1:0] SHARED_SLOTS = LEVEL4_SLOTS | LEVEL5_SLOTS;
  localparam logic [LATENCY-1:0] LEVEL1_MEETS = meeting_history(LEVEL1_SLOTS);
  localparam logic [LATENCY-1:0] LEVEL2_MEETS = meeting_history(LEVEL2_SLOTS);
  localparam logic [LATENCY-1:0] LEVEL3_MEETS = meeting_history(LEVEL3_SLOTS);
  localparam logic [LATENCY-1:0] SHARED_MEETS = meeting_history(SHARED_SLOTS);
  localparam logic [LATENCY-1:0] MEETING_HISTORY = LEVEL1_MEETS | LEVEL2_MEETS | LEVEL3_MEETS |
      SHARED_MEETS;

  // Taken instructions of the last LATENCY cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_history_q <= '0;
    end else begin
      accept_history_q <= {accept_history_q[LATENCY-2:0], issue_accept};
    end
  end

  always_ff @(posedge clk) begin
    rd_history_q <= {rd_history_q[LATENCY-2:0], issue_reduce_rd};
  end

  // Reset as seen at this clock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

  // Multi-cycle properties also end at the first edge after a reset, because a gated
  // clock can stop for the whole reset and Verilator tests disable iff at edges only
  assign checks_off = !rst_n || !settled_q;

  // Handshake
  valid_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) issue_reduce_valid |-> reduce_issue_ready);

  control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {reduce_issue_ready, reduce_write_valid, reduce_busy}
  ));

  ready_after_interval :
  assert property (@(posedge clk) disable iff (checks_off)
      issue_accept |=> !reduce_issue_ready [* (REDUCE_INTERVAL - 1)] ##1 reduce_issue_ready);

  // One reduction at a time in the slots of each level, so no unit gets two ops in a cycle
  one_reduction_per_level1 :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(level1_slots));

  one_reduction_per_level2 :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(level2_slots));

  shared_unit_one_op :
  assert property (@(posedge clk) disable iff (!rst_n) !(level4_valid && level5_valid));

  // The same from the taken instructions alone, at issue and in every cycle of the shared unit
  issue_meets_no_reduction :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_accept |-> !(|(accept_history_q & MEETING_HISTORY)));

  shared_unit_one_reduction :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(accept_history_q & SHARED_SLOTS));

  // The last unit's result in a write cycle is a level 5 result
  write_from_level5 :
  assert property (@(posedge clk) disable iff (!rst_n)
      reduce_write_valid |-> last_unit_out_valid && last_unit_result_last);

  // Every reduction writes once, a fixed time later, to its own register
  write_follows_issue :
  assert property (@(posedge clk) disable iff (checks_off)
      issue_accept |-> ##LATENCY reduce_write_valid);

  write_has_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      reduce_write_valid |-> accept_history_q[LATENCY-1]);

  write_register :
  assert property (@(posedge clk) disable iff (!rst_n)
      reduce_write_valid |-> reduce_write_rd == rd_history_q[LATENCY-1]);

endmodule
