// Random push and pop with backpressure and resets on several depths of the head-register FIFO
module tb_head_fifo;

  localparam int unsigned WIDTH = 16;
  localparam int unsigned CONFIGS = 4;
  localparam int unsigned DEPTHS[CONFIGS] = '{2, 3, 4, 8};
  localparam int unsigned TRAFFIC_CYCLES = 20000;
  localparam int unsigned RESETS = 3;
  localparam int unsigned WATCHDOG_CYCLES = 40000;
  localparam int unsigned PHASE_CYCLES = 300;

  // Queue states that each depth must reach, by where a word goes
  typedef enum int unsigned {
    EVENT_PUSH_EMPTY,
    EVENT_PUSH_PASS,
    EVENT_PUSH_BEHIND,
    EVENT_POP_REFILL,
    EVENT_PUSH_POP_REFILL,
    EVENT_FULL_REFUSED,
    EVENT_RELEASE_REFUSED,
    EVENTS
  } event_e;

  logic clk;
  logic rst_n;
  logic draining;
  int unsigned seed;
  int unsigned cycle;
  int unsigned checks;
  int unsigned errors;
  int unsigned seen[CONFIGS][EVENTS];

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Cycle watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_head_fifo: watchdog expired after %0d cycles", cycle);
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
    logic push_fire;
    logic pop_fire;
    int unsigned push_bias;
    int unsigned pop_bias;

    czn_head_fifo #(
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

    // A push is offered throughout reset, so that one meets the release cycle.
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        model.delete();
        settled <= 1'b0;
        push_valid <= 1'b1;
        push_data <= WIDTH'($urandom);
        pop_ready <= 1'($urandom_range(1));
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

        // Queue states reached, from the model
        push_fire = push_valid && push_ready;
        pop_fire  = pop_valid && pop_ready && model.size() != 0;
        if (push_fire && model.size() == 0) seen[g][EVENT_PUSH_EMPTY]++;
        if (push_fire && pop_fire && model.size() == 1) seen[g][EVENT_PUSH_PASS]++;
        if (push_fire && !pop_fire && model.size() != 0) seen[g][EVENT_PUSH_BEHIND]++;
        if (!push_fire && pop_fire && model.size() > 1) seen[g][EVENT_POP_REFILL]++;
        if (push_fire && pop_fire && model.size() > 1) seen[g][EVENT_PUSH_POP_REFILL]++;
        if (push_valid && !push_ready && model.size() == DEPTH) seen[g][EVENT_FULL_REFUSED]++;
        if (push_valid && !settled) seen[g][EVENT_RELEASE_REFUSED]++;

        // Update the model
        if (pop_fire) begin
          void'(model.pop_front());
        end
        if (push_fire) begin
          model.push_back(push_data);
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
        if (push_ready || pop_valid || level != '0) begin
          fail($sformatf("depth %0d: handshake active or level %0d in reset", DEPTH, level));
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

    // Traffic with resets at random points
    for (int r = 0; r < RESETS; r++) begin
      repeat ($urandom_range(
          TRAFFIC_CYCLES / (2 * RESETS), TRAFFIC_CYCLES / RESETS
      )) begin
        @(posedge clk);
      end
      apply_reset($urandom_range(1, 4));
    end
    repeat (TRAFFIC_CYCLES / 4) @(posedge clk);

    // Drain
    draining = 1'b1;
    repeat (2) @(posedge clk);
    while (!all_empty()) @(posedge clk);
    repeat (2) @(posedge clk);

    for (int g = 0; g < CONFIGS; g++) begin
      for (event_e e = EVENT_PUSH_EMPTY; e < EVENTS; e = event_e'(e + 1)) begin
        // A full queue of two refuses a push, so it cannot refill and take a word at once.
        if (e == EVENT_PUSH_POP_REFILL && DEPTHS[g] == 2) continue;
        checks++;
        if (seen[g][e] == 0) begin
          fail($sformatf("depth %0d: %s never reached", DEPTHS[g], e.name()));
        end
      end
    end

    if (errors == 0 && checks > 0) begin
      $display("PASS head_fifo seed=%0d checks=%0d", seed, checks);
    end else begin
      $display("FAIL head_fifo seed=%0d checks=%0d errors=%0d", seed, checks, errors);
    end
    $finish;
  end

endmodule
