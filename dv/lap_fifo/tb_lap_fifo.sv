// Random push and pop with backpressure on several depths of the lap-flag FIFO
module tb_lap_fifo;

  localparam int unsigned WIDTH = 16;
  localparam int unsigned CONFIGS = 5;
  localparam int unsigned DEPTHS[CONFIGS] = '{1, 2, 5, 8, 2 ** czn_pkg::JOB_TAG_W};
  localparam int unsigned TRAFFIC_CYCLES = 20000;
  localparam int unsigned WATCHDOG_CYCLES = 40000;
  localparam int unsigned PHASE_CYCLES = 300;

  logic clk;
  logic rst_n;
  logic draining;
  int unsigned seed;
  int unsigned cycle;
  int unsigned checks;
  int unsigned errors;
  int unsigned pushes[CONFIGS];
  int unsigned pops[CONFIGS];
  int unsigned held[CONFIGS];

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Cycle watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_lap_fifo: watchdog expired after %0d cycles", cycle);
    end
  end

  function automatic int unsigned draw_bias();
    int unsigned choice = $urandom_range(3);
    return (choice == 0) ? 10 : (choice == 1) ? 50 : (choice == 2) ? 90 : 100;
  endfunction

  task automatic fail(string message);
    errors++;
    $error("%s", message);
  endtask

  for (genvar g = 0; g < CONFIGS; g++) begin : g_config
    localparam int unsigned DEPTH = DEPTHS[g];

    logic push_valid;
    logic push_ready;
    logic [WIDTH-1:0] push_data;
    logic pop_valid;
    logic pop_ready;
    logic [WIDTH-1:0] pop_data;
    logic [$clog2(DEPTH+1)-1:0] level;
    logic [WIDTH-1:0] model[$];
    int unsigned push_bias;
    int unsigned pop_bias;

    czn_lap_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(push_valid),
        .push_ready(push_ready),
        .push_data (push_data),
        .pop_valid (pop_valid),
        .pop_ready (pop_ready),
        .pop_data  (pop_data),
        .level     (level)
    );

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        model.delete();
        push_valid <= 1'b0;
        push_data  <= '0;
        pop_ready  <= 1'b0;
        push_bias  <= 50;
        pop_bias   <= 50;
      end else begin
        // Compare with the model
        checks++;
        if (int'(level) != model.size()) begin
          fail($sformatf("depth %0d: level %0d, model holds %0d", DEPTH, level, model.size()));
        end
        if (pop_valid != (model.size() != 0)) begin
          fail($sformatf("depth %0d: pop_valid %0b with %0d held", DEPTH, pop_valid, model.size()));
        end
        if (model.size() == DEPTH && push_ready) begin
          fail($sformatf("depth %0d: push_ready while full", DEPTH));
        end
        if (pop_valid && model.size() != 0) begin
          checks++;
          if (pop_data !== model[0]) begin
            fail($sformatf("depth %0d: popped %h, expected %h", DEPTH, pop_data, model[0]));
          end
        end

        // Update the model
        if (pop_valid && pop_ready && model.size() != 0) begin
          void'(model.pop_front());
          pops[g]++;
        end
        if (push_valid && push_ready) begin
          model.push_back(push_data);
          pushes[g]++;
        end
        if (push_valid && !push_ready && model.size() == DEPTH) begin
          held[g]++;
        end

        // Next stimulus, holding an offered push until it is taken
        if (cycle % PHASE_CYCLES == 0) begin
          push_bias <= draw_bias();
          pop_bias  <= draw_bias();
        end
        if (!push_valid || push_ready) begin
          push_valid <= !draining && ($urandom_range(99) < push_bias);
          push_data  <= WIDTH'($urandom);
        end
        pop_ready <= draining || ($urandom_range(99) < pop_bias);
      end
    end

    // Quiet in reset
    always @(posedge clk) begin
      if (!rst_n) begin
        checks++;
        if (push_ready || pop_valid) begin
          fail($sformatf("depth %0d: handshake active in reset", DEPTH));
        end
      end
    end
  end

  function automatic bit all_empty();
    bit empty = 1'b1;
    if (g_config[0].model.size() != 0) empty = 1'b0;
    if (g_config[1].model.size() != 0) empty = 1'b0;
    if (g_config[2].model.size() != 0) empty = 1'b0;
    if (g_config[3].model.size() != 0) empty = 1'b0;
    return empty;
  endfunction

  task automatic apply_reset(int unsigned cycles);
    #1 rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    process::self().srandom(seed);
    cycle = 0;
    checks = 0;
    errors = 0;
    draining = 1'b0;

    // The design starts from random state, so reset must arrive as an edge.
    rst_n = 1'b1;
    apply_reset(3);

    // Traffic with one reset in the middle
    repeat ($urandom_range(TRAFFIC_CYCLES / 4, TRAFFIC_CYCLES / 2)) @(posedge clk);
    apply_reset($urandom_range(1, 4));
    repeat (TRAFFIC_CYCLES / 2) @(posedge clk);

    // Drain
    draining = 1'b1;
    repeat (2) @(posedge clk);
    while (!all_empty()) @(posedge clk);
    repeat (2) @(posedge clk);

    for (int g = 0; g < CONFIGS; g++) begin
      checks++;
      if (pushes[g] == 0 || pops[g] == 0 || held[g] == 0) begin
        fail($sformatf(
             "config %0d: %0d pushes, %0d pops, %0d full refusals", g, pushes[g], pops[g], held[g]
             ));
      end
    end

    if (errors == 0 && checks > 0) begin
      $display("PASS lap_fifo seed=%0d checks=%0d", seed, checks);
    end else begin
      $display("FAIL lap_fifo seed=%0d checks=%0d errors=%0d", seed, checks, errors);
    end
    $finish;
  end

endmodule
