// Semaphore checks: no wrap, waits met at dispatch, staged increments and bounds, overflow, update,
// and the answer of a host write held from its check until the next
module czn_cmd_sem_chk
  import czn_pkg::*;
  import czn_cmd_pkg::*;
#(
    parameter int unsigned SUM_W = SEM_W + 4
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic        [      RINGS-1:0]            dispatch_sem_take,
    input sem_op_t     [      RINGS-1:0]            fetch_ring_wait0,
    input sem_op_t     [      RINGS-1:0]            fetch_ring_wait1,
    input logic                                     regs_sem_write_valid,
    input logic        [  SEM_IDX_W-1:0]            regs_sem_write_index,
    input logic        [AXIL_DATA_W-1:0]            regs_sem_write_delta,
    input logic                                     host_accept,
    input logic                                     sem_regs_answer_ok,
    input logic                                     cpl_sem_valid,
    input logic                                     sem_cpl_overflow,
    input sem_op_t                                  cpl_sem_signal0,
    input sem_op_t                                  cpl_sem_signal1,
    input logic        [       SEMS-1:0][SEM_W-1:0] increment_q,
    input logic        [       SEMS-1:0][SEM_W-1:0] bound_q,
    input logic        [       SEMS-1:0][SEM_W-1:0] count_q,
    input logic signed [      SUM_W-1:0]            hardware             [SEMS],
    input logic signed [      SUM_W-1:0]            update               [SEMS],
    input logic signed [      SUM_W-1:0]            host_total
);

  localparam logic signed [SUM_W-1:0] SUM_MAX = SUM_W'(SEM_MAX);
  localparam int unsigned WIDE_W = AXIL_DATA_W + 2;

  typedef logic signed [WIDE_W-1:0] wide_t;

  localparam wide_t WIDE_MAX = WIDE_W'(SEM_MAX);

  logic waits_met;
  logic host_ok;
  logic [SEMS-1:0] in_range;
  logic staged_match;
  logic bounds_match;
  logic update_match;
  logic overflow_match;
  logic host_decided;
  logic host_applied;
  logic host_elsewhere;
  logic update_valid_q;
  logic [SEMS-1:0][SEM_W-1:0] update_q;
  logic stored_match;
  logic accept_q;
  logic answer_match;

  function automatic logic wait_met(sem_op_t op, logic [SEMS-1:0][SEM_W-1:0] count);
    return !op.enable || (count[op.sem] >= op.count);
  endfunction

  always_comb begin
    waits_met = ((dispatch_sem_take & (dispatch_sem_take - 1'b1)) == '0);
    for (int r = 0; r < RINGS; r++) begin
      if (dispatch_sem_take[r] && !(wait_met(
              fetch_ring_wait0[r], count_q
          ) && wait_met(
              fetch_ring_wait1[r], count_q
          ))) begin
        waits_met = 1'b0;
      end
    end
    for (int s = 0; s < SEMS; s++) begin
      in_range[s] = (hardware[s] >= 0) && (hardware[s] <= SUM_MAX);
    end
  end

  // Staged increments against the issue register's signals
  always_comb begin
    staged_match = 1'b1;
    for (int s = 0; s < SEMS; s++) begin
      logic [SEM_W-1:0] expected;
      expected = '0;
      if (cpl_sem_signal1.enable && (cpl_sem_signal1.sem == SEM_IDX_W'(s))) begin
        expected = cpl_sem_signal1.count;
      end
      if (cpl_sem_signal0.enable && (cpl_sem_signal0.sem == SEM_IDX_W'(s))) begin
        expected = cpl_sem_signal0.count;
      end
      if (increment_q[s] != expected) begin
        staged_match = 1'b0;
      end
    end
  end

  // Staged overflow bounds against the staged increments
  always_comb begin
    bounds_match = 1'b1;
    for (int s = 0; s < SEMS; s++) begin
      if (32'(bound_q[s]) + 32'(increment_q[s]) != 32'(SEM_MAX)) begin
        bounds_match = 1'b0;
      end
    end
  end

  // Hardware update from the waits' indices, independent of the one-hot selects
  always_comb begin
    update_match = 1'b1;
    for (int s = 0; s < SEMS; s++) begin
      logic signed [SUM_W-1:0] expected;
      expected = SUM_W'(count_q[s]);
      if (cpl_sem_valid && !sem_cpl_overflow) begin
        expected += SUM_W'(increment_q[s]);
      end
      for (int r = 0; r < RINGS; r++) begin
        if (dispatch_sem_take[r] && fetch_ring_wait0[r].enable &&
            (fetch_ring_wait0[r].sem == SEM_IDX_W'(s))) begin
          expected -= SUM_W'(fetch_ring_wait0[r].count);
        end else if (dispatch_sem_take[r] && fetch_ring_wait1[r].enable &&
            (fetch_ring_wait1[r].sem == SEM_IDX_W'(s))) begin
          expected -= SUM_W'(fetch_ring_wait1[r].count);
        end
      end
      if (hardware[s] != expected) begin
        update_match = 1'b0;
      end
    end
  end

  // Overflow from the count at the start of the cycle and the staged increment
  always_comb begin
    logic any_over;
    any_over = 1'b0;
    for (int s = 0; s < SEMS; s++) begin
      if ((32'(count_q[s]) + 32'(increment_q[s])) > 32'(SEM_MAX)) begin
        any_over = 1'b1;
      end
    end
    overflow_match = (sem_cpl_overflow == (cpl_sem_valid && any_over));
  end

  // Host write
  // Taken exactly when old - taken wait + applied signal + delta stays within 0 to SEM_MAX, with
  // the full 32-bit delta, and then added to its own semaphore alone. Every other count must
  // equal the hardware result, which hardware_update checks on its own. We split the check in
  // three and sum in the order of the semaphore unit, because the solver took far longer on one
  // whole property with the terms summed in another order.
  always_comb begin
    wide_t delta;
    wide_t signalled;
    wide_t amount;
    delta = WIDE_W'($signed(regs_sem_write_delta));
    signalled = WIDE_W'(count_q[regs_sem_write_index]);
    if (cpl_sem_valid && !sem_cpl_overflow) begin
      signalled += WIDE_W'(increment_q[regs_sem_write_index]);
    end
    amount = '0;
    for (int r = 0; r < RINGS; r++) begin
      if (dispatch_sem_take[r] && fetch_ring_wait0[r].enable &&
          (fetch_ring_wait0[r].sem == regs_sem_write_index)) begin
        amount = WIDE_W'(fetch_ring_wait0[r].count);
      end else if (dispatch_sem_take[r] && fetch_ring_wait1[r].enable &&
          (fetch_ring_wait1[r].sem == regs_sem_write_index)) begin
        amount = WIDE_W'(fetch_ring_wait1[r].count);
      end
    end
    host_decided = (host_accept == (regs_sem_write_valid &&
        (signalled - amount >= -delta) && (signalled - amount <= WIDE_MAX - delta)));
    host_applied = !host_accept ||
        (WIDE_W'(update[regs_sem_write_index]) == signalled + delta - amount);
    host_elsewhere = 1'b1;
    for (int s = 0; s < SEMS; s++) begin
      if (!(host_accept && (regs_sem_write_index == SEM_IDX_W'(s))) &&
          (update[s] != hardware[s])) begin
        host_elsewhere = 1'b0;
      end
    end
  end

  assign host_ok = !host_accept || ((host_total >= 0) && (host_total <= SUM_MAX));

  // Stored count: every count holds the update of the cycle before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid_q <= 1'b0;
    end else begin
      update_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < SEMS; s++) begin
      update_q[s] <= SEM_W'(update[s]);
    end
  end

  assign stored_match = !update_valid_q || (count_q == update_q);

  // Answer: from the cycle after a check until the next check, the answer that the B response
  // is formed from is the decision of that check (refused before the first).
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q <= 1'b0;
    end else if (regs_sem_write_valid) begin
      accept_q <= host_accept;
    end
  end

  assign answer_match = (sem_regs_answer_ok == accept_q);

`ifndef FORMAL
  count_stored :
  assert property (@(posedge clk) disable iff (!rst_n) stored_match)
  else $error("semaphore count differs from the update of the cycle before");
`else
  formal_count_stored :
  assert property (@(posedge clk) !rst_n || stored_match);
`endif

`ifndef FORMAL
  hardware_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_range == '1)
  else $error("semaphore hardware update leaves 0..%0d: %b", SEM_MAX, in_range);

  host_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) host_ok)
  else $error("semaphore host delta accepted out of range");

  dispatch_waits_met :
  assert property (@(posedge clk) disable iff (!rst_n) waits_met)
  else $error("dispatch before its waits are met, or from two rings");

  staged_increments :
  assert property (@(posedge clk) disable iff (!rst_n) staged_match)
  else $error("staged semaphore increments differ from the issued signals");

  staged_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) bounds_match)
  else $error("staged overflow bound plus increment differs from %0d", SEM_MAX);

  hardware_update :
  assert property (@(posedge clk) disable iff (!rst_n) update_match)
  else $error("semaphore hardware update differs from old - taken waits + applied signals");

  completion_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) overflow_match)
  else $error("completion overflow differs from count + signal > %0d", SEM_MAX);

  host_write_decided :
  assert property (@(posedge clk) disable iff (!rst_n) host_decided)
  else $error("semaphore host write taken or refused against the wrong combined sum");

  host_write_applied :
  assert property (@(posedge clk) disable iff (!rst_n) host_applied)
  else $error("taken semaphore host write not added to the hardware result");

  host_write_elsewhere :
  assert property (@(posedge clk) disable iff (!rst_n) host_elsewhere)
  else $error("semaphore moved by a host write that was refused or named another");

  host_write_answer :
  assert property (@(posedge clk) disable iff (!rst_n) answer_match)
  else $error("semaphore write answer differs from the decision of its check");
`else
  formal_hardware_in_range :
  assert property (@(posedge clk) !rst_n || (in_range == '1));

  formal_host_in_range :
  assert property (@(posedge clk) !rst_n || host_ok);

  formal_dispatch_waits_met :
  assert property (@(posedge clk) !rst_n || waits_met);

  formal_increments_held :
  assert property (@(posedge clk) !rst_n || staged_match);

  formal_bounds_held :
  assert property (@(posedge clk) !rst_n || bounds_match);

  formal_hardware_update :
  assert property (@(posedge clk) !rst_n || update_match);

  formal_completion_overflow :
  assert property (@(posedge clk) !rst_n || overflow_match);

  formal_host_write_decided :
  assert property (@(posedge clk) !rst_n || host_decided);

  formal_host_write_applied :
  assert property (@(posedge clk) !rst_n || host_applied);

  formal_host_write_elsewhere :
  assert property (@(posedge clk) !rst_n || host_elsewhere);

  formal_host_write_answer :
  assert property (@(posedge clk) !rst_n || answer_match);
`endif

endmodule
