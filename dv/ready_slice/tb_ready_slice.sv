// Random traffic with backpressure through the zero-latency ready slice
module tb_ready_slice;

  localparam int unsigned WIDTH = 32;
  localparam int unsigned TRAFFIC_CYCLES = 20000;
  localparam int unsigned WATCHDOG_CYCLES = 40000;
  localparam int unsigned PHASE_CYCLES = 250;

  logic clk;
  logic rst_n;
  logic settled;
  logic draining;
  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic [WIDTH-1:0] model[$];
  logic [WIDTH-1:0] expected;
  int unsigned seed;
  int unsigned cycle;
  int unsigned checks;
  int unsigned errors;
  int unsigned in_bias;
  int unsigned out_bias;
  int unsigned transfers;
  int unsigned passed_through;
  int unsigned parked;
  int unsigned reset_offers;
  int unsigned full_rate_cycles;
  int unsigned full_rate_transfers;

  initial clk = 1'b0;
  always #5 clk = !clk;

  czn_ready_slice #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  // Cycle watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_ready_slice: watchdog expired after %0d cycles", cycle);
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

  // The offer goes on through reset, so that a word is waiting in the cycle reset is
  // released and the slice must still refuse it.
  always @(posedge clk) begin
    if (!rst_n) begin
      model.delete();
      settled  <= 1'b0;
      in_bias  <= 100;
      out_bias <= 100;
      checks++;
      if (in_ready || out_valid) begin
        fail("handshake active in reset");
      end
      if (in_valid) begin
        reset_offers++;
      end
    end else begin
      settled <= 1'b1;

      // Compare with the model
      checks++;
      if (!settled && in_ready) begin
        fail("in_ready in the cycle reset was released");
      end
      if (settled && in_ready != (model.size() == 0)) begin
        fail($sformatf("in_ready %0b with %0d held", in_ready, model.size()));
      end
      if (model.size() > 1) begin
        fail($sformatf("%0d words held", model.size()));
      end
      if (model.size() != 0) begin
        expected = model[0];
        if (!out_valid) begin
          fail("held word not offered");
        end
      end else begin
        expected = in_data;
        if (out_valid != (in_valid && in_ready)) begin
          fail($sformatf(
               "out_valid %0b with nothing held and input %0b accepted %0b",
               out_valid,
               in_valid,
               in_ready
               ));
        end
      end
      if (out_valid) begin
        checks++;
        if (out_data !== expected) begin
          fail($sformatf("output %h, expected %h", out_data, expected));
        end
      end

      // Update the model
      if (in_valid && in_ready) begin
        model.push_back(in_data);
      end
      if (out_valid && out_ready && model.size() != 0) begin
        if (model.size() == 1 && in_valid && in_ready) begin
          passed_through++;
        end else begin
          parked++;
        end
        void'(model.pop_front());
        transfers++;
      end
      if (settled && in_bias == 100 && out_bias == 100 && !draining) begin
        full_rate_cycles++;
        if (out_valid && out_ready) begin
          full_rate_transfers++;
        end
      end

      // Phases
      if (cycle % PHASE_CYCLES == 0) begin
        in_bias  <= draw_bias();
        out_bias <= draw_bias();
      end
    end

    // Next stimulus, holding an offered word until it is taken
    if (!in_valid || in_ready) begin
      in_valid <= !draining && ($urandom_range(99) < in_bias);
      in_data  <= $urandom;
    end
    out_ready <= draining || ($urandom_range(99) < out_bias);
  end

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
    transfers = 0;
    passed_through = 0;
    parked = 0;
    reset_offers = 0;
    full_rate_cycles = 0;
    full_rate_transfers = 0;
    draining = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    in_bias = 100;
    out_bias = 100;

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
    while (model.size() != 0) @(posedge clk);
    repeat (2) @(posedge clk);

    // Every word passes in its own cycle while both sides run freely
    checks++;
    if (full_rate_cycles == 0 ||
        full_rate_transfers + 2 * (TRAFFIC_CYCLES / PHASE_CYCLES + 2) < full_rate_cycles) begin
      fail($sformatf(
           "%0d transfers in %0d free-running cycles", full_rate_transfers, full_rate_cycles));
    end

    // Both ways through the slice and an offer during reset
    checks++;
    if (passed_through == 0 || parked == 0 || reset_offers == 0) begin
      fail($sformatf(
           "%0d words passed through, %0d parked, %0d offers in reset",
           passed_through,
           parked,
           reset_offers
           ));
    end

    if (errors == 0 && checks > 0 && transfers > 0) begin
      $display("PASS ready_slice seed=%0d checks=%0d", seed, checks);
    end else begin
      $display("FAIL ready_slice seed=%0d checks=%0d errors=%0d", seed, checks, errors);
    end
    $finish;
  end

endmodule
