// Scratchpad bench: both builds side by side under the same phases
module tb_spm;

  import czn_pkg::*;

  localparam logic [2:0] PHASE_IDLE = 3'd0;
  localparam logic [2:0] PHASE_FILL = 3'd1;
  localparam logic [2:0] PHASE_RANDOM = 3'd2;
  localparam logic [2:0] PHASE_HOT = 3'd3;
  localparam logic [2:0] PHASE_MERGE = 3'd4;
  localparam logic [2:0] PHASE_WORST = 3'd5;
  localparam logic [2:0] PHASE_PRECEDENCE = 3'd6;
  localparam int unsigned WINDOWS = 12;
  localparam int unsigned WINDOW_CYCLES = 1500;
  localparam int unsigned MERGE_CYCLES = 3000;
  localparam int unsigned PRECEDENCE_CYCLES = 400;
  localparam int unsigned WATCHDOG_CYCLES = 80000;

  logic clk;
  logic rst_n;
  logic release_next;
  logic [2:0] phase;
  int unsigned seed;
  int unsigned cycle;
  logic small_fill_done;
  logic large_fill_done;
  logic small_worst_done;
  logic large_worst_done;
  int unsigned small_checks;
  int unsigned large_checks;
  int unsigned small_errors;
  int unsigned large_errors;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Cycle watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_spm: watchdog expired after %0d cycles", cycle);
    end
  end

  tb_spm_build #(
      .BUILD(CZN_BUILD_SMALL)
  ) u_small (
      .clk         (clk),
      .rst_n       (rst_n),
      .release_next(release_next),
      .phase       (phase),
      .fill_done   (small_fill_done),
      .worst_done  (small_worst_done),
      .checks      (small_checks),
      .errors      (small_errors)
  );

  tb_spm_build #(
      .BUILD(CZN_BUILD_LARGE)
  ) u_large (
      .clk         (clk),
      .rst_n       (rst_n),
      .release_next(release_next),
      .phase       (phase),
      .fill_done   (large_fill_done),
      .worst_done  (large_worst_done),
      .checks      (large_checks),
      .errors      (large_errors)
  );

  // Reset, with requests already presented in the cycle it is released
  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    release_next = 1'b1;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    release_next = 1'b0;
  endtask

  task automatic settle();
    int unsigned limit = 0;
    phase = PHASE_IDLE;
    while (!(u_small.drained() && u_large.drained()) && limit < 100) begin
      @(posedge clk);
      limit++;
    end
    repeat (8) @(posedge clk);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    cycle = 0;
    phase = PHASE_IDLE;
    release_next = 1'b0;

    // Assert reset after time zero so that every flop sees its edge
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // Known contents everywhere
    phase = PHASE_FILL;
    wait (small_fill_done && large_fill_done);
    settle();

    // Random windows, one with a reset in mid-traffic
    for (int w = 0; w < WINDOWS; w++) begin
      u_small.draw_knobs(w % 2 == 0);
      u_large.draw_knobs(w % 2 == 0);
      phase = (w % 3 == 1) ? PHASE_HOT : PHASE_RANDOM;
      if (w == WINDOWS / 2) begin
        repeat (WINDOW_CYCLES / 2) @(posedge clk);
        apply_reset(1 + seed % 4);
        repeat (WINDOW_CYCLES / 2) @(posedge clk);
      end else begin
        repeat (WINDOW_CYCLES) @(posedge clk);
      end
    end
    settle();

    // Periodic partial writes on one bank pair against a top port
    phase = PHASE_MERGE;
    repeat (MERGE_CYCLES) @(posedge clk);
    settle();

    // Full wait behind read-modify-writes, built from the arbitration rules
    phase = PHASE_WORST;
    wait (small_worst_done && large_worst_done);
    settle();

    // Operand port against a DMA port that asks for the same bank in every cycle
    phase = PHASE_PRECEDENCE;
    repeat (PRECEDENCE_CYCLES) @(posedge clk);
    settle();

    u_small.report();
    u_large.report();
    if (small_checks == 0 || large_checks == 0) begin
      $error("tb_spm: a build ran no checks");
      $display("FAIL spm seed=%0d checks=%0d", seed, small_checks + large_checks);
    end else if (small_errors + large_errors != 0) begin
      $display("FAIL spm seed=%0d checks=%0d errors=%0d", seed, small_checks + large_checks,
               small_errors + large_errors);
    end else begin
      $display("PASS spm seed=%0d checks=%0d", seed, small_checks + large_checks);
    end
    $finish;
  end

endmodule
