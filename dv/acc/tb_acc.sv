// Accumulator bench on both builds at once
module tb_acc;

  localparam int unsigned CYCLE_LIMIT = 400_000;

  logic        clk;
  logic        rst_n;
  int unsigned seed;
  logic        small_finished;
  logic        large_finished;
  int unsigned small_checks;
  int unsigned large_checks;
  int unsigned small_errors;
  int unsigned large_errors;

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
    $display("PASS acc seed=%0d checks=%0d", seed, total);
    $finish;
  end

  // Watchdog
  initial begin
    repeat (CYCLE_LIMIT) @(posedge clk);
    $fatal(1, "tb_acc: watchdog after %0d cycles", CYCLE_LIMIT);
  end

endmodule
