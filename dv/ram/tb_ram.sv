// Random reads and writes on every RAM shape the wrapper maps
module tb_ram;

  localparam int unsigned CONFIGS = 6;
  localparam int unsigned WIDTHS[CONFIGS] = '{256, 256, 256, 256, 16, 64};
  localparam int unsigned DEPTHS[CONFIGS] = '{1024, 512, 256, 64, 256, 64};
  localparam int unsigned TRAFFIC_CYCLES = 20000;
  localparam int unsigned WATCHDOG_CYCLES = 40000;

  logic clk;
  logic filling;
  logic running;
  int unsigned seed;
  int unsigned cycle;
  int unsigned checks;
  int unsigned errors;
  int unsigned reads[CONFIGS];
  int unsigned filled[CONFIGS];

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Cycle watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_ram: watchdog expired after %0d cycles", cycle);
    end
  end

  task automatic fail(string message);
    errors++;
    $error("%s", message);
  endtask

  function automatic logic [255:0] random_word();
    logic [255:0] word;
    for (int i = 0; i < 8; i++) begin
      word[32*i+:32] = $urandom;
    end
    return word;
  endfunction

  for (genvar g = 0; g < CONFIGS; g++) begin : g_config
    localparam int unsigned WIDTH = WIDTHS[g];
    localparam int unsigned DEPTH = DEPTHS[g];
    localparam int unsigned ADDR_W = $clog2(DEPTH);

    logic enable;
    logic write;
    logic [ADDR_W-1:0] addr;
    logic [WIDTH-1:0] wdata;
    logic [WIDTH-1:0] rdata;
    logic [WIDTH-1:0] model[DEPTH];
    logic [WIDTH-1:0] expected;
    logic expected_valid;

    czn_ram_sp #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk   (clk),
        .enable(enable),
        .write (write),
        .addr  (addr),
        .wdata (wdata),
        .rdata (rdata)
    );

    initial begin
      enable = 1'b0;
      write = 1'b0;
      addr = '0;
      wdata = '0;
      expected_valid = 1'b0;
    end

    always @(posedge clk) begin
      // Read data from the last enabled read, held until the next access
      if (expected_valid) begin
        checks++;
        if (rdata !== expected) begin
          fail($sformatf("%0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected));
        end
      end

      // Model
      if (enable && write) begin
        model[addr] = wdata;
        expected_valid <= 1'b0;
      end else if (enable) begin
        expected <= model[addr];
        expected_valid <= 1'b1;
        reads[g]++;
      end

      // Next access: fill every word in order first, then random traffic
      if (filling) begin
        enable <= (filled[g] < DEPTH);
        write  <= 1'b1;
        addr   <= ADDR_W'(filled[g]);
        wdata  <= WIDTH'(random_word());
        if (filled[g] < DEPTH) begin
          filled[g]++;
        end
      end else if (running) begin
        enable <= ($urandom_range(99) < 60);
        write  <= ($urandom_range(99) < 40);
        addr   <= ADDR_W'($urandom_range(DEPTH - 1));
        wdata  <= WIDTH'(random_word());
      end else begin
        enable <= 1'b0;
      end
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    process::self().srandom(seed);
    cycle   = 0;
    checks  = 0;
    errors  = 0;
    filling = 1'b1;
    running = 1'b0;

    repeat (1024 + 4) @(posedge clk);
    filling = 1'b0;
    running = 1'b1;
    repeat (TRAFFIC_CYCLES) @(posedge clk);
    running = 1'b0;
    repeat (4) @(posedge clk);

    for (int g = 0; g < CONFIGS; g++) begin
      checks++;
      if (reads[g] == 0) begin
        fail($sformatf("config %0d: no read", g));
      end
    end

    if (errors == 0 && checks > 0) begin
      $display("PASS ram seed=%0d checks=%0d", seed, checks);
    end else begin
      $display("FAIL ram seed=%0d checks=%0d errors=%0d", seed, checks, errors);
    end
    $finish;
  end

endmodule
