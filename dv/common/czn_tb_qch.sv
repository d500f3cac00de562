// Q-Channel power controller with handshake checks
module czn_tb_qch #(
  parameter real OWN_CLOCK_PERIOD_NS = 7.3,
  parameter int MAX_DELAY_PS = 6000
) (
  input  logic clk,
  input  logic rst_n,
  output logic qreq_n,
  input  logic qaccept_n,
  input  logic qdeny,
  input  logic qactive
);
  timeunit 1ns;
  timeprecision 1ps;

  // The request changes either on this controller's own clock or after a random delay
  bit use_own_clock = 1'b0;
  logic own_clk;

  int unsigned checks;
  int unsigned errors;
  int unsigned accepts;
  int unsigned denials;
  int unsigned wakes;
  longint unsigned active_cycles;

  // Wake on qactive: a stopped device is run again after qactive has been high this many
  // cycles (0 turns it off)
  int unsigned wake_after;
  int unsigned active_while_stopped;
  bit waking;

  initial begin
    int value;
    own_clk = 1'b0;
    qreq_n = 1'b1;
    if ($value$plusargs("qch_own_clock=%d", value)) use_own_clock = (value != 0);
  end

  always #(OWN_CLOCK_PERIOD_NS / 2.0) own_clk = ~own_clk;

  // The controller is reset with the block and asks for Q_RUN
  always @(negedge rst_n) qreq_n <= 1'b1;

  always @(posedge clk) if (rst_n && qactive) active_cycles++;

  function automatic void fail(string message);
    errors++;
    $error("czn_tb_qch: %s", message);
  endfunction

  task automatic async_step();
    if (use_own_clock) begin
      @(posedge own_clk);
    end else begin
      // verilator lint_off ZERODLY
      #($urandom_range(MAX_DELAY_PS) * 1ps);
      // verilator lint_on ZERODLY
    end
  endtask

  // Waits up to timeout device cycles for a condition on the device outputs
  task automatic wait_device(input int unsigned timeout, input bit want_accept_n,
                             input bit match_accept, input bit want_deny, input bit match_deny,
                             output bit ok);
    int unsigned waited;
    waited = 0;
    ok = 1'b0;
    while (waited <= timeout && rst_n) begin
      @(posedge clk);
      if ((match_accept && qaccept_n === want_accept_n) || (match_deny && qdeny === want_deny)) begin
        ok = 1'b1;
        return;
      end
      waited++;
    end
  endtask

  // Steps of the handshake for a case player that times them itself. drop_request moves
  // qreq_n inside the current clock cycle, away from both edges.
  task automatic drop_request(output bit ok);
    checks++;
    ok = 1'b0;
    if (!(qreq_n && qaccept_n === 1'b1 && qdeny === 1'b0)) begin
      fail($sformatf("stop requested outside Q_RUN (qreq_n %b qaccept_n %b qdeny %b)", qreq_n,
                     qaccept_n, qdeny));
      return;
    end
    // verilator lint_off ZERODLY
    #($urandom_range(1000, 100) * 1ps);
    // verilator lint_on ZERODLY
    qreq_n = 1'b0;
    ok = 1'b1;
  endtask

  task automatic wait_answer(input int unsigned timeout, output bit accepted, output bit ok);
    accepted = 1'b0;
    wait_device(timeout, 1'b0, 1'b1, 1'b1, 1'b1, ok);
    if (!ok) begin
      fail($sformatf("no accept or deny within %0d cycles", timeout));
      return;
    end
    accepted = (qaccept_n === 1'b0);
    if (accepted) accepts++;
    else denials++;
  endtask

  // Q_DENIED through Q_CONTINUE to Q_RUN
  task automatic continue_after_deny(input int unsigned timeout, output bit ok);
    ok = 1'b0;
    checks++;
    if (!(!qreq_n && qdeny === 1'b1)) begin
      fail("continue requested outside Q_DENIED");
      return;
    end
    async_step();
    qreq_n = 1'b1;
    wait_device(timeout, 1'b0, 1'b0, 1'b0, 1'b1, ok);
    if (!ok) fail($sformatf("qdeny still high %0d cycles after Q_CONTINUE", timeout));
  endtask

  always @(posedge clk) begin
    if (rst_n && wake_after > 0 && !qreq_n && qaccept_n === 1'b0 && qactive === 1'b1 && !waking) begin
      active_while_stopped++;
      if (active_while_stopped >= wake_after) begin
        waking = 1'b1;
        fork
          begin
            bit ok;
            wakes++;
            request_run(1000, ok);
            waking = 1'b0;
          end
        join_none
      end
    end else begin
      active_while_stopped = 0;
    end
  end

  // Q_RUN to Q_STOPPED, or through Q_DENIED and Q_CONTINUE back to Q_RUN
  task automatic request_stop(input int unsigned timeout, output bit accepted, output bit ok);
    bit done;
    accepted = 1'b0;
    ok = 1'b0;
    checks++;
    if (qreq_n && qaccept_n !== 1'b1) begin
      // Still leaving reset
      wait_device(timeout, 1'b1, 1'b1, 1'b0, 1'b0, done);
    end
    if (!(qreq_n && qaccept_n === 1'b1 && qdeny === 1'b0)) begin
      fail($sformatf("stop requested outside Q_RUN (qreq_n %b qaccept_n %b qdeny %b)", qreq_n,
                     qaccept_n, qdeny));
      return;
    end
    async_step();
    qreq_n = 1'b0;
    wait_device(timeout, 1'b0, 1'b1, 1'b1, 1'b1, done);
    if (!done) begin
      fail($sformatf("no accept or deny within %0d cycles", timeout));
      return;
    end
    if (qaccept_n === 1'b0) begin
      accepted = 1'b1;
      accepts++;
      ok = 1'b1;
      return;
    end
    denials++;
    async_step();
    qreq_n = 1'b1;
    wait_device(timeout, 1'b0, 1'b0, 1'b0, 1'b1, done);
    if (!done) fail($sformatf("qdeny still high %0d cycles after Q_CONTINUE", timeout));
    ok = done;
  endtask

  // Q_STOPPED through Q_EXIT to Q_RUN
  task automatic request_run(input int unsigned timeout, output bit ok);
    bit done;
    ok = 1'b0;
    checks++;
    if (!(!qreq_n && qaccept_n === 1'b0)) begin
      fail("run requested outside Q_STOPPED");
      return;
    end
    async_step();
    qreq_n = 1'b1;
    wait_device(timeout, 1'b1, 1'b1, 1'b0, 1'b0, done);
    if (!done) fail($sformatf("qaccept_n still low %0d cycles after Q_EXIT", timeout));
    ok = done;
  endtask

  // Device side of the handshake
  a_not_accept_and_deny: assert property (@(posedge clk) disable iff (!rst_n)
    !(!qaccept_n && qdeny))
  else $error("czn_tb_qch: qaccept_n low and qdeny high together");

  a_accept_after_request: assert property (@(posedge clk) disable iff (!rst_n)
    $fell(qaccept_n) |-> !qreq_n && !$past(qdeny))
  else $error("czn_tb_qch: qaccept_n fell without a request");

  a_exit_after_release: assert property (@(posedge clk) disable iff (!rst_n)
    $rose(qaccept_n) |-> qreq_n)
  else $error("czn_tb_qch: qaccept_n rose while qreq_n low");

  a_deny_after_request: assert property (@(posedge clk) disable iff (!rst_n)
    $rose(qdeny) |-> !qreq_n && $past(qaccept_n))
  else $error("czn_tb_qch: qdeny rose without a request");

  a_deny_until_release: assert property (@(posedge clk) disable iff (!rst_n)
    $fell(qdeny) |-> qreq_n)
  else $error("czn_tb_qch: qdeny fell while qreq_n low");

  // The device leaves reset stopped and runs once it has seen qreq_n high
  a_stopped_in_reset: assert property (@(posedge clk)
    !rst_n |-> !qaccept_n && !qdeny)
  else $error("czn_tb_qch: device not in Q_STOPPED during reset");

  // Controller side, checking this model
  a_request_from_run: assert property (@(posedge clk) disable iff (!rst_n)
    $fell(qreq_n) |-> $past(qaccept_n) && !$past(qdeny))
  else $error("czn_tb_qch: qreq_n fell outside Q_RUN");

  a_release_after_answer: assert property (@(posedge clk) disable iff (!rst_n)
    $rose(qreq_n) |-> !$past(qaccept_n) || $past(qdeny))
  else $error("czn_tb_qch: qreq_n rose before accept or deny");

  a_known: assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({qaccept_n, qdeny, qactive}))
  else $error("czn_tb_qch: Q-Channel output unknown");

endmodule
