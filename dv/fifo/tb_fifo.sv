// Random push and pop with backpressure on several FIFO depths
module tb_fifo;

  localparam int unsigned WIDTH = 16;
  localparam int unsigned CONFIGS = 4;
  localparam int unsigned DEPTHS[CONFIGS] = '{1, 2, 5, 8};
  localparam int unsigned TRAFFIC_CYCLES = 20000;
  localparam int unsigned WATCHDOG_CYCLES = 40000;
  localparam int unsigned PHASE_CYCLES = 300;
  localparam int unsigned DRAIN_CYCLES = 200;

  logic clk;
  logic rst_n;
  logic draining;
  int unsigned seed;
  int unsigned resets;
  int unsigned cycle;
  int unsigned checks;
  int unsigned errors;
  int unsigned pushes[CONFIGS];
  int unsigned pops[CONFIGS];
  int unsigned held[CONFIGS];
  int unsigned release_offers[CONFIGS];
  int unsigned words_left[CONFIGS];

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Cycle watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_fifo: watchdog expired after %0d cycles", cycle);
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
    logic settled;
    int unsigned push_bias;
    int unsigned pop_bias;

    czn_fifo #(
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

    // A push and a pop are offered throughout reset, so that both meet the release cycle.
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        model.delete();
        words_left[g] = 0;
        settled <= 1'b0;
        push_valid <= 1'b1;
        push_data <= WIDTH'($urandom);
        pop_ready <= 1'b1;
        push_bias <= 50;
        pop_bias <= 50;
      end else begin
        settled <= 1'b1;

        // Compare with the model
        checks++;
        if (int'(level) != model.size()) begin
          fail($sformatf("depth %0d: level %0d, model holds %0d", DEPTH, level, model.size()));
        end
        if (pop_valid != (model.size() != 0)) begin
          fail($sformatf("depth %0d: pop_valid %0b with %0d held", DEPTH, pop_valid, model.size()));
        end
        if (push_ready != (settled && model.size() < DEPTH)) begin
          fail($sformatf(
               "depth %0d: push_ready %0b with %0d held, %s",
               DEPTH,
               push_ready,
               model.size(),
               settled ? "settled" : "in the release cycle"
               ));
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
        if (push_valid && pop_ready && !settled) begin
          release_offers[g]++;
        end
        words_left[g] = model.size();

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
        if (push_ready || pop_valid || level != '0) begin
          fail($sformatf("depth %0d: handshake active or level %0d in reset", DEPTH, level));
        end
      end
    end
  end

  function automatic bit all_empty();
    for (int g = 0; g < CONFIGS; g++) begin
      if (words_left[g] != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic apply_reset(int unsigned cycles);
    resets++;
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
    resets = 0;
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
    for (int c = 0; c < DRAIN_CYCLES && !all_empty(); c++) @(posedge clk);
    repeat (2) @(posedge clk);

    for (int g = 0; g < CONFIGS; g++) begin
      checks++;
      if (pushes[g] == 0 || pops[g] == 0 || held[g] == 0) begin
        fail($sformatf(
             "config %0d: %0d pushes, %0d pops, %0d full refusals", g, pushes[g], pops[g], held[g]
             ));
      end
      checks++;
      if (release_offers[g] != resets) begin
        fail($sformatf(
             "config %0d: push and pop offered in %0d of %0d release cycles",
             g,
             release_offers[g],
             resets
             ));
      end
      checks++;
      if (words_left[g] != 0) begin
        fail($sformatf(
             "config %0d: %0d words left after %0d drain cycles", g, words_left[g], DRAIN_CYCLES));
      end
    end

    if (errors == 0 && checks > 0) begin
      $display("PASS fifo seed=%0d checks=%0d", seed, checks);
    end else begin
      $display("FAIL fifo seed=%0d checks=%0d errors=%0d", seed, checks, errors);
    end
    $finish;
  end

endmodule
