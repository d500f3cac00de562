// Quantizer bench: both builds side by side on the generated vectors
module tb_qnt;

  import czn_pkg::*;

  localparam longint unsigned WATCHDOG_CYCLES = 2_000_000;

  logic clk;
  int unsigned seed;
  longint unsigned cycle;
  logic small_finished;
  logic large_finished;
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
      $fatal(1, "tb_qnt: watchdog expired after %0d cycles", cycle);
    end
  end

  tb_qnt_build #(
      .BUILD(CZN_BUILD_SMALL),
      .PATH ("dv/tests/cases/qnt/qnt_small.hex")
  ) u_small (
      .clk     (clk),
      .seed    (seed),
      .finished(small_finished),
      .checks  (small_checks),
      .errors  (small_errors)
  );

  tb_qnt_build #(
      .BUILD(CZN_BUILD_LARGE),
      .PATH ("dv/tests/cases/qnt/qnt_large.hex")
  ) u_large (
      .clk     (clk),
      .seed    (seed),
      .finished(large_finished),
      .checks  (large_checks),
      .errors  (large_errors)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    cycle = 0;
    wait (small_finished === 1'b1 && large_finished === 1'b1);
    repeat (4) @(posedge clk);
    if (small_checks == 0 || large_checks == 0) begin
      $error("tb_qnt: a build ran no checks");
      $display("FAIL qnt seed=%0d checks=%0d", seed, small_checks + large_checks);
    end else if (small_errors + large_errors != 0) begin
      $display("FAIL qnt seed=%0d checks=%0d errors=%0d", seed, small_checks + large_checks,
               small_errors + large_errors);
    end else begin
      $display("PASS qnt seed=%0d checks=%0d", seed, small_checks + large_checks);
    end
    $finish;
  end

endmodule
