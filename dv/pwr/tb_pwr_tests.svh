// Directed and random tests of the power controller bench

localparam int unsigned RANDOM_STEPS = 600;
localparam int unsigned QUIET_TIMEOUT = 3000;

// Register port monitor
logic aw_fired;
logic aw_fired_closed;
logic w_fired_closed;

always @(posedge clk) begin
  if (s_axil_awvalid && s_axil_awready) begin
    aw_fired <= 1'b1;
  end
  if (s_axil_awvalid && s_axil_awready && pwr_cmd_axil_close) begin
    aw_fired_closed <= 1'b1;
  end
  if (s_axil_wvalid && s_axil_wready && pwr_cmd_axil_close) begin
    w_fired_closed <= 1'b1;
  end
end

task automatic clear_port_monitor();
  aw_fired <= 1'b0;
  aw_fired_closed <= 1'b0;
  w_fired_closed <= 1'b0;
endtask

// Host requests are dropped by a reset, as the host is reset with the block
always @(negedge rst_n) begin
  reset_epoch++;
  s_axil_awvalid <= 1'b0;
  s_axil_wvalid <= 1'b0;
  s_axil_arvalid <= 1'b0;
  aw_doorbell <= 1'b0;
end

task automatic send_aw(int unsigned delay, bit doorbell);
  int unsigned epoch = reset_epoch;
  repeat (delay + 1) @(posedge clk);
  if (epoch != reset_epoch || !rst_n) begin
    return;
  end
  s_axil_awvalid <= 1'b1;
  aw_doorbell <= doorbell;
  do @(posedge clk); while (rst_n && !(s_axil_awvalid && s_axil_awready));
  s_axil_awvalid <= 1'b0;
endtask

task automatic send_w(int unsigned delay);
  int unsigned epoch = reset_epoch;
  repeat (delay + 1) @(posedge clk);
  if (epoch != reset_epoch || !rst_n) begin
    return;
  end
  s_axil_wvalid <= 1'b1;
  do @(posedge clk); while (rst_n && !(s_axil_wvalid && s_axil_wready));
  s_axil_wvalid <= 1'b0;
endtask

// A write presented after lead cycles, its W following its AW by gap cycles (W first when gap
// is negative)
task automatic host_write(bit doorbell, int gap, int unsigned lead = 0);
  int unsigned epoch = reset_epoch;
  host_write_busy = 1'b1;
  fork
    send_aw(lead + ((gap < 0) ? -gap : 0), doorbell);
    send_w(lead + ((gap > 0) ? gap : 0));
  join
  while (rst_n && epoch == reset_epoch && !(s_axil_bvalid && s_axil_bready)) @(posedge clk);
  if (epoch == reset_epoch) begin
    host_write_busy = 1'b0;
  end
endtask

task automatic host_read();
  int unsigned epoch = reset_epoch;
  host_read_busy = 1'b1;
  @(posedge clk);
  s_axil_arvalid <= 1'b1;
  do @(posedge clk); while (rst_n && !(s_axil_arvalid && s_axil_arready));
  s_axil_arvalid <= 1'b0;
  while (rst_n && epoch == reset_epoch && !(s_axil_rvalid && s_axil_rready)) @(posedge clk);
  if (epoch == reset_epoch) begin
    host_read_busy = 1'b0;
  end
endtask

// Controller changes land between clock edges, as from another clock domain
task automatic async_delay(int unsigned max_ps);
  longint now_ps;
  #($urandom_range(max_ps) * 1ps);
  now_ps = longint'($realtime * 1000.0);
  if (now_ps % HALF_PERIOD_PS == 0) begin
    #1ps;
  end
endtask

task automatic wait_answer(int unsigned timeout, output bit answered);
  answered = 1'b0;
  for (int unsigned waited = 0; waited < timeout && rst_n; waited++) begin
    @(posedge clk);
    if (!qaccept_n || qdeny) begin
      answered = 1'b1;
      return;
    end
  end
