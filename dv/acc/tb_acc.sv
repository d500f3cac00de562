// Accumulator bench on both builds at once
module tb_acc;

  // Passing runs end after 9,200 to 10,100 cycles
  localparam int unsigned CYCLE_LIMIT = 50_000;
  localparam int unsigned ERROR_DRAIN = 50;

  logic        clk;
  logic        rst_n;
  int unsigned seed;
  logic        small_finished;
  logic        large_finished;
  int unsigned small_checks;
  int unsigned large_checks;
  int unsigned small_errors;
  int unsigned large_errors;
  int unsigned cycles;

  tb_acc_bench #(
      .BUILD(czn_pkg::CZN_BUILD_SMALL)
  ) u_small (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(small_finished),
      .checks  (small_checks),
      .errors  (small_errors)
  );

  tb_acc_bench #(
      .BUILD(czn_pkg::CZN_BUILD_LARGE)
  ) u_large (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(large_finished),
      .checks  (large_checks),
      .errors  (large_errors)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    int unsigned total;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    // Falling edge at 1 ns, so that a random start state is cleared at once
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    wait (small_finished && large_finished);
    total = small_checks + large_checks;
    if (small_errors + large_errors != 0) begin
      $fatal(1, "tb_acc: %0d errors", small_errors + large_errors);
    end
    if (small_checks == 0 || large_checks == 0) $fatal(1, "tb_acc: a build made no checks");
    $display("tb_acc: both builds finished after %0d cycles", cycles);
    $display("PASS acc seed=%0d checks=%0d", seed, total);
    $finish;
  end

  // Watchdog
  initial begin
    cycles = 0;
    while (cycles < CYCLE_LIMIT) begin
      @(posedge clk);
      cycles++;
    end
    $fatal(1, "tb_acc: watchdog after %0d cycles", CYCLE_LIMIT);
  end

  // Stop soon after the first error. A fault that loses a done or a credit
  // otherwise leaves the bench waiting for the watchdog, which takes far
  // longer than the run itself.
  initial begin
    wait (small_errors + large_errors != 0);
    repeat (ERROR_DRAIN) @(posedge clk);
    $fatal(1, "tb_acc: stopped %0d cycles after the first error, %0d errors", ERROR_DRAIN,
           small_errors + large_errors);
  end

endmodule
