// Assertions for czn_vpu_fetch: room in the fetch queue and the stop behind a LOOP
module czn_vpu_fetch_chk
  import czn_vpu_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   run_start,
    input logic                                   pm_write_valid,
    input logic                                   fetch_request,
    input logic                                   fetch_on_q,
    input logic                                   read_valid_q,
    input logic               [FETCH_COUNT_W-1:0] queue_count_q,
    input logic                                   issue_valid_q,
    input logic                                   issue_fire,
    input logic               [              7:0] issue_op,
    input logic                                   loop_issue,
    input logic                                   loop_skip,
    input logic                                   pm_enable,
    input logic                                   body_held_q,
    input logic                                   body_take,
    input czn_pkg::spm_word_t                     pm_rdata
);

  localparam int unsigned SLOTS = FETCH_QUEUE_DEPTH + 1;

  logic [FETCH_COUNT_W+1:0] slots_used;

  assign slots_used = (FETCH_COUNT_W + 2)'(issue_valid_q) + (FETCH_COUNT_W + 2)'(queue_count_q) +
      (FETCH_COUNT_W + 2)'(read_valid_q);

  control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {fetch_request, fetch_on_q, read_valid_q, queue_count_q, issue_valid_q, loop_issue}
  ));

  // Every instruction read has a place to go
  queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count_q <= FETCH_COUNT_W'(FETCH_QUEUE_DEPTH))
  else $error("czn_vpu_fetch: fetch queue holds %0d entries", queue_count_q);

  room_for_reads :
  assert property (@(posedge clk) disable iff (!rst_n) slots_used <= (FETCH_COUNT_W + 2)'(SLOTS))
  else $error("czn_vpu_fetch: %0d instructions held or in flight", slots_used);

  // The memory port is free for a fetch read
  port_free :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_request |-> !pm_write_valid && !run_start)
  else $error("czn_vpu_fetch: fetch read beside a program write or a run start");

  // A LOOP issues only once fetch has stopped behind it and nothing follows it
  loop_issue_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_issue |-> !fetch_on_q && !read_valid_q && (queue_count_q == '0))
  else $error("czn_vpu_fetch: LOOP issued with fetch running or instructions behind it");

  // The narrow LOOP issue of the issue stage agrees with its fire
  loop_issue_is_fire :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_issue == (issue_fire && (opcode_e'(issue_op) == OP_LOOP)))
  else $error("czn_vpu_fetch: LOOP issue %0d against fire %0d", loop_issue, issue_fire);

  // A body word held behind a LOOP stays on the memory output until the LOOP issues
  body_word_kept :
  assert property (@(posedge clk) disable iff (!rst_n) body_held_q |-> !pm_enable)
  else $error("czn_vpu_fetch: memory read while a LOOP body word is held");

  // The macro must hold its read data while it is not enabled, which the platform's own model
  // of fakeram7 does not promise, so the hold is checked here against the model in use
  body_word_stable :
  assert property (@(posedge clk) disable iff (!rst_n) body_held_q && $past(
      body_held_q
  ) |-> $stable(
      pm_rdata
  ))
  else $error("czn_vpu_fetch: memory output changed while a LOOP body word is held");

  body_taken :
  cover property (@(posedge clk) disable iff (!rst_n) body_take);

  body_read_again :
  cover property (@(posedge clk) disable iff (!rst_n) loop_issue && !loop_skip && !body_take);

  queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) queue_count_q == FETCH_COUNT_W'(FETCH_QUEUE_DEPTH));

endmodule
