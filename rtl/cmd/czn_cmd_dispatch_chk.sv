// Dispatch checks: one take a cycle, no queue overflow, stable job outputs, queue clocks open
// for every push and pop, and the ring sequence counts against a plain count of takes
module czn_cmd_dispatch_chk
  import czn_pkg::*;
  import czn_cmd_pkg::*;
#(
    parameter int unsigned LEVEL_W = $clog2(ENGINE_QUEUE_DEPTH + 1)
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic      [  RINGS-1:0]              take,
    input logic                                 take_valid,
    input ring_idx_t                            winner,
    input logic      [  RINGS-1:0]              regs_ring_halted,
    input logic      [  RINGS-1:0]              abort,
    input logic      [ENGINES-1:0]              queue_push_valid,
    input logic      [ENGINES-1:0]              queue_push_ready,
    input logic      [ENGINES-1:0]              cmd_engine_job_valid,
    input logic      [ENGINES-1:0]              engine_cmd_job_ready,
    input job_t      [ENGINES-1:0]              cmd_engine_job,
    input logic                                 queue_live_q,
    input logic      [ENGINES-1:0]              queue_clock_enable,
    input logic      [ENGINES-1:0][LEVEL_W-1:0] queue_level,
    input logic      [  RINGS-1:0]              taken,
    input ring_ptr_t [  RINGS-1:0]              head_q,
    input ring_ptr_t [  RINGS-1:0]              head_next_q,
    input logic      [  RINGS-1:0][  SEQ_W-1:0] seq
);

  logic one_push;
  logic winner_allowed;
  logic queues_safe;
  logic [ENGINES-1:0] held;
  job_t [ENGINES-1:0] held_job_q;
  logic [ENGINES-1:0] held_q;
  // Read only by the formal properties, which have no $stable
  /* verilator lint_off UNUSEDSIGNAL */
  logic jobs_stable;
  /* verilator lint_on UNUSEDSIGNAL */
  logic queues_clocked;
  logic next_head_kept;
  logic seq_kept;
  logic [RINGS-1:0][SEQ_W-1:0] take_count_q;

  assign one_push = ((queue_push_valid & (queue_push_valid - 1'b1)) == '0);
  assign winner_allowed = !take_valid ||
      (take[winner] && (!regs_ring_halted[winner] || abort[winner]));
  assign queues_safe = ((queue_push_valid & ~queue_push_ready) == '0);
  assign held = cmd_engine_job_valid & ~engine_cmd_job_ready;
  assign queues_clocked = ((({ENGINES{!queue_live_q}} | queue_push_valid |
                              (cmd_engine_job_valid & engine_cmd_job_ready)) &
                             ~queue_clock_enable) == '0);

  // Reference count of takes per ring
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_count_q <= '0;
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        if (taken[r]) begin
          take_count_q[r] <= take_count_q[r] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    next_head_kept = 1'b1;
    seq_kept = 1'b1;
    for (int r = 0; r < RINGS; r++) begin
      if (head_next_q[r] != ring_ptr_t'(head_q[r] + 1'b1)) begin
        next_head_kept = 1'b0;
      end
      if (seq[r] != take_count_q[r]) begin
        seq_kept = 1'b0;
      end
    end
  end

  // A job offered and not taken must be offered again unchanged
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held;
    end
  end

  always_ff @(posedge clk) begin
    held_job_q <= cmd_engine_job;
  end

  always_comb begin
    jobs_stable = 1'b1;
    for (int e = 0; e < ENGINES; e++) begin
      if (held_q[e] && !(cmd_engine_job_valid[e] && (cmd_engine_job[e] == held_job_q[e]))) begin
        jobs_stable = 1'b0;
      end
    end
  end

`ifndef FORMAL
  // Shadow queue levels on the free-running clock
  // Each queue's level must follow every push and pop, including those a closed gate would hide.
  // The proofs ignore the gates, so this check runs in simulation only.
  logic [ENGINES-1:0][LEVEL_W-1:0] shadow_level_q;
  logic [ENGINES-1:0] push_fire;
  logic [ENGINES-1:0] pop_fire;

  assign push_fire = queue_push_valid & queue_push_ready;
  assign pop_fire  = cmd_engine_job_valid & engine_cmd_job_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_level_q <= '0;
    end else begin
      for (int e = 0; e < ENGINES; e++) begin
        if (push_fire[e] != pop_fire[e]) begin
          shadow_level_q[e] <= push_fire[e] ? shadow_level_q[e] + 1'b1 : shadow_level_q[e] - 1'b1;
        end
      end
    end
  end

  queue_level_kept :
  assert property (@(posedge clk) disable iff (!rst_n) queue_level == shadow_level_q)
  else $error("an engine job queue lost a push or a pop");

  one_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n) one_push)
  else $error("more than one job dispatched in a cycle");

  halted_ring_takes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) winner_allowed)
  else $error("a halted ring was taken from without an abort");

  queues_clocked_a :
  assert property (@(posedge clk) disable iff (!rst_n) queues_clocked)
  else $error("an engine job queue was written with its clock gate closed");

  queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) queues_safe)
  else $error("an engine job queue was pushed while full");

  next_head_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n) next_head_kept)
  else $error("a ring's staged next head is not its head plus one");

  seq_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n) seq_kept)
  else $error("a ring's sequence count differs from its number of takes");

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    job_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      cmd_engine_job_valid[e] && !engine_cmd_job_ready[e] |=>
        cmd_engine_job_valid[e] && $stable(
        cmd_engine_job[e]
    ))
    else $error("engine %0d job changed before it was taken", e);
  end
`else
  formal_one_dispatch :
  assert property (@(posedge clk) !rst_n || one_push);

  formal_halted_ring_takes_nothing :
  assert property (@(posedge clk) !rst_n || winner_allowed);

  formal_queues_clocked :
  assert property (@(posedge clk) !rst_n || queues_clocked);

  formal_queue_no_overflow :
  assert property (@(posedge clk) !rst_n || queues_safe);

  formal_jobs_stable :
  assert property (@(posedge clk) !rst_n || jobs_stable);

  formal_next_head_kept :
  assert property (@(posedge clk) !rst_n || next_head_kept);

  formal_seq_kept :
  assert property (@(posedge clk) !rst_n || seq_kept);
`endif

endmodule