endtask

task automatic wait_running(int unsigned timeout, output bit running);
  running = 1'b0;
  for (int unsigned waited = 0; waited < timeout && rst_n; waited++) begin
    @(posedge clk);
    if (qaccept_n && !qdeny) begin
      running = 1'b1;
      return;
    end
  end
endtask

task automatic q_request(output bit accepted);
  bit answered;
  accepted = 1'b0;
  expect_true(qreq_n && qaccept_n && !qdeny, "stop requested outside Q_RUN");
  async_delay(MAX_DELAY_PS);
  qreq_n = 1'b0;
  wait_answer(ANSWER_TIMEOUT, answered);
  expect_true(answered, $sformatf(
              "no accept or deny: aw %b w %b b %b ar %b r %b, host aw %b w %b ar %b",
              aw_held_q,
              w_held_q,
              s_axil_bvalid,
              ar_held_q,
              s_axil_rvalid,
              s_axil_awvalid,
              s_axil_wvalid,
              s_axil_arvalid
              ));
  accepted = answered && !qaccept_n;
  if (accepted) begin
    accepts++;
  end else if (answered) begin
    denials++;
  end
endtask

task automatic q_release();
  bit running;
  expect_true(!qreq_n && (!qaccept_n || qdeny), "release outside Q_STOPPED or Q_DENIED");
  async_delay(MAX_DELAY_PS);
  qreq_n = 1'b1;
  wait_running(ANSWER_TIMEOUT, running);
  expect_true(running, "not back in Q_RUN after release");
endtask

// Reset asserted at any time and released between edges. The controller may keep its
// request across the reset or be reset with the block.
task automatic apply_reset(int unsigned reset_cycles, bit qreq_level);
  async_delay(2 * HALF_PERIOD_PS);
  rst_n  = 1'b0;
  qreq_n = qreq_level;
  repeat (reset_cycles) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b1;
  resets++;
endtask

task automatic wait_quiet();
  int unsigned calm;
  calm = 0;
  for (int unsigned waited = 0; waited < QUIET_TIMEOUT && calm < 8; waited++) begin
    @(posedge clk);
    if (cmd_pwr_idle && unit_busy == '0 && unit_pending == '0 && !dma_pwr_outstanding &&
        !host_write_busy && !host_read_busy && !cmd_pwr_axil_busy && record_due.size() == 0) begin
      calm++;
    end else begin
      calm = 0;
    end
  end
  expect_true(calm >= 8, "the models did not go quiet");
endtask

task automatic wait_work();
  for (int unsigned waited = 0; waited < 100 && cmd_pwr_idle; waited++) begin
    @(posedge clk);
  end
endtask

