// Bench environment around the top: DRAM, host, interrupts, power controller and case player
module czn_tb_env #(
  parameter int DATA_W = 256,
  parameter string BUILD_NAME = "small",
  parameter int MAX_OUTSTANDING = 16,
  parameter int DRAM_MAX_OUTSTANDING = 64
) (
  input  logic                clk,
  input  logic                rst_n,

  // Host registers
  output logic [15:0]         m_axil_awaddr,
  output logic [2:0]          m_axil_awprot,
  output logic                m_axil_awvalid,
  input  logic                m_axil_awready,
  output logic [31:0]         m_axil_wdata,
  output logic [3:0]          m_axil_wstrb,
  output logic                m_axil_wvalid,
  input  logic                m_axil_wready,
  input  logic [1:0]          m_axil_bresp,
  input  logic                m_axil_bvalid,
  output logic                m_axil_bready,
  output logic [15:0]         m_axil_araddr,
  output logic [2:0]          m_axil_arprot,
  output logic                m_axil_arvalid,
  input  logic                m_axil_arready,
  input  logic [31:0]         m_axil_rdata,
  input  logic [1:0]          m_axil_rresp,
  input  logic                m_axil_rvalid,
  output logic                m_axil_rready,

  // DRAM
  input  logic [3:0]          s_axi_awid,
  input  logic [39:0]         s_axi_awaddr,
  input  logic [7:0]          s_axi_awlen,
  input  logic [2:0]          s_axi_awsize,
  input  logic [1:0]          s_axi_awburst,
  input  logic                s_axi_awlock,
  input  logic [3:0]          s_axi_awcache,
  input  logic [2:0]          s_axi_awprot,
  input  logic [3:0]          s_axi_awqos,
  input  logic                s_axi_awvalid,
  output logic                s_axi_awready,
  input  logic [DATA_W-1:0]   s_axi_wdata,
  input  logic [DATA_W/8-1:0] s_axi_wstrb,
  input  logic                s_axi_wlast,
  input  logic                s_axi_wvalid,
  output logic                s_axi_wready,
  output logic [3:0]          s_axi_bid,
  output logic [1:0]          s_axi_bresp,
  output logic                s_axi_bvalid,
  input  logic                s_axi_bready,
  input  logic [3:0]          s_axi_arid,
  input  logic [39:0]         s_axi_araddr,
  input  logic [7:0]          s_axi_arlen,
  input  logic [2:0]          s_axi_arsize,
  input  logic [1:0]          s_axi_arburst,
  input  logic                s_axi_arlock,
  input  logic [3:0]          s_axi_arcache,
  input  logic [2:0]          s_axi_arprot,
  input  logic [3:0]          s_axi_arqos,
  input  logic                s_axi_arvalid,
  output logic                s_axi_arready,
  output logic [3:0]          s_axi_rid,
  output logic [DATA_W-1:0]   s_axi_rdata,
  output logic [1:0]          s_axi_rresp,
  output logic                s_axi_rlast,
  output logic                s_axi_rvalid,
  input  logic                s_axi_rready,

  // Interrupts and power
  input  logic                irq_done,
  input  logic                irq_error,
  output logic                qreq_n,
  input  logic                qaccept_n,
  input  logic                qdeny,
  input  logic                qactive
);
  timeunit 1ns;
  timeprecision 1ps;

  import czn_tb_case_pkg::*;

  // Register offsets
  localparam logic [15:0] REG_STATUS = 16'h0010;
  localparam logic [15:0] REG_RING_BASE = 16'h0100;
  localparam logic [15:0] RING_STRIDE = 16'h0040;
  localparam logic [15:0] RING_SIZE = 16'h0008;
  localparam logic [15:0] RING_CQ_BASE_LO = 16'h0014;
  localparam logic [15:0] RING_CQ_BASE_HI = 16'h0018;
  localparam logic [15:0] RING_CQ_HEAD = 16'h001C;
  localparam logic [15:0] RING_CQ_TAIL = 16'h0020;
  localparam logic [31:0] STATUS_IDLE = 32'h0001_0000;
  localparam int RINGS = 4;

  int unsigned checks;
  int unsigned failures;
  longint unsigned cycle;
  longint unsigned case_deadline;
  bit case_running;
  bit case_abort;
  string case_dir;

  czn_tb_axi_dram #(
    .DATA_W(DATA_W),
    .ID_W(4),
    .ADDR_W(40),
    .MAX_OUTSTANDING(DRAM_MAX_OUTSTANDING)
  ) dram (
    .clk(clk),
    .rst_n(rst_n),
    .s_axi_awid(s_axi_awid),
    .s_axi_awaddr(s_axi_awaddr),
    .s_axi_awlen(s_axi_awlen),
    .s_axi_awsize(s_axi_awsize),
    .s_axi_awburst(s_axi_awburst),
    .s_axi_awlock(s_axi_awlock),
    .s_axi_awcache(s_axi_awcache),
    .s_axi_awprot(s_axi_awprot),
    .s_axi_awqos(s_axi_awqos),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_wdata(s_axi_wdata),
    .s_axi_wstrb(s_axi_wstrb),
    .s_axi_wlast(s_axi_wlast),
    .s_axi_wvalid(s_axi_wvalid),
    .s_axi_wready(s_axi_wready),
    .s_axi_bid(s_axi_bid),
    .s_axi_bresp(s_axi_bresp),
    .s_axi_bvalid(s_axi_bvalid),
    .s_axi_bready(s_axi_bready),
    .s_axi_arid(s_axi_arid),
    .s_axi_araddr(s_axi_araddr),
    .s_axi_arlen(s_axi_arlen),
    .s_axi_arsize(s_axi_arsize),
    .s_axi_arburst(s_axi_arburst),
    .s_axi_arlock(s_axi_arlock),
    .s_axi_arcache(s_axi_arcache),
    .s_axi_arprot(s_axi_arprot),
    .s_axi_arqos(s_axi_arqos),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_rid(s_axi_rid),
    .s_axi_rdata(s_axi_rdata),
    .s_axi_rresp(s_axi_rresp),
    .s_axi_rlast(s_axi_rlast),
    .s_axi_rvalid(s_axi_rvalid),
    .s_axi_rready(s_axi_rready)
  );

  czn_tb_axi_chk #(
    .DATA_W(DATA_W),
    .ID_W(4),
    .ADDR_W(40),
    .MAX_OUTSTANDING(MAX_OUTSTANDING)
  ) axi_chk (
    .clk(clk),
    .rst_n(rst_n),
    .awid(s_axi_awid),
    .awaddr(s_axi_awaddr),
    .awlen(s_axi_awlen),
    .awsize(s_axi_awsize),
    .awburst(s_axi_awburst),
    .awlock(s_axi_awlock),
    .awcache(s_axi_awcache),
    .awprot(s_axi_awprot),
    .awqos(s_axi_awqos),
    .awvalid(s_axi_awvalid),
    .awready(s_axi_awready),
    .wdata(s_axi_wdata),
    .wstrb(s_axi_wstrb),
    .wlast(s_axi_wlast),
    .wvalid(s_axi_wvalid),
    .wready(s_axi_wready),
    .bid(s_axi_bid),
    .bresp(s_axi_bresp),
    .bvalid(s_axi_bvalid),
    .bready(s_axi_bready),
    .arid(s_axi_arid),
    .araddr(s_axi_araddr),
    .arlen(s_axi_arlen),
    .arsize(s_axi_arsize),
    .arburst(s_axi_arburst),
    .arlock(s_axi_arlock),
    .arcache(s_axi_arcache),
    .arprot(s_axi_arprot),
    .arqos(s_axi_arqos),
    .arvalid(s_axi_arvalid),
    .arready(s_axi_arready),
    .rid(s_axi_rid),
    .rdata(s_axi_rdata),
    .rresp(s_axi_rresp),
    .rlast(s_axi_rlast),
    .rvalid(s_axi_rvalid),
    .rready(s_axi_rready)
  );

  czn_tb_axil_host host (
    .clk(clk),
    .rst_n(rst_n),
    .m_axil_awaddr(m_axil_awaddr),
    .m_axil_awprot(m_axil_awprot),
    .m_axil_awvalid(m_axil_awvalid),
    .m_axil_awready(m_axil_awready),
    .m_axil_wdata(m_axil_wdata),
    .m_axil_wstrb(m_axil_wstrb),
    .m_axil_wvalid(m_axil_wvalid),
    .m_axil_wready(m_axil_wready),
    .m_axil_bresp(m_axil_bresp),
    .m_axil_bvalid(m_axil_bvalid),
    .m_axil_bready(m_axil_bready),
    .m_axil_araddr(m_axil_araddr),
    .m_axil_arprot(m_axil_arprot),
    .m_axil_arvalid(m_axil_arvalid),
    .m_axil_arready(m_axil_arready),
    .m_axil_rdata(m_axil_rdata),
    .m_axil_rresp(m_axil_rresp),
    .m_axil_rvalid(m_axil_rvalid),
    .m_axil_rready(m_axil_rready)
  );

  czn_tb_irq_sink irq (
    .clk(clk),
    .rst_n(rst_n),
    .irq_done(irq_done),
    .irq_error(irq_error)
  );

  czn_tb_qch qch (
    .clk(clk),
    .rst_n(rst_n),
    .qreq_n(qreq_n),
    .qaccept_n(qaccept_n),
    .qdeny(qdeny),
    .qactive(qactive)
  );

  // Case time limit from meta.txt
  always @(posedge clk) begin
    cycle++;
    if (case_running && cycle > case_deadline) begin
      $fatal(1, "czn_tb_env: case %s ran past its timeout", case_dir);
    end
  end

  function automatic void check(bit condition, string what, bit quiet = 1'b0);
    checks++;
    if (!condition) begin
      failures++;
      if (!quiet) $error("czn_tb_env: %s", what);
    end
  endfunction

  function automatic logic [15:0] ring_register(int unsigned ring, logic [15:0] offset);
    return REG_RING_BASE + RING_STRIDE * 16'(ring) + offset;
  endfunction

  // Records the host consumed by moving CQ_HEAD, taken from DRAM just before the move
  typedef struct {
    int unsigned ring;
    int unsigned count;
    logic [39:0] slot;
    logic [63:0] raw;
  } consumed_t;
  consumed_t consumed[$];
  logic [15:0] cq_head_seen[RINGS];

  task automatic read_expect_okay(input logic [15:0] register, output logic [31:0] data);
    logic [1:0] resp;
    host.read(register, data, resp);
    check(resp === 2'b00, $sformatf("read %h answered %0d", register, resp));
  endtask

  // Polls until (value & mask) == expected; false after timeout cycles
  task automatic poll(input logic [15:0] register, input logic [31:0] mask,
                      input logic [31:0] expected, input int unsigned timeout, output bit met);
    logic [31:0] data;
    logic [1:0] resp;
    longint unsigned start;
    start = cycle;
    met = 1'b0;
    forever begin
      host.read(register, data, resp);
      if (resp === 2'b00 && (data & mask) === (expected & mask)) begin
        met = 1'b1;
        return;
      end
      if (cycle - start > 64'(timeout) || case_abort) return;
    end
  endtask

  // A case cut off by a deliberate reset stops between operations, and what it saw meanwhile is
  // not judged
  function automatic void judge(bit condition, string what);
    if (!case_abort) check(condition, what);
  endfunction

  function automatic bit is_cq_head(input logic [15:0] register, output int unsigned ring);
    ring = (register - REG_RING_BASE) / RING_STRIDE;
    return register >= REG_RING_BASE && register < REG_RING_BASE + RINGS * RING_STRIDE &&
        (register - REG_RING_BASE) % RING_STRIDE == RING_CQ_HEAD;
  endfunction

  task automatic capture_records(input int unsigned ring, input logic [15:0] new_head);
    logic [31:0] base_lo;
    logic [31:0] base_hi;
    logic [31:0] size_log2;
    logic [39:0] base;
    int unsigned size;
    read_expect_okay(ring_register(ring, RING_CQ_BASE_LO), base_lo);
    read_expect_okay(ring_register(ring, RING_CQ_BASE_HI), base_hi);
    read_expect_okay(ring_register(ring, RING_SIZE), size_log2);
    base = {base_hi[7:0], base_lo[31:3], 3'b000};
    size = 1 << size_log2[3:0];
    for (logic [15:0] count = cq_head_seen[ring]; count != new_head; count++) begin
      consumed_t entry;
      entry.ring = ring;
      entry.count = count;
      entry.slot = base + 40'(8 * (int'(count) % size));
      for (int b = 0; b < 8; b++) entry.raw[8*b+:8] = dram.read_byte(entry.slot + 40'(b));
      consumed.push_back(entry);
    end
    cq_head_seen[ring] = new_head;
  endtask

  task automatic run_host_op(host_op_t op);
    logic [31:0] data;
    logic [1:0] resp;
    bit met;
    string where;
    where = $sformatf("%s/host.txt line %0d", case_dir, op.line);
    case (op.kind)
      HOST_WRITE: begin
        int unsigned ring;
        if (is_cq_head(op.register, ring)) capture_records(ring, op.data[15:0]);
        host.write(op.register, op.data, 2'b00);
      end
      HOST_WRITE_RESP: begin
        int unsigned ring;
        if (op.resp == 2'b00 && is_cq_head(op.register, ring)) capture_records(ring, op.data[15:0]);
        host.write(op.register, op.data, op.resp);
      end
      HOST_READ, HOST_READ_MASKED: begin
        host.read(op.register, data, resp);
        judge(resp === 2'b00 && (data & op.mask) === (op.data & op.mask),
              $sformatf("%s: read %h = %h resp %0d, expected %h mask %h", where, op.register, data,
                        resp, op.data, op.mask));
      end
      HOST_POLL: begin
        poll(op.register, op.mask, op.data, op.cycles, met);
        judge(met, $sformatf("%s: %h never matched %h under mask %h in %0d cycles", where,
                             op.register, op.data, op.mask, op.cycles));
      end
      HOST_WAIT: begin
        for (int unsigned waited = 0; waited < op.cycles && !case_abort; waited++) @(posedge clk);
      end
      HOST_WAIT_IDLE: begin
        poll(REG_STATUS, STATUS_IDLE, STATUS_IDLE, op.cycles, met);
        judge(met, $sformatf("%s: not idle within %0d cycles", where, op.cycles));
      end
      HOST_IRQ: begin
        irq.wait_high(op.irq, op.cycles, met);
        judge(met, $sformatf("%s: irq_%s not raised within %0d cycles", where, op.irq, op.cycles));
      end
      default: judge(1'b0, $sformatf("%s: operation not handled", where));
    endcase
  endtask

  // Completion records of every ring against the expected set: those the host consumed while
  // the case ran, then those from the last CQ_HEAD up to CQ_TAIL
  function automatic bit match_record(input int unsigned ring, input logic [63:0] raw,
                                      ref record_t expected[$], ref bit matched[$]);
    foreach (expected[i]) begin
      if (!matched[i] && expected[i].ring == ring && 32'(raw[25:24]) == ring &&
          expected[i].index == raw[15:0] && expected[i].status == raw[23:16] &&
          expected[i].seq == raw[63:32]) begin
        matched[i] = 1'b1;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic check_records(input czn_tb_case test_case, input bit quiet,
                               output int unsigned problems);
    record_t expected[$];
    bit matched[$];
    logic [31:0] base_lo;
    logic [31:0] base_hi;
    logic [31:0] size_log2;
    logic [31:0] tail;
    logic [39:0] base;
    logic [39:0] slot;
    logic [63:0] raw;
    int unsigned size;
    int unsigned pending;
    problems = 0;
    expected = test_case.records;
    foreach (expected[i]) matched.push_back(1'b0);

    foreach (consumed[c]) begin
      if (test_case.in_write_fault(consumed[c].slot)) continue;
      checks++;
      if (!match_record(consumed[c].ring, consumed[c].raw, expected, matched)) begin
        problems++;
        if (!quiet) $error("czn_tb_env: ring %0d consumed record %0d at %h unexpected: %h",
                           consumed[c].ring, consumed[c].count, consumed[c].slot, consumed[c].raw);
      end
    end

    for (int unsigned ring = 0; ring < RINGS; ring++) begin
      read_expect_okay(ring_register(ring, RING_CQ_BASE_LO), base_lo);
      read_expect_okay(ring_register(ring, RING_CQ_BASE_HI), base_hi);
      read_expect_okay(ring_register(ring, RING_SIZE), size_log2);
      read_expect_okay(ring_register(ring, RING_CQ_TAIL), tail);
      base = {base_hi[7:0], base_lo[31:3], 3'b000};
      size = 1 << size_log2[3:0];
      pending = 32'(16'(tail[15:0] - cq_head_seen[ring]));
      if (pending > size) begin
        problems++;
        if (!quiet) $error("czn_tb_env: ring %0d holds %0d unread records in a queue of %0d",
                           ring, pending, size);
        continue;
      end

      for (int unsigned offset = 0; offset < pending; offset++) begin
        int unsigned count;
        count = int'(cq_head_seen[ring]) + offset;
        slot = base + 40'(8 * (count % size));
        if (test_case.in_write_fault(slot)) continue;
        for (int b = 0; b < 8; b++) raw[8*b+:8] = dram.read_byte(slot + 40'(b));
        checks++;
        if (!match_record(ring, raw, expected, matched)) begin
          problems++;
          if (!quiet) $error("czn_tb_env: ring %0d record %0d at %h unexpected: ring %0d index %h status %h seq %h",
                             ring, count, slot, raw[25:24], raw[15:0], raw[23:16], raw[63:32]);
        end
      end
    end

    foreach (expected[i]) begin
      if (!matched[i]) begin
        problems++;
        if (!quiet) $error("czn_tb_env: record missing: ring %0d index %h status %h seq %h",
                           expected[i].ring, expected[i].index, expected[i].status, expected[i].seq);
      end
    end
  endtask

  // Memory, faults and DRAM settings, loaded before the host starts work. The memory is cleared
  // first, so that nothing left by an earlier case can match what this one expects.
  task automatic load_case(input string dir, output czn_tb_case test_case);
    case_dir = dir;
    consumed.delete();
    foreach (cq_head_seen[ring]) cq_head_seen[ring] = '0;
    test_case = new(dir);
    test_case.read_all();
    check(test_case.errors == 0, $sformatf("%s: %0d lines not understood", dir, test_case.errors));
    check(test_case.build == BUILD_NAME,
          $sformatf("%s: case is for the %s build, bench is %s", dir, test_case.build, BUILD_NAME));
    dram.set_latency(test_case.latency, test_case.latency);
    dram.set_backpressure(test_case.backpressure);
    dram.clear_faults();
    foreach (test_case.faults[i]) begin
      dram.add_fault(test_case.faults[i].lo, test_case.faults[i].hi, test_case.faults[i].resp,
                     test_case.faults[i].dir);
    end
    dram.clear_memory();
    dram.load_hex({dir, "/dram.hex"});
  endtask

  // Host operations in order, then the memory image and the completion records
  task automatic run_case(input czn_tb_case test_case);
    int unsigned hex_checks;
    int unsigned mismatches;
    int unsigned problems;
    case_deadline = cycle + 64'(test_case.timeout);
    case_running = 1'b1;
    foreach (test_case.ops[i]) begin
      if (case_abort) break;
      run_host_op(test_case.ops[i]);
    end
    if (case_abort) begin
      case_running = 1'b0;
      return;
    end

    dram.check_hex({case_dir, "/expect.hex"}, hex_checks, mismatches);
    checks += hex_checks;
    check(mismatches == 0,
          $sformatf("%s: %0d of %0d expected bytes differ", case_dir, mismatches, hex_checks));
    check_records(test_case, 1'b0, problems);
    check(problems == 0, $sformatf("%s: %0d record problems", case_dir, problems));
    check(hex_checks + test_case.records.size() > 0,
          $sformatf("%s: neither expect.hex nor records.txt holds anything to check", case_dir));
    case_running = 1'b0;
  endtask

  // Checks made by every model of the environment
  function automatic int unsigned total_checks();
    return checks + host.checks + axi_chk.checks + qch.checks;
  endfunction

  function automatic int unsigned total_failures();
    return failures + host.errors + qch.errors + dram.protocol_errors;
  endfunction

endmodule
