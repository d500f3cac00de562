// Top-level bench: test cases against the whole block
module tb_top;
  timeunit 1ns;
  timeprecision 1ps;

`ifdef CZN_LARGE
  localparam int DATA_W = 512;
  localparam string BUILD_NAME = "large";
`else
  localparam int DATA_W = 256;
  localparam string BUILD_NAME = "small";
`endif
  localparam longint DEFAULT_WATCHDOG_CYCLES = 2_000_000;
  localparam int RESET_CYCLES = 8;
`ifdef CZN_LARGE
  localparam string DEFAULT_CASE_LIST = "dv/top_large/cases";
  localparam string BENCH_NAME = "top_large";
`else
  localparam string DEFAULT_CASE_LIST = "dv/top/cases";
  localparam string BENCH_NAME = "top";
`endif

  logic clk;
  logic rst_n;
  int unsigned seed;
  longint unsigned cycle;
  longint unsigned watchdog_cycles;
  int unsigned checks;
  int unsigned failures;
  string case_root;

  logic [15:0]         axil_awaddr;
  logic [2:0]          axil_awprot;
  logic                axil_awvalid;
  logic                axil_awready;
  logic [31:0]         axil_wdata;
  logic [3:0]          axil_wstrb;
  logic                axil_wvalid;
  logic                axil_wready;
  logic [1:0]          axil_bresp;
  logic                axil_bvalid;
  logic                axil_bready;
  logic [15:0]         axil_araddr;
  logic [2:0]          axil_arprot;
  logic                axil_arvalid;
  logic                axil_arready;
  logic [31:0]         axil_rdata;
  logic [1:0]          axil_rresp;
  logic                axil_rvalid;
  logic                axil_rready;

  logic [3:0]          awid;
  logic [39:0]         awaddr;
  logic [7:0]          awlen;
  logic [2:0]          awsize;
  logic [1:0]          awburst;
  logic                awlock;
  logic [3:0]          awcache;
  logic [2:0]          awprot;
  logic [3:0]          awqos;
  logic                awvalid;
  logic                awready;
  logic [DATA_W-1:0]   wdata;
  logic [DATA_W/8-1:0] wstrb;
  logic                wlast;
  logic                wvalid;
  logic                wready;
  logic [3:0]          bid;
  logic [1:0]          bresp;
  logic                bvalid;
  logic                bready;
  logic [3:0]          arid;
  logic [39:0]         araddr;
  logic [7:0]          arlen;
  logic [2:0]          arsize;
  logic [1:0]          arburst;
  logic                arlock;
  logic [3:0]          arcache;
  logic [2:0]          arprot;
  logic [3:0]          arqos;
  logic                arvalid;
  logic                arready;
  logic [3:0]          rid;
  logic [DATA_W-1:0]   rdata;
  logic [1:0]          rresp;
  logic                rlast;
  logic                rvalid;
  logic                rready;

  logic irq_done;
  logic irq_error;
  logic qreq_n;
  logic qaccept_n;
  logic qdeny;
  logic qactive;

  // Clock, 400 MHz
  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  // Cycle watchdog
  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = DEFAULT_WATCHDOG_CYCLES;
  end


