// Directed and random tests, included in tb_cmd

task automatic poll_reg(logic [15:0] addr, logic [31:0] mask, logic [31:0] value, string what,
                        input int unsigned limit = 400);
  logic [31:0] data;
  int unsigned tries;
  tries = 0;
  read_reg(addr, data);
  while (((data & mask) != value) && tries < limit) begin
    ticks(2);
    read_reg(addr, data);
    tries++;
  end
  check((data & mask) == value, $sformatf(
        "%s: 0x%04h reads 0x%08h, waiting for 0x%08h", what, addr, data, value));
endtask

task automatic resume(int unsigned ring, int unsigned count, logic [1:0] expected, string what);
  write_expect(reg_ring(ring, R_CTRL), (count << 8) | 32'h2, expected, what);
endtask

task automatic test_registers();
  logic [31:0] data;
  logic [1:0] resp;
  int unsigned first;
  $display("test_registers");
  reset_all();
  read_expect(REG_ID, 32'h435A_4E31, "ID");
  read_expect(REG_VERSION, 32'h0001_0000, "VERSION");
  read_expect(REG_BUILD, {8'd16, 8'd4, 8'd16, 8'd4}, "BUILD of the small build");
  read_expect(REG_PWR_STATUS, 32'(pwr_cmd_status), "PWR_STATUS follows the power unit");
  axil_read(16'h004C, data, resp);
  check(resp == AXI_RESP_SLVERR && data == 0, "unmapped read answers SLVERR");
  axil_read(16'h0102, data, resp);
  check(resp == AXI_RESP_SLVERR, "misaligned read answers SLVERR");
  write_expect(REG_ID, 32'h1, AXI_RESP_SLVERR, "write to ID");
  write_expect(REG_IRQ_ENABLE, 32'hFF, AXI_RESP_SLVERR, "partial strobe", 4'h7);
  read_expect(REG_IRQ_ENABLE, 32'h0, "refused write has no effect");
  write_ok(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
  read_expect(REG_IRQ_ENABLE, 32'hFF, "IRQ_ENABLE keeps eight bits");
  read_expect(REG_PERF_CTRL, 32'h0, "write-only PERF_CTRL reads 0");
  read_expect(reg_ring(0, R_CTRL), 32'h0, "write-only RING_CTRL reads 0");
  write_expect(reg_ring(0, R_HEAD), 32'h1, AXI_RESP_SLVERR, "RING_HEAD is read-only");
  write_expect(reg_ring(0, R_CQ_TAIL), 32'h1, AXI_RESP_SLVERR, "CQ_TAIL is read-only");
  write_expect(reg_ring(0, R_SIZE), 32'd16, AXI_RESP_SLVERR, "RING_SIZE above 15");
  write_expect(reg_ring(0, R_CTRL), 32'h3, AXI_RESP_SLVERR, "two actions in one write");
  write_expect(reg_ring(0, R_CTRL), 32'h2, AXI_RESP_SLVERR, "resume of a running ring");
  write_expect(reg_ring(0, R_CTRL), 32'h4, AXI_RESP_SLVERR, "abort of a running ring");
  write_expect(reg_ring(0, 'h30), 32'h0, AXI_RESP_SLVERR, "unmapped ring offset");
  write_expect(reg_ring(0, R_CTRL), 32'h0, AXI_RESP_OKAY, "no action");

  // Ring registers
  ring_setup(1, 4);
  write_ok(reg_ring(1, R_BASE_LO), 32'h1234_567F);
  read_expect(reg_ring(1, R_BASE_LO), 32'h1234_5640, "RING_BASE_LO drops bits 5:0");
  write_ok(reg_ring(1, R_CQ_BASE_LO), 32'h1234_567F);
  read_expect(reg_ring(1, R_CQ_BASE_LO), 32'h1234_5678, "CQ_BASE_LO drops bits 2:0");
  read_expect(reg_ring(1, R_BASE_HI), 32'(ring_base[1][39:32]), "RING_BASE_HI");
  read_expect(reg_ring(1, R_SIZE), 32'd4, "RING_SIZE");
  write_expect(reg_ring(1, R_TAIL), 32'd17, AXI_RESP_SLVERR, "tail past the ring size");
  read_expect(reg_ring(1, R_TAIL), 32'd0, "refused tail has no effect");
  write_expect(reg_ring(1, R_CQ_HEAD), 32'd1, AXI_RESP_SLVERR, "CQ_HEAD past CQ_TAIL");
  read_expect(reg_ring(1, R_CQ_HEAD), 32'd0, "CQ_HEAD");
  read_expect(reg_ring(1, R_CQ_BASE_HI), 32'(ring_cq_base[1][39:32]), "CQ_BASE_HI");
  axil_read(reg_ring(1, 'h34), data, resp);
  check(resp == AXI_RESP_SLVERR, "unmapped ring offset read answers SLVERR");
  ring_status_expect(1, 0, 0, 1, 0);

  // Engine busy inputs and protection bits
  engine_cmd_busy = 5'b10110;
  s_axil_awprot   = 3'b111;
  s_axil_arprot   = 3'b111;
  read_reg(REG_STATUS, data);
  check(data[12:8] == 5'b10110 && !data[16], "STATUS shows engine busy and not idle");
  engine_cmd_busy = '0;
  s_axil_awprot   = '0;
  s_axil_arprot   = '0;

  // Semaphore deltas at the range limits
  sem_write(3, 5, AXI_RESP_OKAY, "sem +5");
  sem_expect(3, 5, "sem after +5");
  sem_write(3, -6, AXI_RESP_SLVERR, "sem below zero");
  sem_write(3, 251, AXI_RESP_SLVERR, "sem above 255");
  sem_expect(3, 5, "refused deltas leave the count");
  sem_write(3, 250, AXI_RESP_OKAY, "sem to 255");
  sem_expect(3, 255, "sem at 255");
  sem_write(3, 32'h0001_0000, AXI_RESP_SLVERR, "large positive delta");
  sem_write(3, 32'h8000_0000, AXI_RESP_SLVERR, "large negative delta");
  sem_write(3, -255, AXI_RESP_OKAY, "sem back to 0");
  sem_expect(3, 0, "sem at 0");
  sem_write(3, -1, AXI_RESP_SLVERR, "sem at 0 minus 1");
  write_expect(reg_sem(3) + 16'h2, 32'd1, AXI_RESP_SLVERR, "misaligned semaphore write");
  sem_expect(3, 0, "misaligned semaphore write has no effect");
  sem_write(15, 255, AXI_RESP_OKAY, "last semaphore to 255");
  sem_expect(15, 255, "last semaphore");

  // Performance counters
  write_ok(REG_PERF_CTRL, 32'h1);
  opf_cmd_macs = 16'd7;
  opf_cmd_busy = 1'b1;
  ticks(37);
  opf_cmd_busy = 1'b0;
  opf_cmd_macs = 16'd0;
  read_expect(REG_PERF_BUSY_LO, 32'd37, "busy cycles after clear");
  read_expect(REG_PERF_MACS_LO, 32'd259, "MACs after clear");
  read_expect(REG_PERF_MACS_HI, 32'd0, "MACs high word latched");
  read_expect(REG_PERF_BUSY_HI, 32'd0, "busy high word latched");
  read_reg(REG_PERF_CYCLES_LO, data);
  first = data;
  read_expect(REG_PERF_CYCLES_HI, 32'd0, "cycles high word");
  read_reg(REG_PERF_CYCLES_LO, data);
  check(data > first && data - first < 40, "cycle counter advances");
endtask

task automatic test_basic();
  logic [31:0] data;
  $display("test_basic");
  reset_all();
  ring_setup(0, 3);
  write_ok(REG_IRQ_ENABLE, 32'hFF);
  ticks(4);
  @(negedge clk);
  check(cmd_pwr_idle && !cmd_pwr_active, "idle before any work");
  tick();
  for (int i = 0; i < 5; i++) begin
    void'(post_desc(0, job(4'(OP_LOAD + i), $urandom_range(20, 1), STATUS_OK, 1'(i == 4))));
  end
  doorbell(0);
  @(negedge clk);
  check(!cmd_pwr_idle, "doorbell makes the unit busy before its write response is taken");
  tick();
  wait_records(5);
  poll_reg(reg_ring(0, R_CQ_TAIL), 32'hFFFF, 32'd5, "CQ_TAIL after five records");
  read_expect(reg_ring(0, R_HEAD), 32'd5, "RING_HEAD after five");
  for (int i = 0; i < 5; i++) status_expect(0, i, STATUS_OK);
  poll_reg(REG_IRQ_STATUS, 32'hFF, 32'h01, "done interrupt of ring 0");
  check(irq_done && !irq_error, "irq_done pin follows the enabled status");
  write_ok(REG_IRQ_STATUS, 32'h1);
  read_expect(REG_IRQ_STATUS, 32'h0, "done status cleared");
  check(!irq_done, "irq_done drops after the clear");
  ring_status_expect(0, 0, 0, 1, 0);
  ticks(3);
  @(negedge clk);
  check(cmd_pwr_idle, "idle after the work");
  tick();
  read_reg(REG_STATUS, data);
  check(data[16] && data[7:0] == 0, "STATUS idle and no ring busy");
  // A record address must follow CQ_BASE after the queue wraps
  consume_all(0);
  for (int i = 0; i < 8; i++) void'(post_desc(0, job(OP_SYNC, 0)));
  doorbell(0);
  wait_records(13);
  consume_all(0);
  void'(post_desc(0, job(OP_SYNC, 0)));
  doorbell(0);
  wait_records(14);
  all_records_check();
endtask

// Host delta in the cycle of a dispatch: sem 1, a waiter of 1, delta -1
task automatic test_sem_dispatch_race();
  int unsigned accepted;
  int unsigned refused;
  $display("test_sem_dispatch_race");
  accepted = 0;
  refused  = 0;
  for (int offset = 0; offset < 10; offset++) begin
    logic [ 1:0] resp;
    logic [31:0] head;
    reset_all();
    host_gap_max = 0;
    engine_ready_pct = 100;
    ring_setup(0, 3);
    sem_write(1, 1, AXI_RESP_OKAY, "sem 1 to 1");
    engine_hold[ENGINE_LOAD] = 1;
    void'(post_desc(0, job(OP_LOAD, 2)));
    void'(post_desc(0, job(OP_LOAD, 2)));
    void'(post_desc(0, job(OP_LOAD, 2, STATUS_OK, 0, sem_use(1, 1))));
    doorbell(0);
    ticks(40);
    fork
      begin
        ticks(3);
        engine_hold[ENGINE_LOAD] = 0;
      end
      begin
        ticks(offset);
        axil_write(reg_sem(1), -32'sd1, resp);
      end
    join
    ticks(30);
    read_reg(reg_ring(0, R_HEAD), head);
    check(resp == AXI_RESP_OKAY ? head == 2 : head == 3, $sformatf(
          "offset %0d: delta resp %0d but head %0d", offset, resp, head));
    sem_expect(1, 0, "semaphore never below zero");
    if (resp == AXI_RESP_OKAY) begin
      accepted++;
      sem_write(1, 1, AXI_RESP_OKAY, "release the waiter");
    end else begin
      refused++;
    end
    wait_records(3);
    sem_expect(1, 0, "semaphore after the waiter");
  end
  check(accepted > 0 && refused > 0, $sformatf(
        "sweep crosses the dispatch (%0d accepted, %0d refused)", accepted, refused));
  host_gap_max = 2;
  engine_ready_pct = 80;
endtask

// Host delta in the cycle of a completion: sem 254, a signal of 1, delta +1
task automatic test_sem_completion_race();
  int unsigned accepted;
  int unsigned refused;
  $display("test_sem_completion_race");
  accepted = 0;
  refused  = 0;
  for (int offset = 0; offset < 10; offset++) begin
    logic [1:0] resp;
    int k;
    reset_all();
    host_gap_max = 0;
    ring_setup(0, 3);
    sem_write(2, 254, AXI_RESP_OKAY, "sem 2 to 254");
    engine_done_hold[ENGINE_GEMM] = 1;
    void'(post_desc(0, job(OP_GEMM, 1, STATUS_OK, 1, '0, '0, sem_use(2, 1))));
    allow(0, 0, STATUS_SEM_OVERFLOW);
    doorbell(0);
    ticks(40);
    fork
      begin
        ticks(4);
        engine_done_hold[ENGINE_GEMM] = 0;
      end
      begin
        ticks(offset);
        axil_write(reg_sem(2), 32'd1, resp);
      end
    join
    wait_records(1);
    k = key(0, 0);
    check((resp == AXI_RESP_OKAY) == (got_status[k] == int'(STATUS_SEM_OVERFLOW)), $sformatf(
          "offset %0d: delta resp %0d with completion status 0x%02h", offset, resp, got_status[k]));
    sem_expect(2, 255, "semaphore saturates at 255 without wrapping");
    if (resp == AXI_RESP_OKAY) begin
      accepted++;
      ring_status_expect(0, 1, 0, 1, 1);
      read_expect(reg_ring(0, R_ERROR), {8'h0, 8'(STATUS_SEM_OVERFLOW), 16'h0},
                  "RING_ERROR of the overflow");
    end else begin
      refused++;
    end
  end
  check(accepted > 0 && refused > 0, $sformatf(
        "sweep crosses the completion (%0d accepted, %0d refused)", accepted, refused));
  host_gap_max = 2;
endtask

// Host delta in the cycle of a completion at 0 and of a dispatch at 255. The combined
// result decides: the delta is taken when old + hardware + delta stays within 0 to 255.
task automatic test_sem_race_limits();
  int unsigned accepted[2];
  int unsigned refused[2];
  $display("test_sem_race_limits");
  accepted = '{0, 0};
  refused  = '{0, 0};
  for (int offset = 0; offset < 10; offset++) begin
    logic [ 1:0] resp;
    logic [31:0] head;

    // Sem 4 at 0, a completion signals 1, the host takes 1
    reset_all();
    host_gap_max = 0;
    ring_setup(0, 3);
    engine_done_hold[ENGINE_GEMM] = 1;
    void'(post_desc(0, job(OP_GEMM, 1, STATUS_OK, 1, '0, '0, sem_use(4, 1))));
    doorbell(0);
    ticks(40);
    fork
      begin
        ticks(4);
        engine_done_hold[ENGINE_GEMM] = 0;
      end
      begin
        ticks(offset);
        axil_write(reg_sem(4), -32'sd1, resp);
      end
    join
    wait_records(1);
    status_expect(0, 0, STATUS_OK);
    sem_expect(4, (resp == AXI_RESP_OKAY) ? 0 : 1, $sformatf(
               "offset %0d: sem 4 after delta resp %0d at 0", offset, resp));
    if (resp == AXI_RESP_OKAY) accepted[0]++;
    else refused[0]++;

    // Sem 5 at 255, a dispatch waits 1, the host adds 1
    reset_all();
    host_gap_max = 0;
    engine_ready_pct = 100;
    ring_setup(0, 3);
    sem_write(5, 255, AXI_RESP_OKAY, "sem 5 to 255");
    engine_hold[ENGINE_LOAD] = 1;
    void'(post_desc(0, job(OP_LOAD, 2)));
    void'(post_desc(0, job(OP_LOAD, 2)));
    void'(post_desc(0, job(OP_LOAD, 2, STATUS_OK, 0, sem_use(5, 1))));
    doorbell(0);
    ticks(40);
    fork
      begin
        ticks(3);
        engine_hold[ENGINE_LOAD] = 0;
      end
      begin
        ticks(offset);
        axil_write(reg_sem(5), 32'd1, resp);
      end
    join
    wait_records(3);
    read_reg(reg_ring(0, R_HEAD), head);
    check(head == 3, $sformatf("offset %0d: waiter at 255 not dispatched, head %0d", offset, head));
    sem_expect(5, (resp == AXI_RESP_OKAY) ? 255 : 254, $sformatf(
               "offset %0d: sem 5 after delta resp %0d at 255", offset, resp));
    if (resp == AXI_RESP_OKAY) accepted[1]++;
    else refused[1]++;
    all_records_check();
  end
  check(accepted[0] > 0 && refused[0] > 0, $sformatf(
        "sweep at 0 crosses the completion (%0d accepted, %0d refused)", accepted[0], refused[0]));
  check(accepted[1] > 0 && refused[1] > 0, $sformatf(
        "sweep at 255 crosses the dispatch (%0d accepted, %0d refused)", accepted[1], refused[1]));
  host_gap_max = 2;
  engine_ready_pct = 80;
endtask

task automatic test_sem_edges();
  $display("test_sem_edges");
  reset_all();
  ring_setup(0, 3);
  // A zero-count wait at 0 and a zero-count signal at 255 are no-ops
  sem_write(6, 255, AXI_RESP_OKAY, "sem 6 to 255");
  void'(post_desc(0, job(OP_STORE, 3, STATUS_OK, 0, sem_use(0, 0), '0, sem_use(6, 0))));
  doorbell(0);
  wait_records(1);
  status_expect(0, 0, STATUS_OK);
  sem_expect(6, 255, "zero signal at 255");
  sem_expect(0, 0, "zero wait at 0");

  // A wait of 255 against 254 holds until the host adds one
  sem_write(7, 254, AXI_RESP_OKAY, "sem 7 to 254");
  void'(post_desc(0, job(OP_QUANT, 3, STATUS_OK, 0, sem_use(7, 255))));
  doorbell(0);
  ticks(50);
  check(seen_records == 1, "wait of 255 holds at 254");
  sem_write(7, 1, AXI_RESP_OKAY, "sem 7 to 255");
  wait_records(2);
  sem_expect(7, 0, "255 consumed");

  // An overflow applies neither signal
  void'(post_desc(
      0,
      job(
          OP_VECTOR, 3, STATUS_OK, 0, '0, '0, sem_use(8, 1), sem_use(6, 1)
      ),
      int'(STATUS_SEM_OVERFLOW)
  ));
  doorbell(0);
  wait_records(3);
  status_expect(0, 2, STATUS_SEM_OVERFLOW);
  sem_expect(8, 0, "no signal applied on overflow");
  sem_expect(6, 255, "overflowing semaphore unchanged");
  ring_status_expect(0, 1, 0, 1, 1);
  read_expect(reg_ring(0, R_ERROR), {8'h0, 8'(STATUS_SEM_OVERFLOW), 16'd2}, "RING_ERROR");

  // Waits at 1 on two semaphores both consumed by one dispatch
  resume(0, 1, AXI_RESP_OKAY, "resume after overflow");
  sem_write(9, 1, AXI_RESP_OKAY, "sem 9 to 1");
  sem_write(10, 1, AXI_RESP_OKAY, "sem 10 to 1");
  void'(post_desc(0, job(OP_LOAD, 3, STATUS_OK, 0, sem_use(9, 1), sem_use(10, 1))));
  void'(post_desc(0, job(OP_LOAD, 3, STATUS_OK, 0, sem_use(9, 1))));
  doorbell(0);
  wait_records(4);
  ticks(40);
  check(seen_records == 4, "second waiter at 0 holds");
  sem_expect(9, 0, "sem 9 consumed");
  sem_expect(10, 0, "sem 10 consumed");
  sem_write(9, 1, AXI_RESP_OKAY, "release");
  wait_records(5);
  all_records_check();
endtask

// A semaphore write with a partial strobe or at a byte offset is refused and changes nothing,
// not even a waiter that a whole write of the same delta would release
task automatic test_sem_strobes();
  logic [31:0] data;
  logic [1:0] resp;
  $display("test_sem_strobes");
  reset_all();
  ring_setup(0, 3);
  sem_write(4, 1, AXI_RESP_OKAY, "sem 4 to 1");
  for (int strobe = 0; strobe < 15; strobe++) begin
    write_expect(reg_sem(4), 32'd1, AXI_RESP_SLVERR, $sformatf(
                 "sem +1 with strobe %04b", strobe), 4'(strobe));
    write_expect(reg_sem(4), -32'sd1, AXI_RESP_SLVERR, $sformatf(
                 "sem -1 with strobe %04b", strobe), 4'(strobe));
  end
  sem_expect(4, 1, "partial strobes leave the count");

  for (int offset = 1; offset < 4; offset++) begin
    write_expect(reg_sem(4) + 16'(offset), 32'd1, AXI_RESP_SLVERR, $sformatf(
                 "sem +1 at byte offset %0d", offset));
    write_expect(reg_sem(4) + 16'(offset), 32'd1 << (8 * offset), AXI_RESP_SLVERR, $sformatf(
                 "sem +1 in its own byte lane at offset %0d", offset), 4'(1 << offset));
    write_expect(reg_sem(15) + 16'(offset), 32'd1, AXI_RESP_SLVERR, $sformatf(
                 "last sem +1 at byte offset %0d", offset));
    axil_read(reg_sem(4) + 16'(offset), data, resp);
    check(resp == AXI_RESP_SLVERR, $sformatf("sem read at byte offset %0d answers SLVERR", offset));
  end
  sem_expect(4, 1, "byte offsets leave the count");
  sem_expect(15, 0, "byte offsets leave the last semaphore");
  sem_expect(5, 0, "byte offsets above sem 4 reach no other semaphore");

  // A waiter on sem 5 stays held through every refused form of +1
  void'(post_desc(0, job(OP_LOAD, 3, STATUS_OK, 0, sem_use(5, 1))));
  doorbell(0);
  ticks(30);
  write_expect(reg_sem(5), 32'd1, AXI_RESP_SLVERR, "low byte alone", 4'b0001);
  write_expect(reg_sem(5), 32'd1, AXI_RESP_SLVERR, "low half alone", 4'b0011);
  write_expect(reg_sem(5), 32'd1, AXI_RESP_SLVERR, "top three bytes", 4'b1110);
  write_expect(reg_sem(5) + 16'd1, 32'h100, AXI_RESP_SLVERR, "sem 5 at offset 1", 4'b0010);
  write_expect(reg_sem(5) + 16'd2, 32'h0001_0000, AXI_RESP_SLVERR, "sem 5 at offset 2");
  ticks(30);
  check(seen_records == 0 && !start_cycle.exists(key(0, 0)),
        "waiter held through refused semaphore writes");
  sem_expect(5, 0, "refused writes leave sem 5");
  sem_write(5, 1, AXI_RESP_OKAY, "whole write releases the waiter");
  wait_records(1);
  sem_expect(5, 0, "waiter consumed sem 5");
  all_records_check();
endtask

// A whole semaphore write is checked a cycle after the port performs it and answered a cycle
// later than any other register, while a refused partial write is answered at once. The port
// stays busy for the power controller until each response is taken.
task automatic test_sem_write_timing();
  logic [15:0] addr[3];
  logic [31:0] data[3];
  logic [3:0] strobe[3];
  logic [1:0] expected[3];
  int latency[3];
  $display("test_sem_write_timing");
  reset_all();
  addr = '{REG_IRQ_ENABLE, reg_sem(3), reg_sem(3)};
  data = '{32'h0, 32'd5, 32'd1};
  strobe = '{4'hF, 4'hF, 4'h1};
  expected = '{AXI_RESP_OKAY, AXI_RESP_OKAY, AXI_RESP_SLVERR};
  for (int i = 0; i < 3; i++) begin
    s_axil_awaddr  = addr[i];
    s_axil_wdata   = data[i];
    s_axil_wstrb   = strobe[i];
    s_axil_awvalid = 1'b1;
    s_axil_wvalid  = 1'b1;
    s_axil_bready  = 1'b1;
    @(negedge clk);
    check(s_axil_awready && s_axil_wready, $sformatf("write %0d: address and data taken", i));
    tick();
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    latency[i] = 0;
    @(negedge clk);
    while (!s_axil_bvalid && latency[i] < 10) begin
      check(cmd_pwr_axil_busy, $sformatf("write %0d: port busy until its response", i));
      latency[i]++;
      @(negedge clk);
    end
    check(s_axil_bvalid && (s_axil_bresp == expected[i]), $sformatf(
          "write %0d: response %0d, expected %0d", i, s_axil_bresp, expected[i]));
    check(cmd_pwr_axil_busy, $sformatf("write %0d: port busy with its response offered", i));
    tick();
    s_axil_bready = 1'b0;
    @(negedge clk);
    check(!cmd_pwr_axil_busy, $sformatf("write %0d: port idle once the response is taken", i));
    tick();
  end
  check(latency[1] == latency[0] + 1, $sformatf(
        "semaphore write answered after %0d cycles, other registers after %0d", latency[1],
        latency[0]));
  check(latency[2] == latency[0], $sformatf(
        "refused semaphore write answered after %0d cycles, other registers after %0d",
        latency[2], latency[0]));
  sem_expect(3, 5, "semaphore write applied once");
endtask

// Jobs that finish in the cycle they reach their engine, so that a completion meets its own
// table entry still in the allocation register
task automatic test_alloc_bypass();
  int unsigned earlier;
  $display("test_alloc_bypass");
  reset_all();
  ring_setup(0, 4);
  ring_setup(1, 4);
  write_ok(REG_IRQ_ENABLE, 32'hFF);
  engine_instant[ENGINE_QUANT] = 1'b1;
  engine_instant[ENGINE_STORE] = 1'b1;
  earlier = next_cycle_completions;

  // Fresh tags first, then tags that come back round the free list
  for (int i = 0; i < 12; i++) begin
    void'(post_desc(0, job(OP_QUANT, 0, STATUS_OK, 0, '0, '0, sem_use(2, 1))));
  end
  doorbell(0);
  wait_records(12);
  sem_expect(2, 12, "instant jobs signalled");
  consume_all(0);

  // Instant jobs beside slower ones on another ring, and a waiter on the instant jobs' signal
  for (int i = 0; i < 8; i++) begin
    void'(post_desc(1, job(OP_LOAD, 5 + i, STATUS_OK, 0, '0, '0, sem_use(3, 1))));
    void'(post_desc(0, job(OP_STORE, 0, STATUS_OK, 0, sem_use(3, 1), '0, sem_use(2, 1))));
  end
  void'(post_desc(0, job(OP_QUANT, 0, STATUS_OK, 0, sem_use(2, 20))));
  doorbell(1);
  doorbell(0);
  wait_records(29);
  sem_expect(2, 0, "waiter took every instant signal");
  sem_expect(3, 0, "instant stores took every load signal");
  engine_instant[ENGINE_QUANT] = 1'b0;
  engine_instant[ENGINE_STORE] = 1'b0;
  all_records_check();
  $display("test_alloc_bypass: %0d completions granted in the cycle after their dispatch",
           next_cycle_completions - earlier);
  check(next_cycle_completions - earlier > 0, $sformatf(
        "%0d completions granted in the cycle after their dispatch",
        next_cycle_completions - earlier));
endtask

task automatic test_duplicates();
  sem_ref_t disabled;
  $display("test_duplicates");
  reset_all();
  ring_setup(0, 3);
  sem_write(2, 2, AXI_RESP_OKAY, "sem 2 to 2");
  void'(post_desc(0, job(OP_LOAD, 3, STATUS_OK, 0, sem_use(2, 1), sem_use(2, 1), sem_use(5, 1))));
  void'(post_desc(0, job(OP_GEMM, 3, STATUS_OK, 0, '0, '0, sem_use(6, 1))));
  doorbell(0);
  wait_records(1);
  ticks(30);
  status_expect(0, 0, STATUS_INVALID);
  check(!start_cycle.exists(key(0, 0)), "invalid descriptor never reaches an engine");
  check(!start_cycle.exists(key(0, 1)), "halted ring dispatches nothing");
  ring_status_expect(0, 1, 0, 0, 1);
  read_expect(reg_ring(0, R_ERROR), {8'h0, 8'(STATUS_INVALID), 16'd0},
              "RING_ERROR duplicate waits");
  sem_expect(2, 2, "invalid descriptor consumes no wait");
  sem_expect(5, 0, "invalid descriptor signals nothing");
  resume(0, 0, AXI_RESP_SLVERR, "resume with a wrong count");
  resume(0, 1, AXI_RESP_OKAY, "resume with the count");
  wait_records(2);
  status_expect(0, 1, STATUS_OK);
  sem_expect(6, 1, "resumed job signals");

  disabled = sem_use(2, 1);
  disabled.enable = 1'b0;
  void'(post_desc(0, job(OP_STORE, 3, STATUS_OK, 0, '0, '0, sem_use(7, 1), sem_use(7, 2))));
  void'(post_desc(
      0, job(OP_STORE, 3, STATUS_OK, 0, sem_use(2, 1), disabled, disabled, sem_use(11, 1))
  ));
  doorbell(0);
  wait_records(3);
  ticks(20);
  status_expect(0, 2, STATUS_INVALID);
  read_expect(reg_ring(0, R_ERROR), {8'h0, 8'(STATUS_INVALID), 16'd2},
              "RING_ERROR duplicate signals");
  sem_expect(7, 0, "duplicate signals apply nothing");
  resume(0, 2, AXI_RESP_OKAY, "resume again");
  wait_records(4);
  status_expect(0, 3, STATUS_OK);
  sem_expect(2, 1, "a disabled duplicate is ignored");
  sem_expect(11, 1, "signal beside a disabled duplicate");

  // A descriptor that fails at the head does not wait for its semaphores
  void'(post_desc(0, job(OP_GEMM, 3, STATUS_OK, 0, sem_use(12, 1), sem_use(12, 1))));
  doorbell(0);
  wait_records(5);
  status_expect(0, 4, STATUS_INVALID);
  ring_status_expect(0, 1, 0, 1, 3);
  sem_expect(12, 0, "unmet waits of an invalid descriptor");
  all_records_check();
endtask

task automatic test_fence();
  int unsigned a;
  int unsigned b;
  int unsigned f;
  int unsigned c;
  $display("test_fence");
  reset_all();
  ring_setup(0, 3);
  a = post_desc(0, job(OP_LOAD, 80));
  b = post_desc(0, job(OP_GEMM, 20, STATUS_OK, 0, '0, '0, sem_use(4, 1)));
  f = post_desc(0, job(OP_FENCE, 0, STATUS_OK, 1, sem_use(4, 1)));
  c = post_desc(0, job(OP_STORE, 5));
  doorbell(0);
  wait_records(4);
  check(start_cycle[key(0, c)] > done_cycle[key(0, a)], "job behind the fence starts after A");
  check(start_cycle[key(0, c)] > done_cycle[key(0, b)], "job behind the fence starts after B");
  check(record_cycle[key(0, f)] > record_cycle[key(0, a)], "fence record after A");
  check(record_cycle[key(0, f)] > record_cycle[key(0, b)], "fence record after B");
  check(start_cycle[key(0, b)] < done_cycle[key(0, a)], "no fence between A and B");
  sem_expect(4, 0, "fence consumed its wait");

  // A SYNC signals at its completion and releases a waiter on another ring
  ring_setup(1, 2);
  void'(post_desc(1, job(OP_QUANT, 5, STATUS_OK, 0, sem_use(13, 2))));
  doorbell(1);
  ticks(40);
  check(!start_cycle.exists(key(1, 0)), "waiter holds before the SYNC");
  // With the record port always ready, the record goes out in the cycle after the signal
  dram_ready_pct = 100;
  void'(post_desc(0, job(OP_SYNC, 0, STATUS_OK, 0, '0, '0, sem_use(13, 2), sem_use(14, 1))));
  doorbell(0);
  wait_records(6);
  check(start_cycle.exists(key(1, 0)) && start_cycle[key(1, 0)] > record_cycle[key(0, 4)],
        "waiter starts after the SYNC completes");
  dram_ready_pct = 80;
  sem_expect(13, 0, "SYNC signal consumed");
  sem_expect(14, 1, "second SYNC signal");
  all_records_check();
endtask

task automatic test_priority();
  $display("test_priority");
  reset_all();
  engine_ready_pct = 100;
  for (int r = 0; r < RINGS; r++) ring_setup(r, 2);
  for (int r = RINGS - 1; r >= 0; r--) begin
    void'(post_desc(r, job(OP_LOAD, 5, STATUS_OK, 0, sem_use(0, 1))));
    doorbell(r);
  end
  ticks(60);
  check(seen_records == 0, "nothing runs before the semaphore");
  sem_write(0, 4, AXI_RESP_OKAY, "release all four");
  wait_records(4);
  for (int r = 1; r < RINGS; r++) begin
    check(start_cycle[key(r-1, 0)] < start_cycle[key(r, 0)], $sformatf(
          "ring %0d dispatched before ring %0d", r - 1, r));
  end
  engine_ready_pct = 80;
  all_records_check();
endtask

task automatic test_two_ring_errors();
  $display("test_two_ring_errors");
  reset_all();
  ring_setup(0, 2);
  ring_setup(1, 2);
  write_ok(REG_IRQ_ENABLE, 32'hF0);
  engine_ready_pct = 100;
  void'(post_desc(0, job(OP_LOAD, 30, STATUS_DECERR)));
  void'(post_desc(1, job(OP_STORE, 30, STATUS_SLVERR)));
  doorbell(0);
  doorbell(1);
  wait_records(2);
  poll_reg(reg_ring(1, R_CQ_TAIL), 32'hFFFF, 32'd1, "CQ_TAIL of ring 1");
  poll_reg(reg_ring(0, R_CQ_TAIL), 32'hFFFF, 32'd1, "CQ_TAIL of ring 0");
  read_expect(reg_ring(0, R_ERROR), {8'h0, 8'(STATUS_DECERR), 16'd0}, "RING_ERROR of ring 0");
  read_expect(reg_ring(1, R_ERROR), {8'h0, 8'(STATUS_SLVERR), 16'd0}, "RING_ERROR of ring 1");
  ring_status_expect(0, 1, 0, 1, 1);
  ring_status_expect(1, 1, 0, 1, 1);
  read_expect(REG_IRQ_STATUS, 32'h30, "error status of rings 0 and 1");
  check(irq_error && !irq_done, "irq_error pin");
  read_expect(REG_STATUS, {15'b0, 1'b1, 16'h0003}, "STATUS halted rings");
  write_ok(REG_IRQ_STATUS, 32'h10);
  read_expect(REG_IRQ_STATUS, 32'h20, "ring 0 error cleared");
  check(irq_error, "irq_error stays for ring 1");
  write_ok(REG_IRQ_STATUS, 32'h20);
  check(!irq_error, "irq_error drops");
  engine_ready_pct = 80;
  all_records_check();
endtask

// A failed producer on ring 0 strands a consumer on ring 1 until the host halts and aborts both
task automatic test_stranded_consumer();
  logic [31:0] data;
  $display("test_stranded_consumer");
  reset_all();
  ring_setup(0, 2);
  ring_setup(1, 2);
  void'(post_desc(0, job(OP_LOAD, 20, STATUS_DECERR, 0, '0, '0, sem_use(4, 1))));
  void'(post_desc(0, job(OP_STORE, 5, STATUS_OK, 1, sem_use(9, 1))));
  void'(post_desc(1, job(OP_GEMM, 5, STATUS_OK, 1, sem_use(4, 1))));
  void'(post_desc(1, job(OP_QUANT, 5)));
  doorbell(0);
  doorbell(1);
  wait_records(1);
  ticks(40);
  status_expect(0, 0, STATUS_DECERR);
  ring_status_expect(1, 0, 0, 0, 0);
  check(!start_cycle.exists(key(1, 0)), "consumer never starts");
  write_ok(reg_ring(1, R_CTRL), 32'h1);
  ring_status_expect(1, 1, 0, 0, 0);
  read_expect(reg_ring(1, R_HEAD), 32'd0, "halted consumer ring head");
  for (int i = 0; i < 2; i++) expect_only(1, i, STATUS_ABORTED);
  expect_only(0, 1, STATUS_ABORTED);
  write_ok(reg_ring(1, R_CTRL), 32'h4);
  write_ok(reg_ring(0, R_CTRL), 32'h4);
  wait_records(4);
  poll_reg(reg_ring(1, R_STATUS), 32'h7, 32'h5, "ring 1 halted and empty after abort");
  poll_reg(reg_ring(0, R_STATUS), 32'hFF07, 32'h0105, "ring 0 halted, empty, one error");
  read_expect(REG_IRQ_STATUS, 32'h13, "done for aborts with irq on both rings, error for ring 0");
  sem_expect(4, 0, "failed producer signals nothing");
  check(!start_cycle.exists(key(1, 1)), "aborted job never runs");
  // Both rings are usable again after a resume
  resume(1, 0, AXI_RESP_OKAY, "resume ring 1");
  resume(0, 1, AXI_RESP_OKAY, "resume ring 0");
  consume_all(0);
  consume_all(1);
  void'(post_desc(1, job(OP_QUANT, 5)));
  void'(post_desc(0, job(OP_QUANT, 5)));
  doorbell(1);
  doorbell(0);
  wait_records(6);
  read_reg(REG_STATUS, data);
  all_records_check();
endtask

task automatic test_second_error();
  $display("test_second_error");
  reset_all();
  ring_setup(0, 3);
  void'(post_desc(0, job(OP_GEMM, 30, STATUS_DECERR)));
  void'(post_desc(0, job(OP_QUANT, 50, STATUS_SLVERR)));
  void'(post_desc(0, job(OP_LOAD, 5, STATUS_OK, 0, sem_use(5, 1))));
  doorbell(0);
  wait_records(2);
  ticks(10);
  ring_status_expect(0, 1, 0, 0, 2);
  read_expect(reg_ring(0, R_ERROR), {8'h0, 8'(STATUS_SLVERR), 16'd1}, "last failing descriptor");
  resume(0, 1, AXI_RESP_SLVERR, "resume with the stale count");
  ring_status_expect(0, 1, 0, 0, 2);
  resume(0, 2, AXI_RESP_OKAY, "resume with the current count");
  ring_status_expect(0, 0, 0, 0, 2);
  sem_write(5, 1, AXI_RESP_OKAY, "release the third job");
  wait_records(3);
  status_expect(0, 2, STATUS_OK);
  all_records_check();
endtask

task automatic test_fetch_error();
  logic [AXI_ADDR_W-1:0] bad;
  logic [1:0] resp;
  $display("test_fetch_error");
  reset_all();
  ring_setup(0, 3);
  void'(post_desc(0, job(OP_LOAD, 5, STATUS_OK, 0, sem_use(3, 1))));
  void'(post_desc(0, job(OP_GEMM, 5), int'(STATUS_FETCH_DECERR)));
  void'(post_desc(0, job(OP_STORE, 5)));
  bad = desc_addr(0, 1);
  fetch_inject[bad] = AXI_RESP_DECERR;
  fetch_cycle.delete();
  doorbell(0);
  ticks(60);
  check(fetch_cycle.exists(bad), "second descriptor prefetched while the first waits");
  check(seen_records == 0, "nothing completes before the semaphore");
  axil_write(reg_sem(3), 32'd1, resp);
  check(fetch_cycle.exists(bad) && fetch_cycle[bad] < cycle - 10, "fetch error held from early on");
  wait_records(2);
  ticks(20);
  status_expect(0, 0, STATUS_OK);
  status_expect(0, 1, STATUS_FETCH_DECERR);
  check(!start_cycle.exists(key(0, 2)), "ring halts at the fetch error");
  ring_status_expect(0, 1, 0, 0, 1);
  read_expect(reg_ring(0, R_ERROR), {8'h0, 8'(STATUS_FETCH_DECERR), 16'd1}, "RING_ERROR fetch");
  resume(0, 1, AXI_RESP_OKAY, "resume after the fetch error");
  wait_records(3);
  status_expect(0, 2, STATUS_OK);

  // SLVERR on a descriptor at the head
  void'(post_desc(0, job(OP_STORE, 5), int'(STATUS_FETCH_SLVERR)));
  fetch_inject[desc_addr(0, 3)] = AXI_RESP_SLVERR;
  doorbell(0);
  wait_records(4);
  ring_status_expect(0, 1, 0, 1, 2);
  all_records_check();
endtask

// Ring 0 waits at seq 0 with seq 0 and 1 prefetched, then is halted and aborted. Seq 2 and 3 are
// never read, so their slots still hold seq 0 and 1, and seq 1 has irq set. The record of seq 3
// is answered 400 cycles late, after the host has cleared the done bit of seq 1.
task automatic test_abort_stale_slot();
  $display("test_abort_stale_slot");
  reset_all();
  ring_setup(0, 3);
  write_ok(REG_IRQ_ENABLE, 32'hFF);
  void'(post_desc(0, job(OP_SYNC, 0, STATUS_OK, 0, sem_use(2, 1))));
  void'(post_desc(0, job(OP_SYNC, 0, STATUS_OK, 1)));
  void'(post_desc(0, job(OP_SYNC, 0)));
  void'(post_desc(0, job(OP_SYNC, 0)));
  record_delay[key(0, 3)] = 400;
  doorbell(0);
  ticks(100);
  check(fetch_requests[0] == 2 && read_resp.exists(key(0, 1)), $sformatf(
        "%0d descriptors read while seq 0 waits, expected 2", fetch_requests[0]));
  write_ok(reg_ring(0, R_CTRL), 32'h1);
  for (int i = 0; i < 4; i++) expect_only(0, i, STATUS_ABORTED);
  write_ok(reg_ring(0, R_CTRL), 32'h4);
  wait_answered(0, 2);
  ticks(4);
  done_expect("done after the record of aborted seq 2");
  irq_clear(32'h1);
  check(!answered_cycle.exists(key(0, 3)), "record of seq 3 still unanswered");
  wait_answered(0, 3, 1000);
  ticks(4);
  done_expect("done after the record of seq 3, aborted unread");
  check(fetch_requests[0] == 2, "seq 2 and 3 never read");
  ring_status_expect(0, 1, 0, 1, 0);
  all_records_check();
endtask

// A descriptor whose read fails sets no done bit, although the error beat's data has irq set:
// at the head (SLVERR, then DECERR) and when aborted behind a waiting head
task automatic test_fetch_error_irq();
  axi_resp_e fault[2];
  int unsigned seq;
  $display("test_fetch_error_irq");
  reset_all();
  ring_setup(0, 3);
  write_ok(REG_IRQ_ENABLE, 32'hFF);
  fault[0] = AXI_RESP_SLVERR;
  fault[1] = AXI_RESP_DECERR;
  for (int i = 0; i < 2; i++) begin
    seq = post_desc(0, job(OP_SYNC, 0), int'(
                    (fault[i] == AXI_RESP_SLVERR) ? STATUS_FETCH_SLVERR : STATUS_FETCH_DECERR));
    fetch_inject[desc_addr(0, seq)] = fault[i];
    doorbell(0);
    wait_answered(0, seq);
    ticks(4);
    done_expect($sformatf("done after a fetch %s at the head", fault[i].name()));
    ring_status_expect(0, 1, 0, 1, i + 1);
    resume(0, i + 1, AXI_RESP_OKAY, "resume after the fetch error");
    irq_clear(32'hFF);
  end

  // Prefetched with an error behind a waiting head, then aborted
  void'(post_desc(0, job(OP_SYNC, 0, STATUS_OK, 0, sem_use(2, 1))));
  seq = post_desc(0, job(OP_SYNC, 0));
  fetch_inject[desc_addr(0, seq)] = AXI_RESP_SLVERR;
  doorbell(0);
  ticks(60);
  check(read_resp.exists(key(0, seq)), "failed descriptor read behind the head");
  write_ok(reg_ring(0, R_CTRL), 32'h1);
  expect_only(0, seq - 1, STATUS_ABORTED);
  expect_only(0, seq, STATUS_ABORTED);
  write_ok(reg_ring(0, R_CTRL), 32'h4);
  wait_answered(0, seq);
  ticks(4);
  done_expect("done after aborts of a waiting and a failed descriptor");
  ring_status_expect(0, 1, 0, 1, 2);

  // A good descriptor with irq still raises done
  resume(0, 2, AXI_RESP_OKAY, "resume after the abort");
  seq = post_desc(0, job(OP_SYNC, 0, STATUS_OK, 1));
  doorbell(0);
  wait_answered(0, seq);
  ticks(4);
  done_expect("done after a good descriptor with irq");
  all_records_check();
endtask

// Aborts of descriptors never read, on every ring, with slots whose contents are left from
// before a reset: random at power-up, or descriptors with irq set. Ring 1's first read is held
// in the request register, which keeps the other rings from reading anything.
task automatic test_abort_unread_reset(bit power_up);
  $display("test_abort_unread_reset power_up=%0d", power_up);
  if (!power_up) begin
    reset_all();
    for (int r = 0; r < RINGS; r++) begin
      ring_setup(r, 2);
      for (int i = 0; i < 2; i++) void'(post_desc(r, job(OP_SYNC, 0, STATUS_OK, 1)));
      doorbell(r);
    end
    wait_records(2 * RINGS);
    ticks(40);
  end
  reset_all();
  write_ok(REG_IRQ_ENABLE, 32'hFF);
  for (int r = 0; r < RINGS; r++) begin
    ring_setup(r, 2);
    write_ok(reg_ring(r, R_CTRL), 32'h1);
  end
  dram_rd_req_hold = 1'b1;
  for (int i = 0; i < 2; i++) void'(post_desc(1, job(OP_SYNC, 0)));
  doorbell(1);
  ticks(10);
  check(cmd_dma_rd_req_valid && cmd_dma_rd_req.ring == 2'd1, "ring 1 read held in the request");
  for (int r = 0; r < RINGS; r++) begin
    if (r == 1) continue;
    for (int i = 0; i < 2; i++) void'(post_desc(r, job(OP_SYNC, 0)));
    doorbell(r);
  end
  for (int r = 0; r < RINGS; r++) begin
    for (int i = 0; i < 2; i++) expect_only(r, i, STATUS_ABORTED);
    write_ok(reg_ring(r, R_CTRL), 32'h4);
  end
  wait_records(2 * (RINGS - 1));
  dram_rd_req_hold = 1'b0;
  wait_records(2 * RINGS);
  for (int r = 0; r < RINGS; r++) begin
    poll_reg(reg_ring(r, R_CQ_TAIL), 32'hFFFF, 32'd2, "both records answered", 100);
    check(fetch_requests[r] == int'(r == 1), $sformatf(
          "ring %0d read %0d descriptors before its abort", r, fetch_requests[r]));
  end
  done_expect("done after aborts of unread descriptors");
  all_records_check();
endtask

task automatic test_cq_full();
  logic [31:0] head;
  $display("test_cq_full");
  reset_all();
  ring_setup(0, 2);
  for (int i = 0; i < 4; i++) void'(post_desc(0, job(OP_LOAD, 3)));
  doorbell(0);
  wait_records(4);
  poll_reg(reg_ring(0, R_CQ_TAIL), 32'hFFFF, 32'd4, "CQ_TAIL full");
  for (int i = 0; i < 3; i++) void'(post_desc(0, job(OP_VECTOR, 3)));
  doorbell(0);
  ticks(100);
  check(seen_records == 4, "no record while the queue is full");
  read_reg(reg_ring(0, R_HEAD), head);
  check(head == 4, "no descriptor taken while the queue is full");
  write_expect(reg_ring(0, R_CQ_HEAD), 32'd5, AXI_RESP_SLVERR, "CQ_HEAD past CQ_TAIL");
  host_cq_head[0] = 2;
  write_ok(reg_ring(0, R_CQ_HEAD), 32'd2);
  wait_records(6);
  ticks(60);
  check(seen_records == 6, "two slots freed, two records");
  write_expect(reg_ring(0, R_CQ_HEAD), 32'd1, AXI_RESP_SLVERR, "CQ_HEAD moving back");
  host_cq_head[0] = 3;
  write_ok(reg_ring(0, R_CQ_HEAD), 32'd3);
  wait_records(7);
  all_records_check();
endtask

task automatic test_cq_error();
  $display("test_cq_error");
  reset_all();
  ring_setup(2, 3);
  write_ok(REG_IRQ_ENABLE, 32'hFF);
  record_inject[key(2, 1)] = AXI_RESP_SLVERR;
  void'(post_desc(2, job(OP_LOAD, 2)));
  void'(post_desc(2, job(OP_GEMM, 60, STATUS_OK, 1)));
  void'(post_desc(2, job(OP_STORE, 2, STATUS_OK, 1, sem_use(8, 1))));
  doorbell(2);
  wait_records(2);
  poll_reg(reg_ring(2, R_CQ_TAIL), 32'hFFFF, 32'd2, "CQ_TAIL counts the failed record");
  ring_status_expect(2, 1, 0, 0, 1);
  read_expect(reg_ring(2, R_ERROR), {8'h0, 8'(STATUS_CQ_SLVERR), 16'd1}, "RING_ERROR of the write");
  read_expect(REG_IRQ_STATUS, 32'h40, "no done for a lost record");
  resume(2, 1, AXI_RESP_OKAY, "resume after the record error");
  sem_write(8, 1, AXI_RESP_OKAY, "release");
  wait_records(3);
  poll_reg(REG_IRQ_STATUS, 32'hFF, 32'h44, "done after the good record");
  record_inject.delete();
  all_records_check();
endtask

task automatic test_pwr();
  logic [31:0] data;
  $display("test_pwr");
  reset_all();
  ring_setup(0, 2);
  host_gap_max   = 0;

  // An address accepted before the close still gets its data accepted
  s_axil_awaddr  = REG_IRQ_ENABLE;
  s_axil_awvalid = 1'b1;
  @(negedge clk);
  while (!s_axil_awready) @(negedge clk);
  tick();
  s_axil_awvalid = 1'b0;
  pwr_cmd_axil_close = 1'b1;
  s_axil_araddr = REG_ID;
  s_axil_arvalid = 1'b1;
  @(negedge clk);
  check(cmd_pwr_axil_busy, "busy with an address held");
  check(!s_axil_arready, "closed port takes no new read");
  tick();
  s_axil_wdata  = 32'h3;
  s_axil_wstrb  = 4'hF;
  s_axil_wvalid = 1'b1;
  @(negedge clk);
  check(s_axil_wready, "data of an accepted address is taken while closed");
  tick();
  s_axil_wvalid = 1'b0;
  s_axil_bready = 1'b1;
  @(negedge clk);
  while (!s_axil_bvalid) @(negedge clk);
  check(s_axil_bresp == AXI_RESP_OKAY, "write completes while closed");
  tick();
  s_axil_bready = 1'b0;
  @(negedge clk);
  check(!cmd_pwr_axil_busy, "not busy once the response is taken");
  check(!s_axil_arready, "read still held off");
  tick();
  pwr_cmd_axil_close = 1'b0;
  @(negedge clk);
  while (!s_axil_arready) @(negedge clk);
  tick();
  s_axil_arvalid = 1'b0;
  s_axil_rready  = 1'b1;
  @(negedge clk);
  while (!s_axil_rvalid) @(negedge clk);
  check(s_axil_rdata == 32'h435A_4E31, "read after the port opens");
  tick();
  s_axil_rready = 1'b0;
  read_expect(REG_IRQ_ENABLE, 32'h3, "write made while closed");

  // Stopped: nothing accepted, nothing fetched
  pwr_cmd_stop   = 1'b1;
  s_axil_araddr  = REG_ID;
  s_axil_arvalid = 1'b1;
  s_axil_awaddr  = REG_ID;
  s_axil_awvalid = 1'b1;
  s_axil_wvalid  = 1'b1;
  for (int i = 0; i < 10; i++) begin
    @(negedge clk);
    check(!s_axil_arready && !s_axil_awready && !s_axil_wready, "stopped port accepts nothing");
  end
  tick();
  s_axil_arvalid = 1'b0;
  s_axil_awvalid = 1'b0;
  s_axil_wvalid  = 1'b0;
  pwr_cmd_stop   = 1'b0;
  tick();

  // Idle and active follow the work
  engine_hold[ENGINE_LOAD] = 1;
  void'(post_desc(0, job(OP_LOAD, 3)));
  doorbell(0);
  ticks(20);
  @(negedge clk);
  check(!cmd_pwr_idle && cmd_pwr_active, "busy while a job waits");
  tick();
  engine_hold[ENGINE_LOAD] = 0;
  wait_records(1);
  ticks(30);
  @(negedge clk);
  check(cmd_pwr_idle && !cmd_pwr_active, "idle after the record response");
  tick();
  host_gap_max = 2;
  all_records_check();
endtask

// Consumes a ring's records once every record issued has been answered
task automatic cq_drain(int unsigned ring);
  poll_reg(reg_ring(ring, R_CQ_TAIL), 32'hFFFF, record_count[ring] & 16'hFFFF, $sformatf(
           "ring %0d records answered", ring));
  consume_all(ring);
endtask

// Raises the stop for a number of cycles. The read offered in the first cycle of the stop
// may still be taken, but no other read may be offered until the stop falls.
task automatic stop_window(int unsigned cycles, output bit offered, output bit taken);
  cmd_rd_req_t first;
  int unsigned model_reads_start;
  int unsigned model_reads_end;
  int unsigned reads;
  model_reads_start = 0;
  model_reads_end = 0;
  for (int r = 0; r < RINGS; r++) model_reads_start += fetch_requests[r];
  pwr_cmd_stop = 1'b1;
  @(negedge clk);
  offered = cmd_dma_rd_req_valid;
  first = cmd_dma_rd_req;
  taken = 1'b0;
  reads = 0;
  for (int i = 0; i < cycles; i++) begin
    if (cmd_dma_rd_req_valid) begin
      check(offered && !taken && (cmd_dma_rd_req == first), $sformatf(
            "stopped for %0d cycles: read of ring %0d at 0x%010h offered", i, cmd_dma_rd_req.ring,
            cmd_dma_rd_req.addr));
      if (cmd_dma_rd_req_ready) begin
        taken = 1'b1;
        reads++;
      end
    end
    @(negedge clk);
  end
  tick();
  for (int r = 0; r < RINGS; r++) model_reads_end += fetch_requests[r];
  check(reads <= 1 && model_reads_end - model_reads_start == reads, $sformatf(
        "%0d reads taken while stopped, %0d seen by the DRAM model", reads,
        model_reads_end - model_reads_start));
  pwr_cmd_stop = 1'b0;
endtask

// The stop rises while rings 0 and 1 want reads, first with a read held by the DRAM port, then
// at a sweep of cycles after the doorbells with the port always ready
task automatic test_stop_fetch();
  bit offered;
  bit taken;
  int unsigned stops_offered;
  int unsigned stops_between;
  int unsigned unread;
  $display("test_stop_fetch");
  reset_all();
  fetch_addr_check_on = 1;
  ring_setup(0, 3);
  ring_setup(1, 3);

  // Read held when the stop rises
  dram_rd_req_hold = 1'b1;
  for (int i = 0; i < 4; i++) begin
    void'(post_desc(0, job(OP_LOAD, 3)));
    void'(post_desc(1, job(OP_GEMM, 3)));
  end
  doorbell(0);
  doorbell(1);
  ticks(5);
  fork
    stop_window(60, offered, taken);
    begin
      ticks(10);
      dram_rd_req_hold = 1'b0;
    end
  join
  check(offered && taken, "read held at the stop is taken while stopped");
  check(fetch_requests[0] + fetch_requests[1] == 1, $sformatf(
        "%0d descriptors read before the stop falls, expected 1",
        fetch_requests[0] + fetch_requests[1]));
  wait_records(8);
  check(fetch_requests[0] == 4 && fetch_requests[1] == 4, $sformatf(
        "rings read %0d and %0d descriptors after the stop, expected 4 each", fetch_requests[0],
        fetch_requests[1]));
  consume_all(0);
  consume_all(1);

  // Stop at each cycle of the reads that follow a doorbell
  dram_ready_pct = 100;
  host_gap_max = 0;
  stops_offered = 0;
  stops_between = 0;
  for (int offset = 0; offset < 8; offset++) begin
    for (int i = 0; i < 3; i++) begin
      void'(post_desc(0, job(OP_SYNC, 0)));
      void'(post_desc(1, job(4'($urandom_range(5, 1)), 2)));
    end
    doorbell(0);
    doorbell(1);
    ticks(offset);
    unread = tail_model[0] + tail_model[1] - fetch_requests[0] - fetch_requests[1];
    stop_window(30, offered, taken);
    if (offered) stops_offered++;
    else if (unread > 0) stops_between++;
    wait_records(expected_records);
    cq_drain(0);
    cq_drain(1);
  end
  $display("test_stop_fetch: %0d stops with a read offered, %0d between reads", stops_offered,
           stops_between);
  check(stops_offered > 0 && stops_between > 0, $sformatf(
        "sweep stops with a read offered (%0d) and between reads (%0d)", stops_offered,
        stops_between));
  check(fetch_requests[0] == tail_model[0] && fetch_requests[1] == tail_model[1],
        "every descriptor read once");
  dram_ready_pct = 80;
  host_gap_max = 2;
  all_records_check();
endtask

// Rings placed across 4 MiB boundaries, where the slot offset carries past bit 21 of the base,
// through a change of base and size and with all four rings wanting. Every read is checked
// against the ring model.
task automatic test_ring_carry();
  int unsigned count[RINGS];
  $display("test_ring_carry");
  reset_all();
  fetch_addr_check_on = 1;
  fetch_cycle.delete();

  // Eight slots, descriptors 4 to 7 past the boundary at 0x14_0000_0000
  ring_place(2, 3, 40'h13_FFFF_FF00, 40'h20_0200_0008);
  for (int batch = 0; batch < 2; batch++) begin
    for (int i = 0; i < 6; i++) void'(post_desc(2, job(4'($urandom_range(5, 1)), 3)));
    doorbell(2);
    wait_records(expected_records);
    cq_drain(2);
  end
  check(fetch_cycle.exists(40'h14_0000_0000), "ring 2 descriptor 4 read at 0x14_0000_0000");

  // Two slots from head 12, every odd descriptor past the boundary at 0x05_8040_0000
  ring_place(2, 1, 40'h05_803F_FFC0, 40'h20_0200_0008);
  for (int batch = 0; batch < 3; batch++) begin
    for (int i = 0; i < 2; i++) void'(post_desc(2, job(OP_VECTOR, 2)));
    doorbell(2);
    wait_records(expected_records);
    cq_drain(2);
  end
  check(fetch_cycle.exists(40'h05_8040_0000), "ring 2 descriptor 13 read at 0x05_8040_0000");

  // All four rings wanting, each across a boundary
  ring_place(0, 5, 40'h3F_FFFF_FE00, 40'h20_0000_0008);
  ring_place(1, 2, 40'h07_FFFF_FF80, 40'h20_0100_0008);
  ring_place(3, 4, 40'h00_00BF_FFC0, 40'h20_0300_0008);
  for (int r = 0; r < RINGS; r++) count[r] = (ring_size_log2[r] < 2) ? 2 : 4;
  for (int batch = 0; batch < 5; batch++) begin
    dram_rd_req_hold = 1'b1;
    for (int r = 0; r < RINGS; r++) begin
      for (int i = 0; i < count[r]; i++) begin
        void'(post_desc(r, job(4'($urandom_range(7, 1)), $urandom_range(8, 1))));
      end
      doorbell(r);
    end
    @(negedge clk);
    check(cmd_dma_rd_req_valid, "a read is held while all four rings want");
    tick();
    dram_rd_req_hold = 1'b0;
    wait_records(expected_records);
    for (int r = 0; r < RINGS; r++) cq_drain(r);
  end
  check(fetch_cycle.exists(40'h40_0000_0000), "ring 0 descriptor 8 read at 0x40_0000_0000");
  check(fetch_cycle.exists(40'h08_0000_0000), "ring 1 descriptor 2 read at 0x08_0000_0000");
  check(fetch_cycle.exists(40'h00_00C0_0000), "ring 3 descriptor 1 read at 0x00_00C0_0000");
  for (int r = 0; r < RINGS; r++) begin
    check(fetch_requests[r] == tail_model[r], $sformatf(
          "ring %0d read %0d descriptors, %0d posted", r, fetch_requests[r], tail_model[r]));
  end
  all_records_check();
endtask

// Completion queues placed across 512 KiB boundaries, where the record offset carries past bit
// 18 of the base, through a change of queue base and size. The record monitor checks every
// record address against the queue model.
task automatic test_cq_carry();
  logic [AXI_ADDR_W-1:0] carried[5];
  $display("test_cq_carry");
  reset_all();
  carried = '{40'h20_0008_0000, 40'h21_0008_0000, 40'h30_0000_0000, 40'h00_1000_0000,
              40'h06_0000_0000};
  foreach (carried[i]) mem.delete(carried[i]);
  fetch_addr_check_on = 1;
  ring_place(0, 3, 40'h10_0000_0000, 40'h20_0007_FFE0);
  ring_place(1, 1, 40'h10_0100_0000, 40'h21_0007_FFF8);
  ring_place(2, 4, 40'h10_0200_0000, 40'h2F_FFFF_FFC8);
  ring_place(3, 2, 40'h10_0300_0000, 40'h00_0FFF_FFF0);
  for (int round = 0; round < 5; round++) begin
    // Ring 2 moves to four slots after its 48th record, so record 49 is at 0x06_0000_0000
    if (round == 3) ring_place(2, 2, 40'h10_0200_0000, 40'h05_FFFF_FFF8);
    for (int r = 0; r < RINGS; r++) begin
      for (int i = 0; i < (1 << ring_size_log2[r]); i++) begin
        void'(post_desc(r, job(4'($urandom_range(7, 1)), $urandom_range(20, 1))));
      end
      doorbell(r);
    end
    wait_records(expected_records);
    for (int r = 0; r < RINGS; r++) cq_drain(r);
  end
  // Ring 0 record 4, ring 1 record 1, ring 2 records 7 and 49, ring 3 record 2
  foreach (carried[i]) check(mem.exists(carried[i]), $sformatf("record at 0x%010h", carried[i]));
  all_records_check();
endtask

task automatic test_reset_midtraffic();
  $display("test_reset_midtraffic");
  reset_all();
  for (int r = 0; r < RINGS; r++) begin
    ring_setup(r, 3);
    for (int i = 0; i < 6; i++)
    void'(post_desc(r, job(4'($urandom_range(5, 1)), $urandom_range(60, 5))));
    doorbell(r);
  end
  ticks($urandom_range(60, 10));
  #3;
  rst_n = 1'b0;
  s_axil_awvalid = 1'b0;
  s_axil_wvalid = 1'b0;
  s_axil_arvalid = 1'b0;
  ticks(3);
  model_reset();

  // Release, with a read presented in the release cycle
  rst_n = 1'b1;
  release_cycle = 1'b1;
  s_axil_araddr = reg_ring(0, R_TAIL);
  s_axil_arvalid = 1'b1;
  s_axil_rready = 1'b1;
  @(posedge clk);
  release_cycle = 1'b0;
  #1;
  @(negedge clk);
  check(s_axil_arready, "read accepted in the first cycle after release");
  tick();
  s_axil_arvalid = 1'b0;
  @(negedge clk);
  while (!s_axil_rvalid) @(negedge clk);
  check(s_axil_rdata == 0 && s_axil_rresp == AXI_RESP_OKAY, "ring state is reset");
  tick();
  s_axil_rready = 1'b0;
  read_expect(REG_ID, 32'h435A_4E31, "ID after reset");
  sem_expect(0, 0, "semaphores reset");
  ring_setup(0, 3);
  void'(post_desc(0, job(OP_GEMM, 5)));
  doorbell(0);
  wait_records(1);
  all_records_check();
endtask

// Random job graphs. Every semaphore is waited on only by its owning ring (sem mod 4), and each
// wait takes tokens signalled by jobs earlier in one global order, so the graph cannot deadlock
// while every job succeeds. With errors, failed producers strand their consumers; the host then
// halts every ring, aborts what is left and resumes, as software would.
task automatic test_random(int unsigned jobs, int unsigned round, bit with_errors);
  desc_t plan[RINGS][$];
  int tokens[SEMS];
  bit posting_done;
  bit stop;
  int unsigned recoveries;
  semaphore post_lock;
  $display("test_random round=%0d jobs=%0d errors=%0d", round, jobs, with_errors);
  reset_all();
  post_lock = new(1);
  recoveries = 0;
  engine_ready_pct = $urandom_range(100, 30);
  dram_ready_pct = $urandom_range(100, 30);
  dram_delay_max = $urandom_range(40, 1);
  host_gap_max = $urandom_range(3, 0);
  for (int r = 0; r < RINGS; r++) ring_setup(r, $urandom_range(4, 1));
  for (int s = 0; s < SEMS; s++) tokens[s] = 0;
  if (with_errors) begin
    for (int r = 0; r < RINGS; r++) begin
      for (int i = 0; i < jobs; i++) begin
        if ($urandom_range(99) < 2) record_inject[key(r, i)] = axi_resp_e'($urandom_range(3, 2));
      end
    end
  end

  for (int i = 0; i < jobs; i++) begin
    int unsigned ring;
    int unsigned pick;
    logic [3:0] opcode;
    status_e status;
    sem_ref_t waits[2];
    sem_ref_t signals[2];
    ring   = $urandom_range(RINGS - 1);
    pick   = $urandom_range(99);
    opcode = (pick < 8) ? 4'(OP_SYNC) : (pick < 14) ? 4'(OP_FENCE) : 4'($urandom_range(5, 1));
    status = STATUS_OK;
    if (with_errors && $urandom_range(99) < 6) begin
      case ($urandom_range(
          3
      ))
        0: status = STATUS_SLVERR;
        1: status = STATUS_DECERR;
        2: status = STATUS_INVALID;
        default: status = STATUS_VPU_FAULT;
      endcase
    end
    waits[0]   = '0;
    waits[1]   = '0;
    signals[0] = '0;
    signals[1] = '0;
    for (int w = 0; w < 2; w++) begin
      int unsigned sem;
      sem = ring + RINGS * $urandom_range(3);
      if ($urandom_range(
              1
          ) == 1 && tokens[sem] > 0 && !(w == 1 && waits[0].enable && waits[0].sem == sem)) begin
        int unsigned count;
        count = $urandom_range((tokens[sem] < 3) ? tokens[sem] : 3, 1);
        waits[w] = sem_use(sem, count);
        tokens[sem] -= count;
      end
    end
    if (opcode != OP_SYNC && opcode != OP_FENCE) begin
      for (int g = 0; g < 2; g++) begin
        int unsigned sem;
        int unsigned count;
        sem   = $urandom_range(SEMS - 1);
        count = $urandom_range(3, 1);
        if ($urandom_range(
                1
            ) == 1 && tokens[sem] + count <= 200 &&
                !(g == 1 && signals[0].enable && signals[0].sem == sem)) begin
          signals[g] = sem_use(sem, count);
          tokens[sem] += count;
        end
      end
    end
    plan[ring].push_back(make_desc(
                         opcode,
                         1'($urandom_range(
                             1
                         )),
                         waits[0],
                         waits[1],
                         signals[0],
                         signals[1],
                         ring,
                         0,
                         status,
                         $urandom_range(
                             50, 1)
                         ));
  end

  sem_check_on = 1;
  posting_done = 0;
  stop = 0;
  fork
    // Host posting within each ring's free space
    begin
      while (!posting_done) begin
        posting_done = 1;
        for (int r = 0; r < RINGS; r++) begin
          if (plan[r].size() > 0) begin
            logic [31:0] head;
            int unsigned room;
            int unsigned batch;
            posting_done = 0;
            post_lock.get();
            read_reg(reg_ring(r, R_HEAD), head);
            room  = (1 << ring_size_log2[r]) - ((tail_model[r] - head[15:0]) & 16'hFFFF);
            batch = $urandom_range(4, 1);
            if (batch > room) batch = room;
            if (batch > plan[r].size()) batch = plan[r].size();
            if (batch > 0) begin
              for (int i = 0; i < batch; i++) begin
                int unsigned seq;
                seq = post_desc(r, plan[r].pop_front());
                if (with_errors) begin
                  allow(r, seq, STATUS_ABORTED);
                  if ($urandom_range(99) < 3) begin
                    axi_resp_e resp;
                    resp = axi_resp_e'($urandom_range(3, 2));
                    fetch_inject[desc_addr(r, seq)] = resp;
                    expect_only(
                        r, seq,
                        resp == AXI_RESP_SLVERR ? STATUS_FETCH_SLVERR : STATUS_FETCH_DECERR);
                    allow(r, seq, STATUS_ABORTED);
                  end
                end
              end
              doorbell(r);
            end
            post_lock.put();
          end
        end
        ticks($urandom_range(20));
      end
    end
    // Host consuming records
    begin
      while (!stop) begin
        for (int r = 0; r < RINGS; r++) begin
          logic [31:0] cq_tail;
          read_reg(reg_ring(r, R_CQ_TAIL), cq_tail);
          if (cq_tail[15:0] != 16'(host_cq_head[r]) && $urandom_range(3) != 0) begin
            int unsigned ahead;
            int unsigned step;
            ahead = (cq_tail[15:0] - host_cq_head[r]) & 16'hFFFF;
            step = $urandom_range(ahead, 1);
            host_cq_head[r] = host_cq_head[r] + step;
            write_ok(reg_ring(r, R_CQ_HEAD), host_cq_head[r] & 16'hFFFF);
          end
        end
        ticks($urandom_range(30));
      end
    end
    // Recovery once nothing has completed for a while
    begin
      while (!stop) begin
        tick();
        if (with_errors && seen_records < expected_records && cycle - last_record_cycle > 1500) begin
          logic [31:0] data;
          post_lock.get();
          recoveries++;
          for (int r = 0; r < RINGS; r++) write_ok(reg_ring(r, R_CTRL), 32'h1);
          for (int r = 0; r < RINGS; r++) begin
            read_reg(reg_ring(r, R_HEAD), data);
            for (int unsigned seq = data[15:0]; seq < tail_model[r]; seq++) begin
              must_abort[key(r, seq)] = 1;
            end
            write_ok(reg_ring(r, R_CTRL), 32'h4);
          end
          while (seen_records < expected_records) tick();
          for (int r = 0; r < RINGS; r++) begin
            // A record write error still to come would change the count under the resume
            poll_reg(reg_ring(r, R_CQ_TAIL), 32'hFFFF, tail_model[r] & 16'hFFFF,
                     "every record answered");
            poll_reg(reg_ring(r, R_STATUS), 32'h3, 32'h1, "abort finished");
            read_reg(reg_ring(r, R_STATUS), data);
            resume(r, data[15:8], AXI_RESP_OKAY, "resume after recovery");
          end
          post_lock.put();
        end
      end
    end
    // End when every descriptor has its record
    begin
      while (!posting_done || seen_records < expected_records) tick();
      stop = 1;
    end
  join

  for (int r = 0; r < RINGS; r++) begin
    poll_reg(reg_ring(r, R_CQ_TAIL), 32'hFFFF, tail_model[r] & 16'hFFFF, "CQ_TAIL at the end");
    read_expect(reg_ring(r, R_HEAD), tail_model[r] & 16'hFFFF, "RING_HEAD at the end");
  end
  all_records_check();

  // Semaphores from the observed completions: signals of OK jobs less waits of dispatched ones
  begin
    int expected[SEMS];
    for (int s = 0; s < SEMS; s++) expected[s] = 0;
    foreach (posted[k]) begin
      desc_t desc;
      desc = posted[k];
      check(got_status.exists(k) && ((got_status[k] == STATUS_ABORTED) == must_abort.exists(k)),
            $sformatf(
            "ring %0d seq %0d aborted exactly when it lay behind the halt",
            k >> KEY_RING_SHIFT,
            k & 24'hFF_FFFF
            ));
      if (was_dispatched(k)) begin
        if (desc.sync.wait0.enable) expected[desc.sync.wait0.sem] -= desc.sync.wait0.count;
        if (desc.sync.wait1.enable) expected[desc.sync.wait1.sem] -= desc.sync.wait1.count;
      end
      if (got_status.exists(k) && got_status[k] == STATUS_OK) begin
        if (desc.sync.signal0.enable) expected[desc.sync.signal0.sem] += desc.sync.signal0.count;
        if (desc.sync.signal1.enable) expected[desc.sync.signal1.sem] += desc.sync.signal1.count;
      end
    end
    for (int s = 0; s < SEMS; s++) begin
      check(expected[s] >= 0 && (with_errors || expected[s] == tokens[s]), $sformatf(
            "semaphore %0d model %0d against plan %0d", s, expected[s], tokens[s]));
      sem_expect(s, expected[s], "semaphore left over at the end");
    end
  end
  done_expect("done bits after the random graph");
  if (with_errors) $display("  recoveries=%0d", recoveries);

  // Error counts from failed records and record write errors
  for (int r = 0; r < RINGS; r++) begin
    int unsigned failures;
    logic [31:0] data;
    failures = 0;
    foreach (posted[k]) begin
      if ((k >> KEY_RING_SHIFT) != r || !got_status.exists(k)) continue;
      if (!(got_status[k] inside {STATUS_OK, STATUS_ABORTED})) failures++;
    end
    for (int unsigned i = 0; i < record_count[r]; i++) begin
      if (record_inject.exists(key(r, i))) failures++;
    end
    read_reg(reg_ring(r, R_STATUS), data);
    check(data[15:8] == 8'(failures), $sformatf(
          "ring %0d error count %0d after the random graph, %0d injected and landed", r,
          data[15:8], failures));
  end
  ticks(4);
  @(negedge clk);
  check(with_errors || cmd_pwr_idle, "idle after the random graph");
  tick();
  record_inject.delete();
  fetch_inject.delete();
  sem_check_on = 0;
  engine_ready_pct = 80;
  dram_ready_pct = 80;
  dram_delay_max = 10;
  host_gap_max = 2;
endtask

// A tail write is accepted only if tail - head stays at most 2^n and the new tail is not
// behind the fetch pointer, which counts every descriptor whose read has been requested.
task automatic tail_write(int unsigned ring, int unsigned new_tail, string what);
  logic [31:0] head;
  int unsigned ahead;
  int unsigned fetched;
  logic [1:0] expected;
  read_reg(reg_ring(ring, R_HEAD), head);
  ahead = (new_tail - head[15:0]) & 16'hFFFF;
  fetched = (fetch_requests[ring] - head[15:0]) & 16'hFFFF;
  expected = (ahead <= (1 << ring_size_log2[ring]) && ahead >= fetched) ? AXI_RESP_OKAY :
      AXI_RESP_SLVERR;
  write_expect(reg_ring(ring, R_TAIL), new_tail, expected, $sformatf(
               "%s (head %0d, %0d fetched, new tail %0d)", what, head[15:0], fetch_requests[ring],
               new_tail));
endtask

// Descriptors from seq on are taken off the ring by a tail moved back to seq
function automatic void withdraw(int unsigned ring, int unsigned seq);
  for (int unsigned s = seq; s < tail_model[ring]; s++) begin
    posted.delete(key(ring, s));
    allowed.delete(key(ring, s));
    expected_records--;
  end
  tail_model[ring] = seq;
endfunction

task automatic test_tail_back();
  logic [1:0] resp;
  int unsigned waited;
  $display("test_tail_back");
  reset_all();
  error_tag = "tail rule: ";
  ring_setup(0, 3);

  // Held at seq 0 by S3 with both prefetch slots long filled: moves behind seq 1 are refused
  void'(post_desc(0, job(OP_SYNC, 0, STATUS_OK, 0, sem_use(3, 1))));
  for (int i = 0; i < 4; i++) void'(post_desc(0, job(OP_LOAD, 5)));
  doorbell(0);
  ticks(80);
  check(fetch_requests[0] == 2, $sformatf("%0d descriptors fetched while the head waits, expected 2",
                                          fetch_requests[0]));
  tail_write(0, 1, "tail behind a fetched descriptor");
  tail_write(0, 0, "tail back to the head");
  read_expect(reg_ring(0, R_TAIL), 32'd5, "refused tail keeps its value");
  axil_write(reg_sem(3), 32'd1, resp);
  wait_records(5);
  ticks(40);
  check(seen_records == 5, "the ring ran exactly up to the old tail");
  for (int i = 0; i < 5; i++) status_expect(0, i, STATUS_OK);
  read_expect(reg_ring(0, R_HEAD), 32'd5, "RING_HEAD after the refused moves");
  // The completion queue holds eight records, so the host frees it as it goes
  consume_all(0);

  // Held at seq 5: a move to seq 6 is refused, one to seq 7 drops 7 to 9, which never run
  void'(post_desc(0, job(OP_SYNC, 0, STATUS_OK, 0, sem_use(3, 1))));
  for (int i = 0; i < 4; i++) void'(post_desc(0, job(OP_STORE, 5)));
  doorbell(0);
  ticks(80);
  tail_write(0, 6, "tail one short of the fetch pointer");
  tail_write(0, 7, "tail back to the fetch pointer");
  read_expect(reg_ring(0, R_TAIL), 32'd7, "tail moved back");
  withdraw(0, 7);
  axil_write(reg_sem(3), 32'd1, resp);
  wait_records(7);
  ticks(100);
  check(seen_records == 7, "descriptors behind the moved tail ran");
  for (int i = 7; i < 10; i++) begin
    check(!start_cycle.exists(key(0, i)), $sformatf("withdrawn seq %0d started", i));
  end
  read_expect(reg_ring(0, R_HEAD), 32'd7, "RING_HEAD stops at the moved tail");
  consume_all(0);

  // Forward again over new descriptors in the same slots: the new contents run
  void'(post_desc(0, job(OP_GEMM, 5)));
  void'(post_desc(0, job(OP_SYNC, 0, STATUS_OK, 1)));
  doorbell(0);
  wait_records(9);
  status_expect(0, 7, STATUS_OK);
  status_expect(0, 8, STATUS_OK);
  consume_all(0);

  // Reads requested and not yet answered count as fetched
  dram_rd_hold = 1'b1;
  void'(post_desc(0, job(OP_SYNC, 0, STATUS_OK, 0, sem_use(4, 1))));
  for (int i = 0; i < 3; i++) void'(post_desc(0, job(OP_LOAD, 5)));
  doorbell(0);
  waited = 0;
  while (fetch_requests[0] < 11 && waited < 200) begin
    tick();
    waited++;
  end
  ticks(20);
  check(rd_pending.size() > 0, "descriptor reads still unanswered");
  tail_write(0, 10, "tail behind a requested read");
  tail_write(0, 11, "tail at the requested reads");
  read_expect(reg_ring(0, R_TAIL), 32'd11, "tail moved back over unrequested reads");
  withdraw(0, 11);
  dram_rd_hold = 1'b0;
  axil_write(reg_sem(4), 32'd1, resp);
  wait_records(expected_records);
  ticks(100);
  check(seen_records == expected_records, "records after the held reads");
  all_records_check();
  error_tag = "";
endtask

// A tail write is refused while the ring aborts, even one that would be accepted otherwise.
// A full completion queue holds the abort part-way, so the ring stays aborting.
task automatic test_tail_abort();
  $display("test_tail_abort");
  reset_all();
  ring_setup(0, 2);
  for (int i = 0; i < 2; i++) void'(post_desc(0, job(OP_SYNC, 0)));
  doorbell(0);
  wait_records(2);

  // Held at seq 2 by S6, then halted and aborted with room for two records only
  void'(post_desc(0, job(OP_SYNC, 0, STATUS_OK, 0, sem_use(6, 1))));
  for (int i = 0; i < 3; i++) void'(post_desc(0, job(OP_LOAD, 5)));
  doorbell(0);
  ticks(80);
  write_ok(reg_ring(0, R_CTRL), 32'h1);
  for (int i = 2; i < 6; i++) expect_only(0, i, STATUS_ABORTED);
  write_ok(reg_ring(0, R_CTRL), 32'h4);
  wait_records(4);
  ticks(40);
  ring_status_expect(0, 1, 1, 0, 0);
  write_expect(reg_ring(0, R_TAIL), 32'd6, AXI_RESP_SLVERR, "tail rewritten while aborting");
  write_expect(reg_ring(0, R_TAIL), 32'd5, AXI_RESP_SLVERR, "tail moved back while aborting");
  read_expect(reg_ring(0, R_TAIL), 32'd6, "tail kept while aborting");

  // Freeing the queue lets the abort finish at the tail it recorded
  consume_all(0);
  wait_records(6);
  poll_reg(reg_ring(0, R_STATUS), 32'h7, 32'h5, "ring halted and empty after the abort");
  read_expect(reg_ring(0, R_HEAD), 32'd6, "head at the recorded tail");
  for (int i = 2; i < 6; i++) begin
    check(!start_cycle.exists(key(0, i)), $sformatf("aborted seq %0d started", i));
  end
  resume(0, 0, AXI_RESP_OKAY, "resume after the abort");
  consume_all(0);
  void'(post_desc(0, job(OP_SYNC, 0)));
  doorbell(0);
  wait_records(7);
  all_records_check();
endtask

// The same rule where head, fetch pointer and tail straddle the wrap of the 16-bit counters.
// Ring 1 first takes 65,534 SYNC descriptors in two rounds of its 2^15 slots.
task automatic test_tail_wrap();
  localparam int unsigned SLOTS = 1 << 15;
  logic [1:0] resp;
  int unsigned taken;
  $display("test_tail_wrap");
  reset_all();
  error_tag = "tail rule: ";
  ring_setup(1, 15);
  taken = 0;
  for (int round = 0; round < 2; round++) begin
    int unsigned count;
    count = (round == 0) ? SLOTS : SLOTS - 2;
    for (int unsigned i = 0; i < count; i++) void'(post_desc(1, job(OP_SYNC, 0)));
    taken += count;
    doorbell(1);
    wait_records(taken, 400000);
    consume_all(1);
  end
  read_expect(reg_ring(1, R_HEAD), 32'hFFFE, "head two short of the wrap");

  // Held at 0xFFFE with 0xFFFE and 0xFFFF fetched, so the fetch pointer has wrapped to 0
  void'(post_desc(1, job(OP_SYNC, 0, STATUS_OK, 0, sem_use(5, 1))));
  for (int i = 0; i < 3; i++) void'(post_desc(1, job(OP_SYNC, 0, STATUS_OK, 1)));
  doorbell(1);
  ticks(80);
  tail_write(1, 32'hFFFF, "tail behind a fetched descriptor across the wrap");
  tail_write(1, 32'h0000, "tail at the wrapped fetch pointer");
  read_expect(reg_ring(1, R_TAIL), 32'h0000, "tail moved back across the wrap");
  withdraw(1, 32'h10000);
  axil_write(reg_sem(5), 32'd1, resp);
  wait_records(taken + 2);
  ticks(100);
  check(seen_records == taken + 2, "descriptors behind the wrapped tail ran");
  check(!start_cycle.exists(key(1, 32'h10000)) && !record_cycle.exists(key(1, 32'h10000)),
        "withdrawn descriptor 0x10000 ran");
  all_records_check();
  error_tag = "";
endtask

// Takes at 0xFFFF and 0x10000 in consecutive cycles, so that the second one's sequence number
// needs the lap count in the cycle it is bypassed. Ring 2 first takes 65,535 SYNC descriptors.
task automatic test_lap_bypass();
  localparam int unsigned SLOTS = 1 << 15;
  logic [1:0] resp;
  int unsigned taken;
  $display("test_lap_bypass");
  reset_all();
  error_tag = "lap bypass: ";
  ring_setup(2, 15);
  taken = 0;
  for (int round = 0; round < 2; round++) begin
    int unsigned count;
    count = (round == 0) ? SLOTS : SLOTS - 1;
    for (int unsigned i = 0; i < count; i++) void'(post_desc(2, job(OP_SYNC, 0)));
    taken += count;
    doorbell(2);
    wait_records(taken, 400000);
    // A record counts when its write is issued, so the last responses may still be on their way
    poll_reg(reg_ring(2, R_CQ_TAIL), 32'hFFFF, 32'(taken & 16'hFFFF), "CQ_TAIL after the round",
             100);
    consume_all(2);
  end
  read_expect(reg_ring(2, R_HEAD), 32'hFFFF, "head one short of the wrap");

  // 0xFFFF waits on S7 until 0x10000 is prefetched behind it
  void'(post_desc(2, job(OP_SYNC, 0, STATUS_OK, 0, sem_use(7, 1))));
  for (int i = 0; i < 3; i++) void'(post_desc(2, job(OP_SYNC, 0)));
  doorbell(2);
  ticks(80);
  axil_write(reg_sem(7), 32'd1, resp);
  check(resp == AXI_RESP_OKAY, "semaphore write taken");
  wait_records(taken + 4);
  ticks(20);
  check(seen_records == taken + 4, "the four descriptors across the wrap completed once each");
  all_records_check();
  error_tag = "";
endtask

// Host write with AW and W offered together at once. The port performs the write in the cycle
// after it has taken both. With hold set, BREADY stays low for that many cycles once B is
// offered, and the response must not change in any of them.
task automatic timed_write(logic [15:0] addr, logic [31:0] data, int unsigned hold,
                           output longint perform_cycle, output longint offer_cycle,
                           output longint answer_cycle, output logic [1:0] resp);
  bit address_taken;
  bit data_taken;
  int unsigned waited;
  host_lock.get();
  s_axil_awaddr = addr;
  s_axil_wdata = data;
  s_axil_wstrb = 4'hF;
  s_axil_awvalid = 1'b1;
  s_axil_wvalid = 1'b1;
  s_axil_bready = (hold == 0);
  address_taken = 0;
  data_taken = 0;
  while (!(address_taken && data_taken)) begin
    @(negedge clk);
    if (s_axil_awvalid && s_axil_awready) address_taken = 1;
    if (s_axil_wvalid && s_axil_wready) data_taken = 1;
    perform_cycle = cycle + 1;
    tick();
    if (address_taken) s_axil_awvalid = 1'b0;
    if (data_taken) s_axil_wvalid = 1'b0;
  end

  waited = 0;
  @(negedge clk);
  while (!s_axil_bvalid && waited < 20) begin
    @(negedge clk);
    waited++;
  end
  check(s_axil_bvalid, $sformatf("write 0x%04h answered", addr));
  offer_cycle = cycle;
  resp = s_axil_bresp;

  // Held response
  for (int i = 0; i < hold; i++) begin
    @(negedge clk);
    check(s_axil_bvalid && s_axil_bresp == resp, $sformatf(
          "write 0x%04h: response %0d offered in cycle %0d reads valid %0d resp %0d %0d cycles on",
          addr, resp, offer_cycle, s_axil_bvalid, s_axil_bresp, i + 1));
    check(cmd_pwr_axil_busy, $sformatf("write 0x%04h: port busy while its response waits", addr));
  end
  if (hold > 0) begin
    tick();
    s_axil_bready = 1'b1;
    @(negedge clk);
    check(s_axil_bvalid && s_axil_bresp == resp, $sformatf(
          "write 0x%04h: response %0d changed to %0d when taken", addr, resp, s_axil_bresp));
  end
  answer_cycle = cycle;
  tick();
  s_axil_bready = 1'b0;
  host_lock.put();
endtask

// Lets an engine report its jobs done once a write response is offered
task automatic on_answer_release_done(int engine);
  @(negedge clk);
  while (!s_axil_bvalid) @(negedge clk);
  #2;
  engine_done_hold[engine] = 0;
endtask

// Adds what test_sem_dispatch_race lacks: the refused answer is held 32 cycles while
// completions raise the semaphore and later waiters take it, and the sweep pins the refusal
// to the cycle of the dispatch. Then two accepted answers are held while the semaphore moves
// to values at which the same delta would be refused.
task automatic test_sem_answer_hold();
  localparam int unsigned HOLD = 32;
  localparam int unsigned OFFSETS = 12;
  logic [1:0] resp[OFFSETS];
  longint perform[OFFSETS];
  longint waiter_start[OFFSETS];
  int first_refused;
  $display("test_sem_answer_hold");

  // Ring 0: two LOADs fill the queue, then waiters of 1, 2 and 3 on S1 at 1.
  // Ring 1: three GEMMs signal 2, 3 and 1 on S1 once the answer is offered.
  for (int offset = 0; offset < OFFSETS; offset++) begin
    longint base;
    longint offer;
    longint answer;
    logic [31:0] data;
    int unsigned waiter;
    reset_all();
    host_gap_max = 0;
    engine_ready_pct = 100;
    dram_ready_pct = 100;
    dram_delay_max = 1;
    ring_setup(0, 3);
    ring_setup(1, 3);
    sem_write(1, 1, AXI_RESP_OKAY, "S1 to 1");
    engine_hold[ENGINE_LOAD] = 1;
    engine_done_hold[ENGINE_GEMM] = 1;
    void'(post_desc(1, job(OP_GEMM, 1, STATUS_OK, 0, '0, '0, sem_use(1, 2))));
    void'(post_desc(1, job(OP_GEMM, 1, STATUS_OK, 0, '0, '0, sem_use(1, 3))));
    void'(post_desc(1, job(OP_GEMM, 1, STATUS_OK, 0, '0, '0, sem_use(1, 1))));
    doorbell(1);
    void'(post_desc(0, job(OP_LOAD, 2)));
    void'(post_desc(0, job(OP_LOAD, 2)));
    waiter = post_desc(0, job(OP_LOAD, 2, STATUS_OK, 0, sem_use(1, 1)));
    void'(post_desc(0, job(OP_STORE, 2, STATUS_OK, 0, sem_use(1, 2))));
    void'(post_desc(0, job(OP_QUANT, 2, STATUS_OK, 0, sem_use(1, 3))));
    doorbell(0);
    ticks(40);
    check(seen_records == 0 && !start_cycle.exists(key(0, waiter)), "nothing done before the race");

    base = cycle;
    fork
      begin
        ticks(3);
        engine_hold[ENGINE_LOAD] = 0;
      end
      begin
        ticks(offset);
        timed_write(reg_sem(1), -32'sd1, HOLD, perform[offset], offer, answer, resp[offset]);
      end
      on_answer_release_done(ENGINE_GEMM);
    join
    check(offer == perform[offset] + 2, $sformatf(
          "offset %0d: SEM answer offered %0d cycles after the write is performed, expected 2",
          offset, offer - perform[offset]));
    perform[offset] -= base;
    for (int seq = 0; seq < 3; seq++) begin
      check(record_cycle.exists(key(1, seq)) && record_cycle[key(1, seq)] < answer, $sformatf(
            "offset %0d: ring 1 seq %0d signalled S1 while the answer was held", offset, seq));
    end
    wait_records(8);
    ticks(20);
    waiter_start[offset] = start_cycle.exists(key(0, waiter)) ?
        start_cycle[key(0, waiter)] - base : -1;

    // Accepted, S1 ends at 1 - 1 + 6 - 6 = 0. Refused, it ends at 1 - 1 + 6 - 5 = 1.
    read_reg(reg_sem(1), data);
    check(data == ((resp[offset] == AXI_RESP_OKAY) ? 0 : 1), $sformatf(
          "offset %0d: S1 = %0d after a delta answered %0d", offset, data, resp[offset]));
    check(resp[offset] inside {AXI_RESP_OKAY, AXI_RESP_SLVERR}, "answer OKAY or SLVERR");
    for (int i = 0; i < 5; i++) status_expect(0, i, STATUS_OK);
    all_records_check();
  end

  // Accepted offsets come first. With the write a cycle later per offset and the waiter's
  // dispatch fixed, the first refused offset checks in the dispatch cycle itself.
  first_refused = -1;
  for (int offset = 0; offset < OFFSETS; offset++) begin
    if (offset > 0) begin
      check(perform[offset] == perform[offset-1] + 1, $sformatf(
            "offset %0d: write performed at +%0d, after +%0d", offset, perform[offset],
            perform[offset-1]));
    end
    if (resp[offset] != AXI_RESP_OKAY && first_refused < 0) first_refused = offset;
    if (first_refused >= 0) begin
      check(resp[offset] == AXI_RESP_SLVERR, $sformatf(
            "offset %0d accepted after offset %0d was refused", offset, first_refused));
      check(waiter_start[offset] == waiter_start[first_refused], $sformatf(
            "offset %0d: waiter started at +%0d, at +%0d in offset %0d", offset,
            waiter_start[offset], waiter_start[first_refused], first_refused));
    end
  end
  check(first_refused > 0, $sformatf("sweep crosses the dispatch (first refused offset %0d)",
                                     first_refused));
  $display("test_sem_answer_hold: refused in the dispatch cycle at offset %0d", first_refused);

  // Accepted -1 at S6 = 3, then a signal of 2 lets a waiter of 4 take S6 to 0
  begin
    longint performed;
    longint offer;
    longint answer;
    logic [1:0] answer_resp;
    int unsigned waiter;
    reset_all();
    host_gap_max = 0;
    engine_ready_pct = 100;
    ring_setup(0, 3);
    ring_setup(1, 3);
    sem_write(6, 3, AXI_RESP_OKAY, "S6 to 3");
    sem_write(7, 10, AXI_RESP_OKAY, "S7 to 10");
    engine_done_hold[ENGINE_GEMM] = 1;
    waiter = post_desc(0, job(OP_LOAD, 2, STATUS_OK, 0, sem_use(6, 4)));
    void'(post_desc(1, job(OP_GEMM, 1, STATUS_OK, 0, '0, '0, sem_use(6, 2))));
    doorbell(0);
    doorbell(1);
    ticks(40);
    check(!start_cycle.exists(key(0, waiter)), "waiter of 4 holds at 3");
    fork
      timed_write(reg_sem(6), -32'sd1, HOLD, performed, offer, answer, answer_resp);
      on_answer_release_done(ENGINE_GEMM);
    join
    check(answer_resp == AXI_RESP_OKAY, "S6 -1 at 3 accepted");
    check(start_cycle.exists(key(0, waiter)) && start_cycle[key(0, waiter)] < answer, $sformatf(
          "waiter of 4 started while the answer was held (answer taken in cycle %0d)", answer));
    wait_records(2);
    sem_expect(6, 0, "S6 after 3 - 1 + 2 - 4");

    // Accepted +1 at S7 = 10, then signals of 200 and 44 take S7 to 255
    engine_done_hold[ENGINE_GEMM] = 1;
    void'(post_desc(1, job(OP_GEMM, 1, STATUS_OK, 0, '0, '0, sem_use(7, 200))));
    void'(post_desc(1, job(OP_GEMM, 1, STATUS_OK, 0, '0, '0, sem_use(7, 44), sem_use(2, 1))));
    doorbell(1);
    ticks(40);
    fork
      timed_write(reg_sem(7), 32'd1, HOLD, performed, offer, answer, answer_resp);
      on_answer_release_done(ENGINE_GEMM);
    join
    check(answer_resp == AXI_RESP_OKAY, "S7 +1 at 10 accepted");
    for (int seq = 1; seq < 3; seq++) begin
      check(record_cycle.exists(key(1, seq)) && record_cycle[key(1, seq)] < answer, $sformatf(
            "ring 1 seq %0d signalled S7 while the answer was held (answer taken in cycle %0d)",
            seq, answer));
    end
    wait_records(4);
    sem_expect(7, 255, "S7 after 10 + 1 + 200 + 44");
    sem_expect(2, 1, "second signal of the last GEMM");
    all_records_check();
  end
  host_gap_max = 2;
  engine_ready_pct = 80;
  dram_ready_pct = 80;
  dram_delay_max = 10;
endtask

// Waits for the next negedge and a little more, so that a flag set here is seen by the models
// from the next cycle on without racing their own update after the edge
task automatic after_edge(int unsigned cycles);
  ticks(cycles);
  @(negedge clk);
  #2;
endtask

typedef enum int {
  LAND_CQ,
  LAND_JOB,
  LAND_HEAD
} landing_e;

// Outcome of a record write error, a job error and a head failure on ring 0, each landing in
// the cycle given in at if present. A head failure lands in the cycle it is taken, which only
// a ring that is not halted does, so in or before the cycle of the first other error. Every
// landed error counts, RING_ERROR holds the latest, and in one cycle a record write error wins
// over a job error, which wins over a head failure.
function automatic void landing_expect(bit landed[3], longint at[3],
                                       int unsigned seq[3], status_e status[3],
                                       output int unsigned count, output bit head_taken,
                                       output logic [31:0] ring_error, output longint first);
  longint halt;
  int latest;
  halt = -1;
  for (int i = 0; i < LAND_HEAD; i++) begin
    if (landed[i] && (halt < 0 || at[i] < halt)) halt = at[i];
  end
  head_taken = landed[LAND_HEAD] && (halt < 0 || at[LAND_HEAD] <= halt);
  count = 0;
  latest = -1;
  first = -1;
  for (int i = 0; i < 3; i++) begin
    if (!landed[i] || (i == LAND_HEAD && !head_taken)) continue;
    count++;
    if (latest < 0 || at[i] > at[latest]) latest = i;
    if (first < 0 || at[i] < first) first = at[i];
  end
  ring_error = (latest < 0) ? 32'h0 : {8'h0, 8'(status[latest]), 16'(seq[latest])};
endfunction

// Adds what test_second_error and test_cq_error lack: a resume that meets an error landing in
// its own cycle, for a head failure on a running ring and for a job error and a record write
// error on a halted one, and head failures, job errors and record write errors landing in one
// cycle. The landing cycle is read from irq_error, which rises in the cycle after the ring's
// error bit is set, and the resume is performed in the cycle before its answer. A head failure
// needs a running ring to be taken, so on a halted ring only job and record write errors can
// meet a resume.
task automatic test_fail_and_resume();
  localparam int unsigned OFFSETS = 10;
  longint head_latency;
  longint job_latency;
  longint cq_latency;
  int unsigned hits[3][3];
  int unsigned same_cycle[4];
  $display("test_fail_and_resume");
  head_latency = -1;
  job_latency = -1;
  cq_latency = -1;
  for (int i = 0; i < 3; i++) for (int j = 0; j < 3; j++) hits[i][j] = 0;

  // Resume of a running ring, with the old count and with the count after a head failure
  for (int offset = 0; offset < OFFSETS; offset++) begin
    for (int count = 0; count < 2; count++) begin
      longint perform;
      longint offer;
      longint answer;
      longint landing;
      logic [1:0] resp;
      logic [1:0] expected;
      int unsigned seq;
      reset_all();
      host_gap_max = 0;
      dram_ready_pct = 100;
      dram_delay_max = 1;
      ring_setup(0, 3);
      write_ok(REG_IRQ_ENABLE, 32'hF0);
      dram_rd_hold = 1;
      seq = post_desc(0, job(OP_GEMM, 1), int'(STATUS_FETCH_SLVERR));
      fetch_inject[desc_addr(0, seq)] = AXI_RESP_SLVERR;
      doorbell(0);
      ticks(20);
      fork
        begin
          after_edge(2);
          dram_rd_hold = 0;
        end
        begin
          ticks(offset);
          timed_write(reg_ring(0, R_CTRL), (count << 8) | 32'h2, 0, perform, offer, answer, resp);
        end
      join
      ticks(20);
      landing = irq_error_rise - 1;
      check(irq_error_rise > 0 && read_cycle.exists(key(0, seq)), "head failure landed");
      if (head_latency < 0) head_latency = landing - read_cycle[key(0, seq)];
      check(landing - read_cycle[key(0, seq)] == head_latency, $sformatf(
            "head failure landed %0d cycles after its read, %0d before",
            landing - read_cycle[key(0, seq)], head_latency));
      check(offer == perform + 1, "resume answered in the cycle after it is performed");
      expected = (count == 1 && perform > landing) ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
      check(resp == expected, $sformatf(
            "resume with count %0d performed at landing plus %0d answered %0d, expected %0d", count,
            perform - landing, resp, expected));
      ring_status_expect(0, resp != AXI_RESP_OKAY, 0, 1, 1);
      read_expect(reg_ring(0, R_ERROR), {8'h0, 8'(STATUS_FETCH_SLVERR), 16'(seq)},
                  "RING_ERROR of the head failure");
      if (perform - landing >= -1 && perform - landing <= 1) hits[0][perform-landing+1]++;
      all_records_check();
    end
  end

  // Resume of a halted ring while a job error lands
  for (int offset = 0; offset < OFFSETS; offset++) begin
    longint perform;
    longint offer;
    longint answer;
    longint landing;
    logic [1:0] resp;
    logic [1:0] expected;
    int unsigned seq;
    reset_all();
    host_gap_max = 0;
    engine_ready_pct = 100;
    ring_setup(0, 3);
    write_ok(REG_IRQ_ENABLE, 32'hF0);
    engine_done_hold[ENGINE_LOAD] = 1;
    seq = post_desc(0, job(OP_LOAD, 1, STATUS_DECERR));
    doorbell(0);
    ticks(30);
    check(start_cycle.exists(key(0, seq)), "failing job started");
    write_ok(reg_ring(0, R_CTRL), 32'h1);
    ring_status_expect(0, 1, 0, 0, 0);
    fork
      begin
        after_edge(4);
        engine_done_hold[ENGINE_LOAD] = 0;
      end
      begin
        ticks(offset);
        timed_write(reg_ring(0, R_CTRL), 32'h2, 0, perform, offer, answer, resp);
      end
    join
    ticks(20);
    landing = irq_error_rise - 1;
    check(irq_error_rise > 0 && done_cycle.exists(key(0, seq)), "job error landed");
    if (job_latency < 0) job_latency = landing - done_cycle[key(0, seq)];
    check(landing - done_cycle[key(0, seq)] == job_latency, $sformatf(
          "job error landed %0d cycles after its done, %0d before",
          landing - done_cycle[key(0, seq)], job_latency));
    expected = (perform < landing) ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
    check(resp == expected, $sformatf(
          "resume of a halted ring at job error plus %0d answered %0d, expected %0d",
          perform - landing, resp, expected));
    ring_status_expect(0, 1, 0, 1, 1);
    read_expect(reg_ring(0, R_ERROR), {8'h0, 8'(STATUS_DECERR), 16'(seq)},
                "RING_ERROR of the job error");
    if (perform - landing >= -1 && perform - landing <= 1) hits[1][perform-landing+1]++;
    all_records_check();
  end

  // Resume of a halted ring while a record write error lands
  for (int offset = 0; offset < OFFSETS; offset++) begin
    longint perform;
    longint offer;
    longint answer;
    longint landing;
    logic [1:0] resp;
    logic [1:0] expected;
    int unsigned seq;
    reset_all();
    host_gap_max = 0;
    dram_ready_pct = 100;
    ring_setup(0, 3);
    write_ok(REG_IRQ_ENABLE, 32'hF0);
    dram_wr_rsp_hold = 1;
    record_inject[key(0, 0)] = AXI_RESP_SLVERR;
    seq = post_desc(0, job(OP_SYNC, 0));
    doorbell(0);
    wait_records(1);
    write_ok(reg_ring(0, R_CTRL), 32'h1);
    ring_status_expect(0, 1, 0, 0, 0);
    fork
      begin
        after_edge(4);
        dram_wr_rsp_hold = 0;
      end
      begin
        ticks(offset);
        timed_write(reg_ring(0, R_CTRL), 32'h2, 0, perform, offer, answer, resp);
      end
    join
    ticks(20);
    landing = irq_error_rise - 1;
    check(irq_error_rise > 0 && answered_cycle.exists(key(0, seq)), "record write error landed");
    if (cq_latency < 0) cq_latency = landing - answered_cycle[key(0, seq)];
    check(landing - answered_cycle[key(0, seq)] == cq_latency, $sformatf(
          "record write error landed %0d cycles after its response, %0d before",
          landing - answered_cycle[key(0, seq)], cq_latency));
    expected = (perform < landing) ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
    check(resp == expected, $sformatf(
          "resume of a halted ring at record write error plus %0d answered %0d, expected %0d",
          perform - landing, resp, expected));
    ring_status_expect(0, 1, 0, 1, 1);
    read_expect(reg_ring(0, R_ERROR), {8'h0, 8'(STATUS_CQ_SLVERR), 16'(seq)},
                "RING_ERROR of the record write error");
    if (perform - landing >= -1 && perform - landing <= 1) hits[2][perform-landing+1]++;
    record_inject.delete();
    all_records_check();
  end

  for (int kind = 0; kind < 3; kind++) begin
    check(hits[kind][0] > 0 && hits[kind][1] > 0 && hits[kind][2] > 0, $sformatf(
          "resume sweep %0d performed a cycle before, in and after the landing (%0d, %0d, %0d)",
          kind, hits[kind][0], hits[kind][1], hits[kind][2]));
  end
  $display("test_fail_and_resume: errors land %0d (head), %0d (job), %0d (record) cycles after",
           head_latency, job_latency, cq_latency);
  $display("test_fail_and_resume: resumes a cycle before, in and after the landing: %0d %0d %0d",
           hits[0][0] + hits[1][0] + hits[2][0], hits[0][1] + hits[1][1] + hits[2][1],
           hits[0][2] + hits[1][2] + hits[2][2]);

  // Errors of two or three sources on ring 0, released at swept cycles: a SYNC whose record
  // write fails, a LOAD that fails and an invalid descriptor read at the head, in ring order.
  // Only the first landing shows on irq_error, so each one is predicted from its handshake at
  // the ports and the latency measured above.
  for (int i = 0; i < 4; i++) same_cycle[i] = 0;
  for (int combination = 0; combination < 4; combination++) begin
    bit landed[3];
    int unsigned spread;
    landed[LAND_CQ] = (combination != 1);
    landed[LAND_JOB] = (combination != 0);
    landed[LAND_HEAD] = (combination != 2);
    spread = (combination == 3) ? 5 : 9;
    for (int step = 0; step < spread * ((combination == 3) ? spread : 1); step++) begin
      int unsigned release_at[3];
      longint at[3];
      int unsigned seq[3];
      status_e status[3];
      int unsigned count;
      bit head_taken;
      logic [31:0] ring_error;
      longint first;
      release_at[LAND_HEAD] = 6;
      release_at[LAND_JOB] = landed[LAND_HEAD] ? 2 + step % spread : 6;
      release_at[LAND_CQ] = (combination == 3) ? 4 + step / spread : 2 + step % spread;
      reset_all();
      host_gap_max = 0;
      dram_ready_pct = 100;
      dram_delay_max = 1;
      engine_ready_pct = 100;
      ring_setup(0, 3);
      write_ok(REG_IRQ_ENABLE, 32'hF0);
      status[LAND_CQ] = STATUS_CQ_SLVERR;
      status[LAND_JOB] = STATUS_DECERR;
      status[LAND_HEAD] = STATUS_INVALID;
      if (landed[LAND_CQ]) begin
        dram_wr_rsp_hold = 1;
        record_inject[key(0, 0)] = AXI_RESP_SLVERR;
        seq[LAND_CQ] = post_desc(0, job(OP_SYNC, 0));
        doorbell(0);
        wait_records(1);
      end
      if (landed[LAND_JOB]) begin
        engine_done_hold[ENGINE_LOAD] = 1;
        seq[LAND_JOB] = post_desc(0, job(OP_LOAD, 1, STATUS_DECERR));
        doorbell(0);
        ticks(30);
        check(start_cycle.exists(key(0, seq[LAND_JOB])), "failing job started");
      end
      if (landed[LAND_HEAD]) begin
        dram_rd_hold = 1;
        seq[LAND_HEAD] = post_desc(0, job(4'd0, 1));
        doorbell(0);
        ticks(30);
        check(fetch_requests[0] == tail_model[0], "invalid descriptor read requested");
      end
      fork
        begin
          after_edge(release_at[LAND_CQ]);
          dram_wr_rsp_hold = 0;
        end
        begin
          after_edge(release_at[LAND_JOB]);
          engine_done_hold[ENGINE_LOAD] = 0;
        end
        begin
          after_edge(release_at[LAND_HEAD]);
          dram_rd_hold = 0;
        end
      join
      ticks(40);

      if (landed[LAND_CQ]) at[LAND_CQ] = answered_cycle[key(0, seq[LAND_CQ])] + cq_latency;
      if (landed[LAND_JOB]) at[LAND_JOB] = done_cycle[key(0, seq[LAND_JOB])] + job_latency;
      if (landed[LAND_HEAD]) at[LAND_HEAD] = read_cycle[key(0, seq[LAND_HEAD])] + head_latency;
      landing_expect(landed, at, seq, status, count, head_taken, ring_error, first);
      check(irq_error_rise == first + 1, $sformatf(
            "combination %0d step %0d: first error seen at %0d, predicted %0d", combination,
            step, irq_error_rise - 1, first));
      poll_reg(reg_ring(0, R_STATUS), 32'hFFFF, {
               16'(count) << 8 | 16'(4 * (!landed[LAND_HEAD] || head_taken)) | 16'h1},
               $sformatf("combination %0d step %0d: RING_STATUS", combination, step), 100);
      read_expect(reg_ring(0, R_ERROR), ring_error, $sformatf(
                  "combination %0d step %0d: RING_ERROR with landings cq %0d job %0d head %0d",
                  combination, step, landed[LAND_CQ] ? at[LAND_CQ] - first : -1,
                  landed[LAND_JOB] ? at[LAND_JOB] - first : -1,
                  landed[LAND_HEAD] ? at[LAND_HEAD] - first : -1));
      read_expect(reg_ring(0, R_HEAD), tail_model[0] - (landed[LAND_HEAD] && !head_taken),
                  "RING_HEAD after the landings");
      if (landed[LAND_HEAD]) begin
        check(head_taken == got_status.exists(key(0, seq[LAND_HEAD])), $sformatf(
              "combination %0d step %0d: invalid descriptor completed %0d, predicted %0d",
              combination, step, got_status.exists(key(0, seq[LAND_HEAD])), head_taken));
      end
      begin
        bit all_same;
        int present;
        all_same = 1;
        present = -1;
        for (int i = 0; i < 3; i++) begin
          if (!landed[i]) continue;
          if (present >= 0 && at[i] != at[present]) all_same = 0;
          present = i;
        end
        if (all_same) same_cycle[combination]++;
      end
      record_inject.delete();
      dram_wr_rsp_hold = 0;
      dram_rd_hold = 0;
      engine_done_hold[ENGINE_LOAD] = 0;
    end
  end
  $display("test_fail_and_resume: all errors in one cycle in %0d, %0d, %0d and %0d runs",
           same_cycle[0], same_cycle[1], same_cycle[2], same_cycle[3]);
  for (int combination = 0; combination < 4; combination++) begin
    check(same_cycle[combination] > 0, $sformatf(
          "combination %0d: the sweep lands every error in one cycle at least once",
          combination));
  end
  host_gap_max = 2;
  engine_ready_pct = 80;
  dram_ready_pct = 80;
  dram_delay_max = 10;
endtask

// Failed heads of rings 1 to 3 (FETCH_SLVERR, INVALID opcode, FETCH_DECERR) whose reads are
// held and then answered one per cycle, while ring 0 is released into a normal LOAD at a swept
// cycle. In the second variant ring 0 also has a head failure (a semaphore named twice) behind
// its LOAD. Ring 1's landing is read from irq_error, with only its error bit enabled, and
// compared with the landing of a lone head failure, measured first on each ring, to find the
// cycles in which ring 1 lost to ring 0 and in which rings 2 and 3 met it at the head.
task automatic test_failed_heads_meet();
  localparam int unsigned OFFSETS = 14;
  localparam int unsigned RELEASE = 8;
  longint lone_latency[RINGS];
  status_e fail_status[RINGS];
  axi_resp_e fail_resp[RINGS];
  int unsigned lost_to_normal;
  int unsigned two_met;
  int unsigned three_met;
  $display("test_failed_heads_meet");
  fail_status[1] = STATUS_FETCH_SLVERR;
  fail_status[2] = STATUS_INVALID;
  fail_status[3] = STATUS_FETCH_DECERR;
  fail_resp[1] = AXI_RESP_SLVERR;
  fail_resp[2] = AXI_RESP_OKAY;
  fail_resp[3] = AXI_RESP_DECERR;

  // Lone head failure on each ring
  for (int r = 1; r < RINGS; r++) begin
    int unsigned seq;
    reset_all();
    host_gap_max = 0;
    dram_ready_pct = 100;
    dram_delay_max = 1;
    ring_setup(r, 3);
    write_ok(REG_IRQ_ENABLE, 32'h10 << r);
    dram_rd_hold = 1;
    seq = post_desc(r, job((fail_resp[r] == AXI_RESP_OKAY) ? 4'd0 : 4'(OP_GEMM), 1),
                    int'(fail_status[r]));
    if (fail_resp[r] != AXI_RESP_OKAY) fetch_inject[desc_addr(r, seq)] = fail_resp[r];
    doorbell(r);
    ticks(20);
    dram_rd_hold = 0;
    wait_records(1);
    ticks(10);
    check(irq_error_rise > 0 && read_cycle.exists(key(r, seq)), $sformatf(
          "lone head failure on ring %0d landed", r));
    lone_latency[r] = irq_error_rise - 1 - read_cycle[key(r, seq)];
    ring_status_expect(r, 1, 0, 1, 1);
    read_expect(reg_ring(r, R_ERROR), {8'h0, 8'(fail_status[r]), 16'(seq)}, $sformatf(
                "RING_ERROR of the lone head failure on ring %0d", r));
    all_records_check();
  end
  $display("test_failed_heads_meet: lone head failures land %0d, %0d and %0d cycles after the read",
           lone_latency[1], lone_latency[2], lone_latency[3]);

  lost_to_normal = 0;
  two_met = 0;
  three_met = 0;
  for (int variant = 0; variant < 2; variant++) begin
    for (int offset = 0; offset < OFFSETS; offset++) begin
      int unsigned seq[RINGS];
      int unsigned ring0_fail;
      longint first[RINGS];
      longint landing;
      logic [31:0] data;
      reset_all();
      host_gap_max = 0;
      dram_ready_pct = 100;
      dram_delay_max = 1;
      engine_ready_pct = 100;
      for (int r = 0; r < RINGS; r++) ring_setup(r, 3);
      write_ok(REG_IRQ_ENABLE, 32'h20);

      // Ring 0 read in full and waiting
      void'(post_desc(0, job(OP_LOAD, 5, STATUS_OK, 0, sem_use(0, 1))));
      if (variant == 1) begin
        ring0_fail = post_desc(0, job(OP_QUANT, 1, STATUS_OK, 0, sem_use(5, 1), sem_use(5, 1)));
      end
      doorbell(0);
      ticks(30);
      check(read_resp.exists(key(0, tail_model[0] - 1)), "ring 0 read before the hold");

      // Failed heads read and held
      dram_rd_hold = 1;
      for (int r = 1; r < RINGS; r++) begin
        seq[r] = post_desc(r, job((fail_resp[r] == AXI_RESP_OKAY) ? 4'd0 : 4'(OP_GEMM), 1),
                           int'(fail_status[r]));
        if (fail_resp[r] != AXI_RESP_OKAY) fetch_inject[desc_addr(r, seq[r])] = fail_resp[r];
        doorbell(r);
      end
      ticks(20);
      check(fetch_requests[1] == 1 && fetch_requests[2] == 1 && fetch_requests[3] == 1,
            "failed heads read requested");
      check(seen_records == 0, "nothing taken before the release");

      fork
        begin
          after_edge(RELEASE);
          dram_rd_hold = 0;
        end
        begin
          ticks(offset);
          sem_write(0, 1, AXI_RESP_OKAY, "release ring 0");
        end
      join
      wait_records(expected_records);
      ticks(20);

      // Meeting cycles, in landing terms
      for (int r = 1; r < RINGS; r++) first[r] = read_cycle[key(r, seq[r])] + lone_latency[r];
      landing = irq_error_rise - 1;
      check(irq_error_rise > 0 && landing >= first[1], $sformatf(
            "variant %0d offset %0d: ring 1 landed at %0d, before its first chance at %0d",
            variant, offset, landing, first[1]));
      if (variant == 0 && landing > first[1]) lost_to_normal++;
      if (landing > first[1] && first[2] >= first[1] && first[2] <= landing) begin
        two_met++;
        if (first[3] >= first[1] && first[3] <= landing) three_met++;
      end

      // Every failure counted once on its own ring
      status_expect(0, 0, STATUS_OK);
      for (int r = 1; r < RINGS; r++) begin
        status_expect(r, seq[r], fail_status[r]);
        ring_status_expect(r, 1, 0, 1, 1);
        read_expect(reg_ring(r, R_ERROR), {8'h0, 8'(fail_status[r]), 16'(seq[r])}, $sformatf(
                    "variant %0d offset %0d: RING_ERROR of ring %0d", variant, offset, r));
        read_expect(reg_ring(r, R_HEAD), 32'd1, $sformatf("RING_HEAD of ring %0d", r));
      end
      if (variant == 1) begin
        status_expect(0, ring0_fail, STATUS_INVALID);
        ring_status_expect(0, 1, 0, 1, 1);
        read_expect(reg_ring(0, R_ERROR), {8'h0, 8'(STATUS_INVALID), 16'(ring0_fail)},
                    $sformatf("variant 1 offset %0d: RING_ERROR of ring 0", offset));
      end else begin
        ring_status_expect(0, 0, 0, 1, 0);
        read_expect(reg_ring(0, R_ERROR), 32'h0, "RING_ERROR of ring 0 with no failure");
      end
      read_expect(reg_ring(0, R_HEAD), tail_model[0], "RING_HEAD of ring 0");
      read_expect(REG_IRQ_STATUS, (variant == 1) ? 32'hF0 : 32'hE0, $sformatf(
                  "variant %0d offset %0d: error bits", variant, offset));
      read_reg(REG_STATUS, data);
      check(data[7:0] == ((variant == 1) ? 8'h0F : 8'h0E), $sformatf(
            "variant %0d offset %0d: STATUS halted and busy rings 0x%02h", variant, offset,
            data[7:0]));
      sem_expect(5, 0, "semaphore named twice left alone");
      all_records_check();
    end
  end
  $display("test_failed_heads_meet: ring 1 lost to a LOAD in %0d runs, met ring 2 in %0d, %s %0d",
           lost_to_normal, two_met, "rings 2 and 3 in", three_met);
  check(lost_to_normal > 0, "sweep has a head failure lose to a normal dispatch on ring 0");
  check(two_met > 0, "sweep has two failed heads ready in one cycle");
  check(three_met > 0, "sweep has three failed heads ready in one cycle");
  host_gap_max = 2;
  engine_ready_pct = 80;
  dram_ready_pct = 80;
  dram_delay_max = 10;
endtask

// Adds what the random graphs lack: all five job queues full behind engines that refuse for
// 150 cycles, then drained under four ready patterns while the ring keeps dispatching into
// them. With one ring, every engine must take its jobs in ring order.
task automatic test_engine_queues();
  localparam int unsigned ROUNDS = 4;
  localparam int unsigned REFUSED_CYCLES = 150;
  localparam int unsigned JOBS = 50;
  $display("test_engine_queues");
  reset_all();
  dram_ready_pct = 100;
  dram_delay_max = 3;
  ring_setup(0, 6);
  engine_order_check_on = 1;
  job_hold_check_on = 1;
  for (int round = 0; round < ROUNDS; round++) begin
    logic [3:0] opcodes[$];
    logic [31:0] head;
    int unsigned first;
    first = tail_model[0];
    for (int e = 0; e < ENGINES; e++) engine_hold[e] = 1;

    // Two jobs per engine in random order, then runs of one engine of 1 to 6 jobs
    opcodes.delete();
    for (int e = 0; e < ENGINES; e++) begin
      opcodes.push_back(4'(OP_LOAD + e));
      opcodes.push_back(4'(OP_LOAD + e));
    end
    opcodes.shuffle();
    while (opcodes.size() < JOBS) begin
      logic [3:0] opcode;
      opcode = 4'($urandom_range(OP_VECTOR, OP_LOAD));
      repeat ($urandom_range(6, 1)) if (opcodes.size() < JOBS) opcodes.push_back(opcode);
    end
    foreach (opcodes[i]) begin
      int unsigned seq;
      seq = post_desc(0, job(opcodes[i], $urandom_range(6, 0)));
      engine_order[engine_of(opcodes[i])].push_back(key(0, seq));
    end
    doorbell(0);
    ticks(REFUSED_CYCLES);

    // Two jobs dispatched per engine and the first of each offered
    read_reg(reg_ring(0, R_HEAD), head);
    check(head[15:0] == 16'(first + 2 * ENGINES), $sformatf(
          "round %0d: RING_HEAD %0d with every engine refusing, expected %0d", round, head[15:0],
          first + 2 * ENGINES));
    @(negedge clk);
    for (int e = 0; e < ENGINES; e++) begin
      tb_body_t body;
      body = job_bus[e].desc.body;
      check(job_valid[e] && key(body.ring, body.seq) == engine_order[e][0], $sformatf(
            "round %0d: engine %0d offers seq %0d, expected seq %0d", round, e, body.seq,
            engine_order[e][0] & 24'hFF_FFFF));
    end
    tick();

    case (round)
      // One engine at a time, always ready
      0: begin
        engine_ready_pct = 100;
        for (int e = ENGINES - 1; e >= 0; e--) begin
          after_edge(16);
          engine_hold[e] = 0;
        end
      end
      // All at once, always ready
      1: begin
        engine_ready_pct = 100;
        after_edge(0);
        for (int e = 0; e < ENGINES; e++) engine_hold[e] = 0;
      end
      // All at once, each ready in a third of the cycles
      2: begin
        engine_ready_pct = 33;
        after_edge(0);
        for (int e = 0; e < ENGINES; e++) engine_hold[e] = 0;
      end
      // Refusals in runs: each engine changes between held and ready with a chance of 1 in 8
      default: begin
        engine_ready_pct = 100;
        for (int c = 0; c < 600; c++) begin
          after_edge(0);
          for (int e = 0; e < ENGINES; e++) begin
            if ($urandom_range(7) == 0) engine_hold[e] = !engine_hold[e];
          end
        end
        for (int e = 0; e < ENGINES; e++) engine_hold[e] = 0;
      end
    endcase
    wait_records(expected_records);
    cq_drain(0);
  end

  for (int e = 0; e < ENGINES; e++) begin
    check(engine_order[e].size() == 0, $sformatf("engine %0d left %0d jobs untaken", e,
                                                 engine_order[e].size()));
  end
  foreach (posted[k]) begin
    check(done_cycle.exists(k) && record_cycle.exists(k) && record_cycle[k] > done_cycle[k],
          $sformatf("seq %0d record after its engine reported it done", k & 24'hFF_FFFF));
  end
  all_records_check();
  engine_order_check_on = 0;
  job_hold_check_on = 0;
  engine_ready_pct = 80;
  dram_ready_pct = 80;
  dram_delay_max = 10;
endtask

task automatic run_tests();
  // First, while the slots still hold their power-up state
  test_abort_unread_reset(1);
  test_abort_unread_reset(0);
  test_registers();
  test_basic();
  test_sem_edges();
  test_sem_dispatch_race();
  test_sem_completion_race();
  test_sem_race_limits();
  test_sem_strobes();
  test_sem_write_timing();
  test_sem_answer_hold();
  test_alloc_bypass();
  test_duplicates();
  test_fence();
  test_priority();
  test_two_ring_errors();
  test_stranded_consumer();
  test_second_error();
  test_fail_and_resume();
  test_failed_heads_meet();
  test_fetch_error();
  test_fetch_error_irq();
  test_abort_stale_slot();
  test_cq_full();
  test_cq_error();
  test_engine_queues();
  test_pwr();
  test_stop_fetch();
  test_ring_carry();
  test_cq_carry();
  test_reset_midtraffic();
  test_tail_back();
  test_tail_abort();
  if (seed == 1) test_tail_wrap();
  if (seed == 2) test_lap_bypass();
  for (int round = 0; round < 4; round++) test_random(250, round, 0);
  for (int round = 0; round < 4; round++) test_random(250, round, 1);
endtask
