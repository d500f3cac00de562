// Scratchpad bench: both builds side by side under the same phases
module tb_spm;

  import czn_pkg::*;

  localparam logic [3:0] PHASE_IDLE = 4'd0;
  localparam logic [3:0] PHASE_FILL = 4'd1;
  localparam logic [3:0] PHASE_RANDOM = 4'd2;
  localparam logic [3:0] PHASE_HOT = 4'd3;
  localparam logic [3:0] PHASE_MERGE = 4'd4;
  localparam logic [3:0] PHASE_SCRIPT = 4'd5;
  localparam logic [3:0] PHASE_FLOOD = 4'd6;
  localparam int unsigned PORTS = 11;
  localparam int unsigned WINDOWS = 12;
  localparam int unsigned WINDOW_CYCLES = 1500;
  localparam int unsigned MERGE_CYCLES = 3000;
  localparam int unsigned FLOOD_CYCLES = 400;
  localparam int unsigned SETTLE_LIMIT = 200;
  localparam int unsigned WATCHDOG_CYCLES = 120000;

  logic clk;
  logic rst_n;
  logic release_next;
  logic [3:0] small_phase;
  logic [3:0] large_phase;
  int unsigned seed;
  int unsigned cycle;
  logic small_fill_done;
  logic large_fill_done;
  int unsigned small_checks;
  int unsigned large_checks;
  int unsigned small_errors;
  int unsigned large_errors;
  int unsigned bench_errors;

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
      .phase       (small_phase),
      .fill_done   (small_fill_done),
      .checks      (small_checks),
      .errors      (small_errors)
  );

  tb_spm_build #(
      .BUILD(CZN_BUILD_LARGE)
  ) u_large (
      .clk         (clk),
      .rst_n       (rst_n),
      .release_next(release_next),
      .phase       (large_phase),
      .fill_done   (large_fill_done),
      .checks      (large_checks),
      .errors      (large_errors)
  );

  task automatic set_phase(logic [3:0] phase);
    small_phase = phase;
    large_phase = phase;
  endtask

  // Reset from the current point of the cycle, with requests already presented in the
  // cycle it is released
  task automatic apply_reset_now(int unsigned cycles);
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

  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    apply_reset_now(cycles);
  endtask

  task automatic settle();
    int unsigned limit = 0;
    set_phase(PHASE_IDLE);
    while (!(u_small.drained() && u_large.drained()) && limit < SETTLE_LIMIT) begin
      @(posedge clk);
      limit++;
    end
    if (limit == SETTLE_LIMIT) begin
      $error(
          "tb_spm: %0d small and %0d large requests or responses still outstanding after %0d cycles",
          u_small.outstanding(), u_large.outstanding(), SETTLE_LIMIT);
      bench_errors++;
    end
    repeat (8) @(posedge clk);
  endtask

  // One build floods its ports until every queue is full, then the reset hits
  task automatic flood(bit large_build);
    bit full;
    int unsigned pushes_before;
    int unsigned grants_before;
    pushes_before = large_build ? u_large.first_pushes : u_small.first_pushes;
    grants_before = large_build ? u_large.first_grants : u_small.first_grants;
    if (large_build) large_phase = PHASE_FLOOD;
    else small_phase = PHASE_FLOOD;
    if (large_build) u_large.wait_all_full(full);
    else u_small.wait_all_full(full);
    if (full) begin
      apply_reset_now(2 + seed % 3);
      repeat (FLOOD_CYCLES) @(posedge clk);
    end
    settle();
    if (large_build ? (u_large.first_pushes - pushes_before != PORTS ||
                 u_large.first_grants - grants_before != PORTS) :
        (u_small.first_pushes - pushes_before != PORTS ||
         u_small.first_grants - grants_before != PORTS)) begin
      $error(
          "tb_spm: flood of the %s build: %0d pushes in the first cycle after reset and %0d grants of them, expected %0d",
          large_build ? "large" : "small",
          large_build ? u_large.first_pushes - pushes_before : u_small.first_pushes - pushes_before,
          large_build ? u_large.first_grants - grants_before : u_small.first_grants - grants_before,
          PORTS);
      bench_errors++;
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    cycle = 0;
    bench_errors = 0;
    set_phase(PHASE_IDLE);
    release_next = 1'b0;

    // Assert reset after time zero so that every flop sees its edge
    rst_n = 1'b1;
    #1;
    apply_reset_now(3);
    repeat (2) @(posedge clk);

    // Known contents everywhere
    set_phase(PHASE_FILL);
    wait (small_fill_done && large_fill_done);
    settle();

    // Sustained rate of two groups of ports without conflicts
    for (int group = 0; group < 2; group++) begin
      set_phase(PHASE_SCRIPT);
      fork
        u_small.run_rate(group);
        u_large.run_rate(group);
      join
      settle();
    end

    // Urgency raised while a request waits at its queue head
    set_phase(PHASE_SCRIPT);
    fork
      u_small.run_urgency();
      u_large.run_urgency();
    join
    settle();

    // Full wait bound, from push to grant
    set_phase(PHASE_SCRIPT);
    fork
      u_small.run_worst();
      u_large.run_worst();
    join
    settle();

    // Random windows, one with a reset in mid-traffic
    for (int w = 0; w < WINDOWS; w++) begin
      u_small.draw_knobs(w % 2 == 0);
      u_large.draw_knobs(w % 2 == 0);
      set_phase((w % 3 == 1) ? PHASE_HOT : PHASE_RANDOM);
      if (w == WINDOWS / 2) begin
        repeat (WINDOW_CYCLES / 2) @(posedge clk);
        apply_reset(1 + seed % 4);
        repeat (WINDOW_CYCLES / 2) @(posedge clk);
      end else begin
        repeat (WINDOW_CYCLES) @(posedge clk);
      end
    end
    settle();

    // Periodic partial writes on one bank pair against a wide reader
    set_phase(PHASE_MERGE);
    repeat (MERGE_CYCLES) @(posedge clk);
    settle();

    // Reset with both entries of every queue full, one build at a time
    flood(1'b0);
    flood(1'b1);

    u_small.report();
    u_large.report();
    if (small_checks == 0 || large_checks == 0) begin
      $error("tb_spm: a build ran no checks");
      $display("FAIL spm seed=%0d checks=%0d", seed, small_checks + large_checks);
    end else if (small_errors + large_errors + bench_errors != 0) begin
      $display("FAIL spm seed=%0d checks=%0d errors=%0d", seed, small_checks + large_checks,
               small_errors + large_errors + bench_errors);
    end else begin
      $display("PASS spm seed=%0d checks=%0d", seed, small_checks + large_checks);
    end
    $finish;
  end

endmodule
