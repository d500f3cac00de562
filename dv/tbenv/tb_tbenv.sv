// Self-test of the bench models against each other
module tb_tbenv;
  timeunit 1ns;
  timeprecision 1ps;

  localparam int DATA_W = 256;
  localparam int ID_W = 4;
  localparam int ADDR_W = 40;
  localparam longint WATCHDOG_CYCLES = 400000;

  typedef logic [ADDR_W-1:0] addr_t;

  logic clk;
  logic rst_n;
  int unsigned seed;
  int unsigned checks;
  int unsigned failures;
  longint unsigned cycle;

  // AXI4 between the manager and the DRAM model
  logic [ID_W-1:0]     awid;
  logic [ADDR_W-1:0]   awaddr;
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
  logic [ID_W-1:0]     bid;
  logic [1:0]          bresp;
  logic                bvalid;
  logic                bready;
  logic [ID_W-1:0]     arid;
  logic [ADDR_W-1:0]   araddr;
  logic [7:0]          arlen;
  logic [2:0]          arsize;
  logic [1:0]          arburst;
  logic                arlock;
  logic [3:0]          arcache;
  logic [2:0]          arprot;
  logic [3:0]          arqos;
  logic                arvalid;
  logic                arready;
  logic [ID_W-1:0]     rid;
  logic [DATA_W-1:0]   rdata;
  logic [1:0]          rresp;
  logic                rlast;
  logic                rvalid;
  logic                rready;

  // AXI4-Lite between the host and the register stand-in
  logic [15:0] axil_awaddr;
  logic [2:0]  axil_awprot;
  logic        axil_awvalid;
  logic        axil_awready;
  logic [31:0] axil_wdata;
  logic [3:0]  axil_wstrb;
  logic        axil_wvalid;
  logic        axil_wready;
  logic [1:0]  axil_bresp;
  logic        axil_bvalid;
  logic        axil_bready;
  logic [15:0] axil_araddr;
  logic [2:0]  axil_arprot;
  logic        axil_arvalid;
  logic        axil_arready;
  logic [31:0] axil_rdata;
  logic [1:0]  axil_rresp;
  logic        axil_rvalid;
  logic        axil_rready;

  logic irq_done;
  logic irq_error;
  logic qreq_n;
  logic qaccept_n;
  logic qdeny;
  logic qactive;

  // Clock, 400 MHz
  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_tbenv: watchdog expired after %0d cycles", cycle);
  end

  czn_tbenv_axi_manager #(
    .DATA_W(DATA_W),
    .ID_W(ID_W),
    .ADDR_W(ADDR_W)
  ) manager (
    .clk(clk),
    .rst_n(rst_n),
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
    .m_axi_rready(rready)
  );

  czn_tbenv_reg_responder responder (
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
    .irq_done(irq_done),
    .irq_error(irq_error)
  );

  // The model takes more bursts than the design may issue, so the limit is raised here
  czn_tb_env #(
    .DATA_W(DATA_W),
    .BUILD_NAME("small"),
    .MAX_OUTSTANDING(64)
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

  // Q-Channel device stand-in: two-flop synchronizer, denies while busy, leaves reset stopped
  logic qreq_meta;
  logic qreq_sync;
  bit device_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qreq_meta <= 1'b0;
      qreq_sync <= 1'b0;
      qaccept_n <= 1'b0;
      qdeny <= 1'b0;
    end else begin
      qreq_meta <= qreq_n;
      qreq_sync <= qreq_meta;
      if (!qreq_sync && qaccept_n && !qdeny) begin
        if (device_busy) qdeny <= 1'b1;
        else qaccept_n <= 1'b0;
      end
      if (qreq_sync && qdeny) qdeny <= 1'b0;
      if (qreq_sync && !qaccept_n) qaccept_n <= 1'b1;
    end
  end

  assign qactive = device_busy;

  // Descriptor stand-in: ring 0 finishes one descriptor every few cycles and writes its record
  int unsigned completion_wait;
  bit device_enabled;

  always @(posedge clk) begin
    logic [39:0] slot;
    logic [63:0] record;
    if (rst_n && device_enabled && responder.cq_tail[0] != responder.ring_regs[0][4][15:0]) begin
      if (completion_wait == 0) begin
        record = {16'd0, responder.cq_tail[0], 8'd0, 8'd0, responder.cq_tail[0]};
        slot = responder.complete_one();
        for (int b = 0; b < 8; b++) env.dram.write_byte(slot + 40'(b), record[8*b+:8]);
        completion_wait = $urandom_range(30, 5);
      end else begin
        completion_wait--;
      end
    end
  end

  // Checks
  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      failures++;
      $error("tb_tbenv: %s", what);
    end
  endfunction

  task automatic wait_axi_idle(int unsigned timeout);
    int unsigned waited;
    waited = 0;
    while (!manager.idle()) begin
      @(posedge clk);
      waited++;
      if (waited > timeout) begin
        failures++;
        $error("tb_tbenv: AXI traffic still open after %0d cycles", timeout);
        return;
      end
    end
  endtask

  // Bursts in 1 KiB slots, so no two overlap and none crosses 4 KiB
  function automatic addr_t slot_addr(addr_t base, int unsigned slot, bit unaligned);
    return base + addr_t'(slot) * 1024 + (unaligned ? addr_t'($urandom_range(DATA_W / 8 - 1)) : 0);
  endfunction

  task automatic random_traffic(addr_t base, int unsigned bursts, int unsigned ids,
                                bit with_writes, bit with_reads);
    for (int unsigned slot = 0; slot < bursts; slot++) begin
      logic [ID_W-1:0] id;
      logic [7:0] len;
      id = ID_W'($urandom_range(ids - 1));
      len = 8'($urandom_range(15));
      if (with_writes) manager.write(id, slot_addr(base, slot, $urandom_range(3) == 0), len,
                                     1'($urandom_range(1)));
      if (with_reads) manager.read(id, slot_addr(base, slot, $urandom_range(3) == 0), len);
    end
  endtask

  // Every byte of the manager's image matches the model's memory
  task automatic compare_image();
    int unsigned mismatches;
    mismatches = 0;
    foreach (manager.image[addr]) begin
      if (env.dram.read_byte(addr) !== manager.image[addr]) mismatches++;
    end
    check(mismatches == 0, $sformatf("%0d bytes of the DRAM model differ from the image",
                                     mismatches));
  endtask

  // Many bursts outstanding, in order
  task automatic test_outstanding();
    env.dram.set_latency(80, 80);
    env.dram.set_backpressure(0);
    env.dram.set_reorder(1'b0);
    manager.valid_delay_pct = 0;
    manager.ready_delay_pct = 0;
    random_traffic(40'h00_0010_0000, 40, 4, 1'b1, 1'b0);
    wait_axi_idle(20000);
    random_traffic(40'h00_0010_0000, 40, 4, 1'b0, 1'b1);
    wait_axi_idle(20000);
    check(manager.min_read_latency == 80,
          $sformatf("first R beat %0d cycles after AR, set to 80", manager.min_read_latency));
    check(manager.min_write_latency >= 80,
          $sformatf("B %0d cycles after AW, set to 80", manager.min_write_latency));
    check(env.dram.peak_writes_outstanding >= 32,
          $sformatf("peak writes outstanding %0d", env.dram.peak_writes_outstanding));
    check(env.dram.peak_reads_outstanding >= 32,
          $sformatf("peak reads outstanding %0d", env.dram.peak_reads_outstanding));
    check(manager.overtakes == 0, "a response overtook an older ID with reordering off");
    compare_image();
  endtask

  // Reordering between IDs under backpressure on every channel
  task automatic test_reorder();
    env.dram.set_latency(30, 20);
    env.dram.set_backpressure(30);
    env.dram.set_reorder(1'b1);
    manager.valid_delay_pct = 20;
    manager.ready_delay_pct = 30;
    manager.overtakes = 0;
    for (int round = 0; round < 4; round++) begin
      random_traffic(40'h00_0020_0000 + addr_t'(round) * 40'h10_0000, 48, 8, 1'b1, 1'b0);
      wait_axi_idle(40000);
      random_traffic(40'h00_0020_0000 + addr_t'(round) * 40'h10_0000, 48, 8, 1'b0, 1'b1);
      wait_axi_idle(40000);
    end
    check(manager.overtakes > 0, "no response overtook an older one of another ID");
    check(manager.aw_stalls > 0 && manager.w_stalls > 0 && manager.ar_stalls > 0 &&
          manager.r_gaps > 0,
          $sformatf("backpressure not seen: AW %0d, W %0d, AR %0d stalls, %0d R gaps",
                    manager.aw_stalls, manager.w_stalls, manager.ar_stalls, manager.r_gaps));
    check(env.dram.reordered_responses > 0, "the DRAM model reordered nothing");
    compare_image();
  endtask

  // Error ranges by direction
  task automatic test_faults();
    addr_t base;
    int unsigned errors_before;
    base = 40'h00_0100_0000;
    env.dram.set_latency(10, 10);
    env.dram.set_backpressure(20);
    env.dram.set_reorder(1'b1);

    // Known contents first
    random_traffic(base, 16, 4, 1'b1, 1'b0);
    wait_axi_idle(20000);

    env.dram.add_fault(base + 40'h0400, base + 40'h07FF, 2'b10, "RW");
    manager.add_fault(base + 40'h0400, base + 40'h07FF, 2'b10, "RW");
    env.dram.add_fault(base + 40'h0800, base + 40'h081F, 2'b11, "R");
    manager.add_fault(base + 40'h0800, base + 40'h081F, 2'b11, "R");
    env.dram.add_fault(base + 40'h0C00, base + 40'h0FFF, 2'b11, "W");
    manager.add_fault(base + 40'h0C00, base + 40'h0FFF, 2'b11, "W");
    env.dram.add_fault(base + 40'h1000, base + 40'h13FF, 2'b10, "W");
    manager.add_fault(base + 40'h1000, base + 40'h13FF, 2'b10, "W");

    errors_before = manager.error_responses;
    random_traffic(base, 16, 4, 1'b1, 1'b0);
    wait_axi_idle(20000);
    random_traffic(base, 16, 4, 1'b0, 1'b1);
    wait_axi_idle(20000);
    check(manager.error_responses - errors_before >= 5,
          $sformatf("only %0d error responses", manager.error_responses - errors_before));
    compare_image();

    env.dram.clear_faults();
    manager.clear_faults();
  endtask

  // Reset with bursts part-sent, then traffic from the first cycle after release
  task automatic test_reset_in_traffic();
    int unsigned dropped_before;
    env.dram.set_latency(40, 40);
    env.dram.set_backpressure(10);
    env.dram.set_reorder(1'b1);
    dropped_before = env.dram.dropped_bursts;
    random_traffic(40'h00_0200_0000, 24, 4, 1'b1, 1'b0);
    random_traffic(40'h00_0010_0000, 24, 4, 1'b0, 1'b1);
    repeat (60) @(posedge clk);
    check(env.dram.reads_outstanding() + env.dram.writes_outstanding() > 0, "no traffic open at reset");
    #0.3 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    check(env.dram.reads_outstanding() == 0 && env.dram.writes_outstanding() == 0,
          "the DRAM model kept bursts through reset");
    check(env.dram.dropped_bursts > dropped_before, "the DRAM model dropped no burst");
    #0.3 rst_n = 1'b1;
    random_traffic(40'h00_0300_0000, 24, 4, 1'b1, 1'b0);
    wait_axi_idle(20000);
    random_traffic(40'h00_0300_0000, 24, 4, 1'b0, 1'b1);
    wait_axi_idle(20000);
  endtask

  // Register writes and reads with random channel order, from two threads at once
  task automatic test_host();
    logic [31:0] values[4][10];
    logic [31:0] data;
    logic [1:0] resp;
    bit ok;
    env.host.read(16'h0000, data, resp);
    check(resp == 2'b00 && data == 32'h435A_4E31, $sformatf("ID read %h resp %0d", data, resp));
    env.host.write(16'h0000, 32'h1234_5678, 2'b10);
    env.host.write(16'h0800, 32'h1, 2'b10);
    env.host.write_strobe(16'h0100, 32'hFFFF_FFFF, 4'b0111, resp, ok);
    check(ok && resp == 2'b10, $sformatf("partial-strobe write answered %0d", resp));
    env.host.read(16'h0800, data, resp);
    check(resp == 2'b10, $sformatf("unmapped read answered %0d", resp));

    fork
      begin
        for (int ring = 0; ring < 4; ring++) begin
          for (int index = 0; index < 10; index++) begin
            values[ring][index] = $urandom;
            if (index == 3 || index == 8) continue;
            env.host.write(16'h0100 + 16'(ring * 64 + index * 4), values[ring][index], 2'b00);
          end
        end
      end
      begin
        for (int i = 0; i < 40; i++) begin
          logic [31:0] id_value;
          logic [1:0] id_resp;
          env.host.read(16'h0000, id_value, id_resp);
          check(id_resp == 2'b00 && id_value == 32'h435A_4E31, "ID read during writes");
        end
      end
    join

    for (int ring = 0; ring < 4; ring++) begin
      for (int index = 0; index < 10; index++) begin
        if (index == 3 || index == 8) continue;
        env.host.read(16'h0100 + 16'(ring * 64 + index * 4), data, resp);
        check(resp == 2'b00 && data == values[ring][index],
              $sformatf("ring %0d register %0d read %h, wrote %h", ring, index, data,
                        values[ring][index]));
      end
    end
  endtask

  // Stop accepted, run again, stop denied while busy, with both ways of timing the request
  task automatic test_qchannel();
    bit accepted;
    bit ok;
    for (int mode = 0; mode < 2; mode++) begin
      env.qch.use_own_clock = (mode == 1);
      device_busy = 1'b0;
      env.qch.request_stop(200, accepted, ok);
      check(ok && accepted, $sformatf("idle device did not accept (mode %0d)", mode));
      check(qaccept_n == 1'b0 && qreq_n == 1'b0, "not in Q_STOPPED after accept");
      env.qch.request_run(200, ok);
      check(ok && qaccept_n == 1'b1, "device did not leave Q_STOPPED");
      device_busy = 1'b1;
      env.qch.request_stop(200, accepted, ok);
      check(ok && !accepted, $sformatf("busy device did not deny (mode %0d)", mode));
      check(qdeny == 1'b0 && qreq_n == 1'b1, "not back in Q_RUN after a denial");
      device_busy = 1'b0;
    end
    check(env.qch.accepts == 2 && env.qch.denials == 2,
          $sformatf("%0d accepts and %0d denials", env.qch.accepts, env.qch.denials));
  endtask

  // The hand-written case, then the same checks on spoiled copies, which must fail
  task automatic test_case_player();
    czn_tb_case_pkg::czn_tb_case test_case;
    czn_tb_case_pkg::czn_tb_case spoiled;
    czn_tb_case_pkg::record_t record;
    string dir;
    int unsigned problems;
    int unsigned hex_checks;
    int unsigned mismatches;
    logic [7:0] saved;
    if (!$value$plusargs("case=%s", dir)) dir = "dv/tests/cases/tbenv_smoke";

    // Record counts start at reset
    #0.3 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.3 rst_n = 1'b1;
    device_enabled = 1'b1;
    env.irq.clear();
    env.load_case(dir, test_case);
    check(test_case.ops.size() > 0 && test_case.records.size() > 0 && test_case.faults.size() > 0,
          "case files read empty");
    env.run_case(test_case);
    check(env.irq.done_rise_cycles.size() == 1 && env.irq.done_fall_cycles.size() == 1,
          $sformatf("irq_done rose %0d and fell %0d times", env.irq.done_rise_cycles.size(),
                    env.irq.done_fall_cycles.size()));
    check(env.irq.error_rise_cycles.size() == 0, "irq_error rose");

    // One record dropped and one altered: two unexpected in memory, one missing
    spoiled = new(dir);
    spoiled.records = test_case.records;
    spoiled.faults = test_case.faults;
    void'(spoiled.records.pop_back());
    record = spoiled.records[0];
    record.status = 8'h01;
    spoiled.records[0] = record;
    env.check_records(spoiled, 1'b1, problems);
    check(problems == 3, $sformatf("spoiled records gave %0d problems, expected 3", problems));

    // Without its error range the lost slot reads as an extra record
    spoiled.records = test_case.records;
    spoiled.faults.delete();
    env.check_records(spoiled, 1'b1, problems);
    check(problems == 1, $sformatf("lost record slot gave %0d problems, expected 1", problems));

    // One flipped byte of the image
    saved = env.dram.read_byte(40'h00_0000_1003);
    env.dram.write_byte(40'h00_0000_1003, ~saved);
    env.dram.check_hex({dir, "/expect.hex"}, hex_checks, mismatches, 1'b1);
    check(mismatches == 1, $sformatf("flipped byte gave %0d mismatches", mismatches));
    env.dram.write_byte(40'h00_0000_1003, saved);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    void'($urandom(seed));
    // A falling edge, so that every asynchronous reset takes effect before the first clock
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    test_outstanding();
    test_reorder();
    test_faults();
    test_reset_in_traffic();
    test_host();
    test_qchannel();
    test_case_player();

    repeat (10) @(posedge clk);
    $display("tb_tbenv: DRAM model saw %0d AW, %0d AR, %0d B, %0d R bursts, %0d errors, %0d reordered, %0d dropped, peak %0d/%0d outstanding, %0d cycles",
             env.dram.aw_bursts, env.dram.ar_bursts, env.dram.b_responses, env.dram.r_bursts,
             env.dram.error_responses, env.dram.reordered_responses, env.dram.dropped_bursts,
             env.dram.peak_reads_outstanding, env.dram.peak_writes_outstanding, cycle);
    check(manager.errors == 0, $sformatf("%0d manager errors", manager.errors));
    checks += manager.checks + env.total_checks();
    failures += env.total_failures();
    if (failures == 0 && checks > 0) begin
      $display("PASS tbenv seed=%0d checks=%0d", seed, checks);
    end else begin
      $error("FAIL tbenv seed=%0d checks=%0d failures=%0d", seed, checks, failures);
    end
    $finish;
  end

endmodule