// Accepted when idle, stays stopped, woken by a host access
task automatic test_idle_accept();
  bit accepted;
  int unsigned posted_before;
  wait_quiet();
  q_request(accepted);
  expect_true(accepted, "idle: request not accepted");
  repeat ($urandom_range(5, 20)) @(posedge clk);
  expect_true(pwr_cmd_stop && pwr_cmd_axil_close, "idle: stopped block with the port open");
  posted_before = posted_q;
  fork
    host_write(1'b1, 0);
  join_none
  repeat (6) @(posedge clk);
  expect_true(qactive, "idle: host request while stopped without qactive");
  expect_true(posted_q == posted_before, "idle: register write taken while stopped");
  q_release();
  wakes++;
  wait (!host_write_busy);
  expect_true(posted_q == posted_before + 1, "idle: write not served after wake");
  wait_quiet();
endtask

// Denied with work in flight, the port opens again, then accepted once drained
task automatic test_busy_deny();
  bit accepted;
  long_jobs = 1'b1;
  for (int i = 0; i < 3; i++) begin
    host_write(1'b1, $urandom_range(2));
  end
  wait_work();
  q_request(accepted);
  expect_true(!accepted, "busy: request accepted with work in flight");
  if (!accepted) begin
    repeat (2) @(posedge clk);
    expect_true(!pwr_cmd_axil_close, "busy: port still closed after the denial");
    host_read();
    expect_true(qdeny && !qreq_n, "busy: read not served while denied");
  end
  q_release();
  long_jobs = 1'b0;
  wait_quiet();
  q_request(accepted);
  expect_true(accepted, "busy: request not accepted after the work drained");
  q_release();
endtask

// qreq_n falls at a given cycle offset from the cycle of a doorbell handshake. The request
// reaches the state machine after the two synchronizer flops, so the write is taken and
// counted for offsets of -2 and later, and held off by the closed port before that.
task automatic test_doorbell_race(int offset);
  localparam int unsigned LEAD = 6;
  bit accepted;
  bit answered;
  int unsigned posted_before;
  wait_quiet();
  clear_port_monitor();
  posted_before = posted_q;
  @(posedge clk);

  // The write is presented at edge LEAD + 1 and handshakes at the edge after, so cycle
  // LEAD + 1 is its handshake cycle.
  fork
    host_write(1'b1, 0, LEAD);
  join_none
  repeat (LEAD + 1 + offset) @(posedge clk);
  #($urandom_range(1, 2 * HALF_PERIOD_PS - 1) * 1ps);
  qreq_n = 1'b0;
  wait_answer(ANSWER_TIMEOUT, answered);
  expect_true(answered, "race: no answer");
  accepted = answered && !qaccept_n;

  checks++;
  if (offset >= -2) begin
    if (accepted) begin
      fail($sformatf("race offset %0d: accepted although the doorbell was taken", offset));
    end
    expect_true(aw_fired, "race: doorbell not taken before the answer");
  end else begin
    if (!accepted) begin
      fail($sformatf("race offset %0d: denied although the port closed first", offset));
    end
    expect_true(!aw_fired && s_axil_awvalid, "race: doorbell taken by a closed port");
  end
  if (accepted) begin
    accepts++;
  end else begin
    denials++;
  end
  q_release();
  wait (!host_write_busy);
  expect_true(posted_q == posted_before + 1, "race: doorbell lost");
  wait_quiet();
endtask

// qreq_n falls after the AW and before the W of a doorbell
task automatic test_aw_w_split(bit w_first);
  bit accepted;
  int gap;
  wait_quiet();
  clear_port_monitor();
  gap = $urandom_range(10, 24);
  fork
    host_write(1'b1, w_first ? -gap : gap);
    begin
      repeat (2) @(posedge clk);
      q_request(accepted);
    end
  join
  expect_true(!accepted, "split: accepted with a write part-way");
  expect_true(w_first ? aw_fired_closed : w_fired_closed,
              "split: second half of the write not taken by the closing port");
  q_release();
  wait_quiet();
endtask

// A completion is still pending (idle low) while everything else is quiet
task automatic test_completion_pending();
  bit accepted;
  wait_quiet();
  @(posedge clk);
  completion_hold_request <= 60;
  completion_hold_load <= 1'b1;
  @(posedge clk);
  completion_hold_load <= 1'b0;
  q_request(accepted);
  expect_true(!accepted, "completion pending: request accepted");
  expect_true(unit_busy == '0 && unit_pending == '0 && !dma_pwr_outstanding && !cmd_pwr_axil_busy,
              "completion pending: other activity in the test");
  q_release();
  wait_quiet();
  q_request(accepted);
  expect_true(accepted, "completion pending: not accepted once the record was done");
  q_release();
endtask

// An AXI transaction is outstanding while everything else is quiet
task automatic test_outstanding_only();
  bit accepted;
  wait_quiet();
  @(posedge clk);
  outstanding_hold_request <= 40;
  outstanding_hold_load <= 1'b1;
  @(posedge clk);
  outstanding_hold_load <= 1'b0;
  q_request(accepted);
  expect_true(!accepted, "outstanding: request accepted");
  expect_true(cmd_pwr_idle && unit_busy == '0 && unit_pending == '0,
              "outstanding: other activity in the test");
  q_release();
  wait_quiet();
  q_request(accepted);
  expect_true(accepted, "outstanding: not accepted once the transaction ended");
  q_release();
endtask

// Reset while stopped, the controller keeping its request or reset with the block
task automatic test_reset_stopped(bit keep_request);
  bit accepted;
  bit running;
  wait_quiet();
  q_request(accepted);
  expect_true(accepted, "reset stopped: request not accepted");
  apply_reset($urandom_range(1, 5), keep_request ? 1'b0 : 1'b1);
  if (keep_request) begin
    // A host access in the first cycle after reset wakes the block
    fork
      host_write(1'b1, 0);
    join_none
    repeat (30) @(posedge clk);
    expect_true(!qaccept_n && pwr_cmd_stop, "reset stopped: left Q_STOPPED with qreq_n low");
    expect_true(qactive, "reset stopped: no qactive for a waiting host access");
    q_release();
    wakes++;
    wait (!host_write_busy);
  end else begin
    wait_running(8, running);
    expect_true(running, "reset stopped: not running after reset with qreq_n high");
  end
  wait_quiet();
endtask

// Reset while a request waits for a half-done write, and while denied
task automatic test_reset_in_request();
  bit accepted;
  bit answered;
  bit running;
  wait_quiet();
  fork
    send_aw(0, 1'b1);
  join_none
  repeat (4) @(posedge clk);
  async_delay(MAX_DELAY_PS);
  qreq_n = 1'b0;
  wait_answer(40, answered);
  expect_true(!answered && pwr_cmd_axil_close, "reset in request: answered with a write part-way");
  apply_reset($urandom_range(1, 5), 1'b1);
  wait_running(8, running);
  expect_true(running, "reset in request: not running after reset");
  q_request(accepted);
  expect_true(accepted, "reset in request: idle block not accepted after reset");
  q_release();

  long_jobs = 1'b1;
  host_write(1'b1, 0);
  wait_work();
  q_request(accepted);
  expect_true(!accepted, "reset while denied: request accepted with work");
  apply_reset($urandom_range(1, 5), $urandom_range(1));
  long_jobs = 1'b0;
  if (!qreq_n) begin
    repeat (10) @(posedge clk);
    expect_true(!qaccept_n && !qdeny, "reset while denied: not stopped with qreq_n low");
    q_release();
  end else begin
    wait_running(8, running);
    expect_true(running, "reset while denied: not running after reset");
  end
  wait_quiet();
endtask

// A request as early as the protocol allows after reset
task automatic test_request_after_reset();
  bit accepted;
  bit running;
  wait_quiet();
  apply_reset($urandom_range(1, 5), 1'b1);
  wait_running(8, running);
  expect_true(running, "after reset: not running");
  #($urandom_range(1, 2 * HALF_PERIOD_PS - 1) * 1ps);
  qreq_n = 1'b0;
  wait_answer(ANSWER_TIMEOUT, accepted);
  expect_true(accepted && !qaccept_n, "after reset: first request not accepted");
  accepts++;
  q_release();
endtask

// Random traffic, requests and resets
task automatic test_random();
  bit accepted;
  int unsigned random_resets;
  random_phase  = 1'b1;
  random_resets = 0;
  for (int step = 0; step < RANDOM_STEPS; step++) begin
    int unsigned choice;
    choice = $urandom_range(99);
    if (step % 100 == 0) begin
      host_bias = $urandom_range(1) ? 90 : 30;
    end
    if (choice < 30) begin
      if (!host_write_busy) begin
        host_write_busy = 1'b1;
        fork
          host_write($urandom_range(9) < 7, int'($urandom_range(12)) - 4);
        join_none
      end
    end else if (choice < 40) begin
      if (!host_read_busy) begin
        host_read_busy = 1'b1;
        fork
          host_read();
        join_none
      end
    end else if (choice < 70) begin
      if (qreq_n && qaccept_n && !qdeny) begin
        q_request(accepted);
        if (accepted) begin
          if ($urandom_range(1) && !host_write_busy) begin
            host_write_busy = 1'b1;
            fork
              host_write($urandom_range(1), int'($urandom_range(4)) - 2, $urandom_range(30));
            join_none
          end
          for (
              int wait_cycles = $urandom_range(60); wait_cycles > 0 && !qactive; wait_cycles--
          ) begin
            @(posedge clk);
          end
          if (qactive) begin
            wakes++;
          end
        end else begin
          repeat ($urandom_range(10)) @(posedge clk);
        end
      end
      if (!qreq_n && (!qaccept_n || qdeny)) begin
        q_release();
      end
    end else if (choice < 71 && random_resets < 3) begin
      random_resets++;
      apply_reset($urandom_range(1, 5), $urandom_range(1));
      host_write_busy = 1'b0;
      host_read_busy  = 1'b0;
    end else begin
      repeat ($urandom_range(1, 40)) @(posedge clk);
    end
  end

  // Drain
  if (!qreq_n) begin
    bit running;
    async_delay(MAX_DELAY_PS);
    qreq_n = 1'b1;
    wait_running(ANSWER_TIMEOUT, running);
    expect_true(running, "random: not running at the end");
  end
  wait_quiet();
  expect_true(posted_q == retired_q, "random: posted work not retired");
endtask

task automatic run_tests();
  qreq_n = 1'b1;
  rst_n = 1'b1;
  s_axil_awvalid = 1'b0;
  s_axil_wvalid = 1'b0;
  s_axil_arvalid = 1'b0;
  aw_doorbell = 1'b0;
  host_write_busy = 1'b0;
  host_read_busy = 1'b0;
  completion_hold_request = 0;
  completion_hold_load = 1'b0;
  outstanding_hold_request = 0;
  outstanding_hold_load = 1'b0;
  aw_fired = 1'b0;
  aw_fired_closed = 1'b0;
  w_fired_closed = 1'b0;
  reset_epoch = 0;
  long_jobs = 1'b0;
  accepts = 0;
  denials = 0;
  resets = 0;
  wakes = 0;
  stopped_cycles = 0;
  spm_responses = 0;

  // The design starts from random state, so reset must arrive as an edge, before the first
  // clock edge
  #1ns;
  rst_n = 1'b0;
  repeat (3) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b1;
  $display("tb_pwr: %0d %s", cycle, "test_request_after_reset()");
  test_request_after_reset();

  $display("tb_pwr: %0d %s", cycle, "test_idle_accept()");
  test_idle_accept();
  $display("tb_pwr: %0d %s", cycle, "test_busy_deny()");
  test_busy_deny();
  for (int offset = -4; offset <= 2; offset++) begin
    test_doorbell_race(offset);
  end
  $display("tb_pwr: %0d %s", cycle, "test_aw_w_split(1'b0)");
  test_aw_w_split(1'b0);
  $display("tb_pwr: %0d %s", cycle, "test_aw_w_split(1'b1)");
  test_aw_w_split(1'b1);
  $display("tb_pwr: %0d %s", cycle, "test_completion_pending()");
  test_completion_pending();
  $display("tb_pwr: %0d %s", cycle, "test_outstanding_only()");
  test_outstanding_only();
  $display("tb_pwr: %0d %s", cycle, "test_reset_stopped(1'b1)");
  test_reset_stopped(1'b1);
  $display("tb_pwr: %0d %s", cycle, "test_reset_stopped(1'b0)");
  test_reset_stopped(1'b0);
  $display("tb_pwr: %0d %s", cycle, "test_reset_in_request()");
  test_reset_in_request();
  $display("tb_pwr: %0d %s", cycle, "test_random()");
  test_random();
endtask