`ifdef CZN_LARGE
  czn_npu_large dut (
`else
  czn_npu_small dut (
`endif
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awaddr(axil_awaddr),
    .s_axil_awprot(axil_awprot),
    .s_axil_awvalid(axil_awvalid),
    .s_axil_awready(axil_awready),
    .s_axil_wdata(axil_wdata),
    .s_axil_wstrb(axil_wstrb),
    .s_axil_wvalid(axil_wvalid),
    .s_axil_wready(axil_wready),
    .s_axil_bresp(axil_bresp),
    .s_axil_bvalid(axil_bvalid),
    .s_axil_bready(axil_bready),
    .s_axil_araddr(axil_araddr),
    .s_axil_arprot(axil_arprot),
    .s_axil_arvalid(axil_arvalid),
    .s_axil_arready(axil_arready),
    .s_axil_rdata(axil_rdata),
    .s_axil_rresp(axil_rresp),
    .s_axil_rvalid(axil_rvalid),
    .s_axil_rready(axil_rready),
    .m_axi_awid(awid),
    .m_axi_awaddr(awaddr),
    .m_axi_awlen(awlen),
    .m_axi_awsize(awsize),
    .m_axi_awburst(awburst),
    .m_axi_awlock(awlock),
    .m_axi_awcache(awcache),
    .m_axi_awprot(awprot),
    .m_axi_awqos(awqos),
    .m_axi_awvalid(awvalid),
    .m_axi_awready(awready),
    .m_axi_wdata(wdata),
    .m_axi_wstrb(wstrb),
    .m_axi_wlast(wlast),
    .m_axi_wvalid(wvalid),
    .m_axi_wready(wready),
    .m_axi_bid(bid),
    .m_axi_bresp(bresp),
    .m_axi_bvalid(bvalid),
    .m_axi_bready(bready),
    .m_axi_arid(arid),
    .m_axi_araddr(araddr),
    .m_axi_arlen(arlen),
    .m_axi_arsize(arsize),
    .m_axi_arburst(arburst),
    .m_axi_arlock(arlock),
    .m_axi_arcache(arcache),
    .m_axi_arprot(arprot),
    .m_axi_arqos(arqos),
    .m_axi_arvalid(arvalid),
    .m_axi_arready(arready),
    .m_axi_rid(rid),
    .m_axi_rdata(rdata),
    .m_axi_rresp(rresp),
    .m_axi_rlast(rlast),
    .m_axi_rvalid(rvalid),
    .m_axi_rready(rready),
    .irq_done(irq_done),
    .irq_error(irq_error),
    .qreq_n(qreq_n),
    .qaccept_n(qaccept_n),
    .qdeny(qdeny),
    .qactive(qactive)
  );

  czn_tb_env #(
    .DATA_W(DATA_W),
    .BUILD_NAME(BUILD_NAME),
    .MAX_OUTSTANDING(16)
  ) env (
    .clk(clk),
    .rst_n(rst_n),
    .m_axil_awaddr(axil_awaddr),
    .m_axil_awprot(axil_awprot),
    .m_axil_awvalid(axil_awvalid),
    .m_axil_awready(axil_awready),
    .m_axil_wdata(axil_wdata),
    .m_axil_wstrb(axil_wstrb),
    .m_axil_wvalid(axil_wvalid),
    .m_axil_wready(axil_wready),
    .m_axil_bresp(axil_bresp),
    .m_axil_bvalid(axil_bvalid),
    .m_axil_bready(axil_bready),
    .m_axil_araddr(axil_araddr),
    .m_axil_arprot(axil_arprot),
    .m_axil_arvalid(axil_arvalid),
    .m_axil_arready(axil_arready),
    .m_axil_rdata(axil_rdata),
    .m_axil_rresp(axil_rresp),
    .m_axil_rvalid(axil_rvalid),
    .m_axil_rready(axil_rready),
    .s_axi_awid(awid),
    .s_axi_awaddr(awaddr),
    .s_axi_awlen(awlen),
    .s_axi_awsize(awsize),
    .s_axi_awburst(awburst),
    .s_axi_awlock(awlock),
    .s_axi_awcache(awcache),
    .s_axi_awprot(awprot),
    .s_axi_awqos(awqos),
    .s_axi_awvalid(awvalid),
    .s_axi_awready(awready),
    .s_axi_wdata(wdata),
    .s_axi_wstrb(wstrb),
    .s_axi_wlast(wlast),
    .s_axi_wvalid(wvalid),
    .s_axi_wready(wready),
    .s_axi_bid(bid),
    .s_axi_bresp(bresp),
    .s_axi_bvalid(bvalid),
    .s_axi_bready(bready),
    .s_axi_arid(arid),
    .s_axi_araddr(araddr),
    .s_axi_arlen(arlen),
    .s_axi_arsize(arsize),
    .s_axi_arburst(arburst),
    .s_axi_arlock(arlock),
    .s_axi_arcache(arcache),
    .s_axi_arprot(arprot),
    .s_axi_arqos(arqos),
    .s_axi_arvalid(arvalid),
    .s_axi_arready(arready),
    .s_axi_rid(rid),
    .s_axi_rdata(rdata),
    .s_axi_rresp(rresp),
    .s_axi_rlast(rlast),
    .s_axi_rvalid(rvalid),
    .s_axi_rready(rready),
    .irq_done(irq_done),
    .irq_error(irq_error),
    .qreq_n(qreq_n),
    .qaccept_n(qaccept_n),
    .qdeny(qdeny),
    .qactive(qactive)
  );

  // Watchdog, and the first edge after a release of rst_n with the host's first VALIDs after it
  longint unsigned release_cycle;
  longint unsigned first_arvalid_cycle;
  longint unsigned first_awvalid_cycle;
  logic rst_n_seen;

  always @(posedge clk) begin
    cycle++;
    if (cycle > watchdog_cycles) begin
      $fatal(1, "tb_top: watchdog expired after %0d cycles", cycle);
    end
    if (rst_n === 1'b1 && rst_n_seen !== 1'b1) begin
      release_cycle = cycle;
      first_arvalid_cycle = 0;
      first_awvalid_cycle = 0;
    end
    if (rst_n && axil_arvalid && first_arvalid_cycle == 0) first_arvalid_cycle = cycle;
    if (rst_n && axil_awvalid && first_awvalid_cycle == 0) first_awvalid_cycle = cycle;
    rst_n_seen <= rst_n;
  end

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      failures++;
      $error("tb_top: %s", what);
    end
  endfunction

  // Rate windows of a case's rate.txt. Each write to PERF_CTRL opens a window, and the first
  // reads of PERF_CYCLES_LO and _HI after it give the block's own count of its cycles.
  localparam logic [15:0] REG_PERF_CYCLES_LO = 16'h0030;
  localparam logic [15:0] REG_PERF_CYCLES_HI = 16'h0034;
  localparam logic [15:0] REG_PERF_CTRL = 16'h0048;

  typedef struct {
    bit          has_low;
    bit          has_high;
    logic [31:0] low;
    logic [31:0] high;
  } rate_window_t;

  rate_window_t rate_windows[$];
  logic [15:0] rate_read_address[$];

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      rate_windows.delete();
      rate_read_address.delete();
    end else begin
      if (axil_awvalid && axil_awready && axil_awaddr == REG_PERF_CTRL) begin
        rate_windows.push_back('{default: '0});
      end
      if (axil_arvalid && axil_arready) rate_read_address.push_back(axil_araddr);
      if (axil_rvalid && axil_rready && rate_read_address.size() > 0) begin
        logic [15:0] address;
        int last;
        address = rate_read_address.pop_front();
        last = rate_windows.size() - 1;
        if (last >= 0 && address == REG_PERF_CYCLES_LO && !rate_windows[last].has_low) begin
          rate_windows[last].low = axil_rdata;
          rate_windows[last].has_low = 1'b1;
        end
        if (last >= 0 && address == REG_PERF_CYCLES_HI && !rate_windows[last].has_high) begin
          rate_windows[last].high = axil_rdata;
          rate_windows[last].has_high = 1'b1;
        end
      end
    end
  end

  // One line a window, in order: "span LABEL PAIRS TARGET ALLOWANCE" needs at most PAIRS / TARGET
  // + ALLOWANCE cycles, and "report LABEL PAIRS" is only printed. "sustained LABEL SHORT LONG
  // TARGET TOLERANCE" takes the rate of the difference of two spans, which leaves out the start
  // and end of the job, and needs it within TOLERANCE (a fraction) of TARGET.
  task automatic check_rates(string dir);
    int fd;
    int line_number;
    int windows;
    int fields;
    bit known;
    string line;
    string where;
    string kind;
    string label;
    string short_label;
    string long_label;
    int unsigned pairs;
    int unsigned allowance;
    real target;
    real tolerance;
    real rate;
    longint unsigned cycles;
    longint unsigned limit;
    longint unsigned span_cycles[string];
    int unsigned span_pair_counts[string];

    fd = $fopen({dir, "/rate.txt"}, "r");
    if (fd == 0) return;
    line_number = 0;
    windows = 0;
    while (!$feof(
        fd
    )) begin
      line = "";
      void'($fgets(line, fd));
      line_number++;
      if (czn_tb_case_pkg::czn_tb_case::skip_line(line)) continue;
      where = $sformatf("%s/rate.txt line %0d", dir, line_number);
      void'($sscanf(line, "%s", kind));

      // Span of one window
      if (kind == "span" || kind == "report") begin
        if (kind == "span") begin
          fields = $sscanf(line, "%s %s %d %f %d", kind, label, pairs, target, allowance);
          check(fields == 5 && target > 0.0, {where, " not understood"});
        end else begin
          fields = $sscanf(line, "%s %s %d", kind, label, pairs);
          check(fields == 3, {where, " not understood"});
        end
        known = windows < rate_windows.size();
        if (known) known = rate_windows[windows].has_low && rate_windows[windows].has_high;
        check(known, $sformatf("%s: window %0d (%s) has no counter reads", where, windows, label));
        if (!known) begin
          windows++;
          continue;
        end
        cycles = {rate_windows[windows].high, rate_windows[windows].low};
        windows++;
        span_cycles[label] = cycles;
        span_pair_counts[label] = pairs;
        rate = (cycles == 0) ? 0.0 : real'(pairs) / real'(cycles);
        if (kind == "report") begin
          $display("tb_top: rate %s: %0d pairs in %0d cycles, %.4f per cycle (no target)", label,
                   pairs, cycles, rate);
          continue;
        end
        limit = longint'($ceil(real'(pairs) / target)) + allowance;
        $display("tb_top: rate %s: %0d pairs in %0d cycles, %.4f per cycle, limit %0d cycles",
                 label, pairs, cycles, rate, limit);
        check(cycles > 0 && cycles <= limit, $sformatf(
              "%s: rate %s of %.4f per cycle, %0d cycles against a limit of %0d",
              dir,
              label,
              rate,
              cycles,
              limit
              ));

        // Difference of two spans
      end else if (kind == "sustained") begin
        fields = $sscanf(line, "%s %s %s %s %f %f", kind, label, short_label, long_label, target,
                         tolerance);
        known = fields == 6 && span_cycles.exists(short_label) && span_cycles.exists(long_label);
        check(known, {where, " not understood"});
        if (!known) continue;
        pairs  = span_pair_counts[long_label] - span_pair_counts[short_label];
        cycles = span_cycles[long_label] - span_cycles[short_label];
        known  = span_cycles[long_label] > span_cycles[short_label];
        rate   = known ? real'(pairs) / real'(cycles) : 0.0;
        $display("tb_top: sustained rate %s: %0d pairs in %0d cycles, %.4f per cycle, target %.3f",
                 label, pairs, cycles, rate, target);
        check(rate >= target * (1.0 - tolerance), $sformatf(
              "%s: sustained rate %s of %.4f per cycle is below %.3f less %.1f%%",
              dir,
              label,
              rate,
              target,
              100.0 * tolerance
              ));
      end else begin
        check(1'b0, {where, " not understood"});
      end
    end
    $fclose(fd);
    check(windows == rate_windows.size(), $sformatf(
          "%s: %0d rate windows in rate.txt, %0d counter clears in the run",
          dir,
          windows,
          rate_windows.size()
          ));
  endtask

  // rst_n moves between clock edges, so no edge sees it change
  task automatic apply_reset(int unsigned cycles);
    #0.3 rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #0.3;
  endtask

  task automatic release_reset();
    rst_n = 1'b1;
  endtask

  // Resets asked for by a case, between clock edges like every other
  initial begin
    forever begin
      wait (env.reset_request);
      apply_reset(env.reset_request_cycles);
      release_reset();
      env.reset_request = 1'b0;
    end
  end

  // One case from reset to its checks
  task automatic run_plain(string dir);
    czn_tb_case_pkg::czn_tb_case test_case;
    int rate_fd;
    bit reorder;
    apply_reset(RESET_CYCLES);
    env.load_case(dir, test_case);
    release_reset();

    // A rate case runs its host without random delays and its DRAM without the extra delay that
    // reorders bursts, so that the spans hold none of their jitter
    reorder = env.dram.reorder;
    rate_fd = $fopen({dir, "/rate.txt"}, "r");
    if (rate_fd != 0) begin
      $fclose(rate_fd);
      env.host.random_delays = 1'b0;
      env.dram.set_reorder(1'b0);
    end
    env.run_case(test_case);
    env.host.random_delays = 1'b1;
    env.dram.set_reorder(reorder);
    check_rates(dir);
  endtask

  // Reset with a write burst part-sent and reads outstanding, the DRAM model reset with the
  // block, then a register read and the whole case again from the first cycle after release
  task automatic run_reset_test(string dir);
    czn_tb_case_pkg::czn_tb_case test_case;
    czn_tb_case_pkg::czn_tb_case second_run;
    longint unsigned start;
    longint unsigned limit;
    int unsigned dropped_before;
    logic [31:0] id_value;
    logic [1:0] id_resp;
    bit caught;

    apply_reset(RESET_CYCLES);
    env.load_case(dir, test_case);
    release_reset();
    fork
      env.run_case(test_case);
    join_none

    // Wait for the traffic the reset needs
    @(posedge clk);
    start = cycle;
    limit = 64'(test_case.timeout);
    caught = 1'b0;
    while (cycle - start < limit && env.case_running) begin
      if (env.axi_chk.w_beat > 0 && env.axi_chk.reads_outstanding > 0) begin
        caught = 1'b1;
        break;
      end
      @(posedge clk);
    end
    check(caught, $sformatf("%s never had a write burst part-sent with reads outstanding", dir));
    if (caught) begin
      $display("tb_top: reset at cycle %0d with W beat %0d of a burst sent and %0d reads outstanding",
               cycle, env.axi_chk.w_beat, env.axi_chk.reads_outstanding);
    end

    // Stop the case where it is and reset everything
    dropped_before = env.dram.dropped_bursts;
    env.case_abort = 1'b1;
    env.host.hold_off = 1'b1;
    apply_reset(RESET_CYCLES);
    if (caught) begin
      check(env.dram.dropped_bursts > dropped_before, "the DRAM model dropped nothing at reset");
    end
    check(env.dram.reads_outstanding() == 0 && env.dram.writes_outstanding() == 0,
          "the DRAM model kept bursts through reset");
    while (env.case_running) @(posedge clk);
    env.case_abort = 1'b0;
    env.host.hold_off = 1'b0;
    if (!caught) return;

    // Fresh image and a fresh run. Both threads wait in the host for the first edge after release.
    env.host.random_delays = 1'b0;
    env.load_case(dir, second_run);
    fork
      env.host.read(16'h0000, id_value, id_resp);
      env.run_case(second_run);
      begin
        #0.2;
        release_reset();
      end
    join
    env.host.random_delays = 1'b1;
    check(id_resp === 2'b00 && id_value === 32'h435A_4E31,
          $sformatf("ID read after reset gave %h resp %0d", id_value, id_resp));
    check(first_arvalid_cycle == release_cycle + 1,
          $sformatf("first read at cycle %0d, release edge at %0d", first_arvalid_cycle,
                    release_cycle));
    if (second_run.ops.size() > 0 && (second_run.ops[0].kind == czn_tb_case_pkg::HOST_WRITE ||
                                      second_run.ops[0].kind == czn_tb_case_pkg::HOST_WRITE_RESP)) begin
      check(first_awvalid_cycle == release_cycle + 1,
            $sformatf("first write at cycle %0d, release edge at %0d", first_awvalid_cycle,
                      release_cycle));
    end
  endtask

  // One case from +case, or every case named in the list (name, then reset_test if wanted)
  task automatic run_list(string list_file);
    int fd;
    int line_number;
    string line;
    string name;
    string option;
    czn_tb_case_pkg::word_list_t words;
    int unsigned cases;
    fd = $fopen(list_file, "r");
    check(fd != 0, $sformatf("cannot open case list %s", list_file));
    if (fd == 0) return;
    cases = 0;
    line_number = 0;
    while ($fgets(line, fd) > 0) begin
      line_number++;
      if (czn_tb_case_pkg::czn_tb_case::skip_line(line)) continue;
      words = czn_tb_case_pkg::split_words(line);
      name = words[0];
      option = (words.size() > 1) ? words[1] : "";
      if (words.size() > 2 || !(option == "" || option == "reset_test")) begin
        check(1'b0, $sformatf("%s line %0d not understood: %s", list_file, line_number, line));
        continue;
      end
      $display("tb_top: case %s%s", name, (option == "reset_test") ? " with reset in traffic" : "");
      if (option == "reset_test") run_reset_test({case_root, "/", name});
      else run_plain({case_root, "/", name});
      cases++;
    end
    $fclose(fd);
    check(cases > 0, $sformatf("case list %s names no case", list_file));
  endtask

  initial begin
    string dir;
    string list_file;
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    void'($urandom(seed));
    // A falling edge, so that every asynchronous reset takes effect before the first clock
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    if (!$test$plusargs("dram_reorder=")) env.dram.set_reorder(1'b1);
    if (!$test$plusargs("dram_interleave=")) env.dram.set_interleave(1'b1);
    env.power_checks = 1'b1;
    if (!$value$plusargs("case_root=%s", case_root)) case_root = "dv/tests/cases";

    if ($value$plusargs("case=%s", dir)) begin
      if ($test$plusargs("reset_test")) run_reset_test(dir);
      else run_plain(dir);
    end else begin
      if (!$value$plusargs("cases=%s", list_file)) list_file = DEFAULT_CASE_LIST;
      run_list(list_file);
    end

    repeat (10) @(posedge clk);
    checks += env.total_checks();
    failures += env.total_failures();
    // Every failure has printed its own error already
    if (checks == 0) $error("tb_top: no checks ran");
    if (failures == 0 && checks > 0) begin
      $display("PASS %s seed=%0d checks=%0d", BENCH_NAME, seed, checks);
    end else begin
      $display("FAIL %s seed=%0d checks=%0d failures=%0d", BENCH_NAME, seed, checks, failures);
    end
    $finish;
  end

endmodule
