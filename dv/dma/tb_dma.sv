// DMA bench: both builds side by side on one clock
module tb_dma;
  timeunit 1ns; timeprecision 1ps;

  import czn_pkg::*;

  // Passing seeds finish within about 111,000 cycles. We stop a hung run at
  // 200,000 so that it fails on its own watchdog long before any wall-clock limit.
  localparam int unsigned WATCHDOG_CYCLES = 200_000;

  logic clk;
  int unsigned seed;
  logic start;
  logic small_finished;
  logic large_finished;
  int unsigned small_checks;
  int unsigned large_checks;
  int unsigned small_errors;
  int unsigned large_errors;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  tb_dma_build #(
      .BUILD(CZN_BUILD_SMALL)
  ) u_small (
      .clk     (clk),
      .seed    (seed),
      .start   (start),
      .finished(small_finished),
      .checks  (small_checks),
      .errors  (small_errors)
  );

  tb_dma_build #(
      .BUILD(CZN_BUILD_LARGE)
  ) u_large (
      .clk     (clk),
      .seed    (seed + 32'h1000),
      .start   (start),
      .finished(large_finished),
      .checks  (large_checks),
      .errors  (large_errors)
  );

  initial begin
    cycle = 0;
    start = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    repeat (2) @(posedge clk);
    start = 1'b1;
    fork
      begin
        wait (small_finished && large_finished);
      end
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $fatal(1, "tb_dma: watchdog after %0d cycles", WATCHDOG_CYCLES);
      end
    join_any
    $display("tb_dma: finished after %0d cycles", cycle);
    $display("tb_dma: small build %0d checks, %0d errors", small_checks, small_errors);
    $display("tb_dma: large build %0d checks, %0d errors", large_checks, large_errors);
    if (small_errors != 0 || large_errors != 0) begin
      $fatal(1, "tb_dma: %0d errors", small_errors + large_errors);
    end
    if (small_checks == 0 || large_checks == 0) begin
      $fatal(1, "tb_dma: a build ran no checks");
    end
    $display("PASS dma seed=%0d checks=%0d", seed, small_checks + large_checks);
    $finish;
  end

endmodule
