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
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [31:0] ID_VALUE = 32'h435A_4E31;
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
  localparam logic [3:0] COMMAND_ID = 4'd1;
  localparam int unsigned RESET_SERVICE_CYCLES = 100;
  // rst_n passes two synchronizer flops, and qreq_n two more and the state flop once the
  // synchronized reset is released, so qaccept_n is first seen high five edges after the first
  // edge that sees rst_n high.
  localparam int unsigned RESET_SYNC_EDGES = 2;
  localparam int unsigned RELEASE_TO_RUN_EDGES = 3;

  int unsigned checks;
  int unsigned failures;
  longint unsigned cycle;
  longint unsigned case_deadline;
  bit case_running;
  bit case_abort;
  string case_dir;

  // Resets asked for by a case, served by the bench that drives rst_n
  bit reset_request;
  int unsigned reset_request_cycles;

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

  // Q-Channel requests of the case, and what the register port did around them
  bit q_armed_write;
  int q_armed_offset;
  bit q_requested;
  bit q_race_write;
  bit q_race_done;
  longint unsigned q_answer_cycle;
  longint unsigned last_aw_cycle;
  longint unsigned last_command_aw_cycle;
  longint unsigned q_request_cycle;
  longint unsigned q_fetch_cycle;
  bit q_after_fetch;
  longint unsigned release_cycle;
  longint unsigned first_ar_cycle;
  longint unsigned first_aw_cycle;
  longint unsigned run_cycle;
  logic rst_n_seen;
  logic qaccept_n_seen;
  bit reset_followup;
  bit reset_read_done;
  logic [31:0] reset_read_data;
  logic [1:0] reset_read_resp;

  // While stopped the block takes no register transfer and starts no DRAM transfer, and a
  // register request raises qactive in the same cycle. A bench whose Q-Channel is not the
  // block's leaves power_checks off.
  bit power_checks;

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (rst_n_seen !== 1'b1) begin
        release_cycle = cycle;
        first_ar_cycle = 0;
        first_aw_cycle = 0;
        run_cycle = 0;
      end
      if (m_axil_arvalid && first_ar_cycle == 0) first_ar_cycle = cycle;
      if (m_axil_awvalid && first_aw_cycle == 0) first_aw_cycle = cycle;
      if (qaccept_n === 1'b1 && qaccept_n_seen !== 1'b1 && run_cycle == 0) run_cycle = cycle;
      if (m_axil_awvalid && m_axil_awready) last_aw_cycle = cycle;
      if (s_axi_awvalid && s_axi_awready && s_axi_awid == COMMAND_ID) last_command_aw_cycle = cycle;
      if (power_checks && qaccept_n !== 1'b1 && ((m_axil_awvalid && m_axil_awready) ||
                                 (m_axil_wvalid && m_axil_wready) ||
                                 (m_axil_arvalid && m_axil_arready))) begin
        fail_now("register transfer taken while stopped");
      end
      if (power_checks && (m_axil_awvalid || m_axil_wvalid || m_axil_arvalid) && qactive !== 1'b1) begin
        fail_now("register request presented without qactive");
      end
      if (power_checks && qaccept_n !== 1'b1 && (s_axi_arvalid || s_axi_awvalid || s_axi_wvalid)) begin
        fail_now("DRAM transfer started while stopped");
      end
    end
    rst_n_seen <= rst_n;
    qaccept_n_seen <= qaccept_n;
  end

  function automatic void fail_now(string what);
    failures++;
    $error("czn_tb_env: %s: %s", case_dir, what);
  endfunction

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
      HOST_WRITE, HOST_WRITE_RESP, HOST_WRITE_TIMED: begin
        if (q_armed_write) race_write(op, where);
        else write_op(op, where, 1'b0);
      end
      HOST_QSTOP: begin
        q_requested = 1'b0;
        if (op.anchor == "write") begin
          q_armed_write = 1'b1;
          q_armed_offset = op.offset;
        end else if (op.anchor == "now") begin
          repeat (op.offset) @(posedge clk);
          @(posedge clk);
          qch.drop_request(met);
          judge(met, $sformatf("%s: stop request refused by the controller", where));
          q_requested = 1'b1;
        end else begin
          fork
            request_after_fetch(op.offset);
          join_none
        end
      end
      HOST_QWAIT: qwait(op, where);
      HOST_QRUN: begin
        qch.request_run(op.cycles, met);
        judge(met, $sformatf("%s: not running %0d cycles after the request", where, op.cycles));
      end
      HOST_QWAKE: qch.wake_after = op.cycles;
      HOST_QCHECK: begin
        logic [2:0] levels;
        @(posedge clk);
        levels = {qaccept_n, qdeny, qactive};
        judge((levels & op.level_mask) === (op.levels & op.level_mask),
              $sformatf("%s: qaccept_n qdeny qactive are %b, expected %b under mask %b", where,
                        levels, op.levels, op.level_mask));
      end
      HOST_RESET: begin
        int unsigned waited;
        reset_request_cycles = op.cycles;
        reset_request = 1'b1;
        for (waited = 0; waited < RESET_SERVICE_CYCLES && rst_n !== 1'b0; waited++) @(posedge clk);
        judge(rst_n === 1'b0, $sformatf("%s: the bench did not apply the reset", where));
        foreach (cq_head_seen[ring]) cq_head_seen[ring] = '0;
        host.random_delays = 1'b0;
        reset_followup = 1'b1;
        reset_read_done = 1'b0;
        fork
          begin
            host.read(REG_ID, reset_read_data, reset_read_resp);
            reset_read_done = 1'b1;
          end
        join_none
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

  // A write of the case. The response is judged here so that the message names the case line.
  task automatic write_op(input host_op_t op, input string where, input bit no_delays);
    logic [1:0] expected;
    logic [1:0] resp;
    bit ok;
    int unsigned ring;
    int unsigned aw_lead;
    int unsigned w_lead;
    expected = (op.kind == HOST_WRITE_RESP) ? op.resp : 2'b00;
    if (expected == 2'b00 && is_cq_head(op.register, ring)) capture_records(ring, op.data[15:0]);
    if (op.kind == HOST_WRITE_TIMED) begin
      aw_lead = (op.offset < 0) ? -op.offset : 0;
      w_lead = (op.offset > 0) ? op.offset : 0;
      host.write_lead(op.register, op.data, '1, aw_lead, w_lead, resp, ok);
    end else if (no_delays) begin
      host.write_lead(op.register, op.data, '1, 0, 0, resp, ok);
    end else begin
      host.write_strobe(op.register, op.data, '1, resp, ok);
    end
    if (!ok && (host.hold_off || !rst_n)) return;
    judge(ok, $sformatf("%s: write %h = %h got no response", where, op.register, op.data));
    judge(!ok || resp === expected,
          $sformatf("%s: write %h = %h answered %0d, expected %0d", where, op.register, op.data,
                    resp, expected));
  endtask

  // A write raced by a stop request whose qreq_n falls q_armed_offset cycles after the cycle in
  // which the write is first presented (before it when negative). The write goes on in the
  // background, because a block that accepts holds it until it runs again.
  task automatic race_write(input host_op_t op, input string where);
    int unsigned lead;
    q_armed_write = 1'b0;
    q_race_write = 1'b1;
    q_race_done = 1'b0;
    lead = (q_armed_offset < 0) ? -q_armed_offset : 0;
    @(posedge clk);
    fork
      begin
        repeat (lead) @(posedge clk);
        write_op(op, where, 1'b1);
        q_race_done = 1'b1;
      end
      begin
        bit ok;
        repeat (lead + 1 + q_armed_offset) @(posedge clk);
        qch.drop_request(ok);
        judge(ok, $sformatf("%s: stop request refused by the controller", where));
        q_requested = 1'b1;
      end
    join_none
  endtask

  // qreq_n falls offset cycles after the last beat of the next descriptor read
  task automatic request_after_fetch(input int offset);
    bit ok;
    do @(posedge clk);
    while (!(rst_n && s_axi_rvalid && s_axi_rready && s_axi_rlast && s_axi_rid == COMMAND_ID));
    q_fetch_cycle = cycle;
    repeat (offset) @(posedge clk);
    qch.drop_request(ok);
    judge(ok, $sformatf("%s: stop request after a fetch refused by the controller", case_dir));
    q_request_cycle = cycle;
    q_after_fetch = 1'b1;
    q_requested = 1'b1;
  endtask

  // Answer to the pending request. A denial is followed by Q_CONTINUE. After a race, an
  // acceptance means the write was held off and taken only once the block ran again, and a
  // denial means its address was taken before the answer.
  task automatic qwait(input host_op_t op, input string where);
    bit accepted;
    bit ok;
    int unsigned waited;
    for (waited = 0; waited < op.cycles && !q_requested && !case_abort; waited++) @(posedge clk);
    judge(q_requested, $sformatf("%s: no stop request was made", where));
    if (!q_requested) return;
    q_requested = 1'b0;
    qch.wait_answer(op.cycles, accepted, ok);
    q_answer_cycle = cycle;
    judge(ok, $sformatf("%s: no answer within %0d cycles", where, op.cycles));
    if (!ok) return;
    $display("czn_tb_env: %s: request %s at cycle %0d", where, accepted ? "accepted" : "denied",
             q_answer_cycle);
    judge(op.answer == "any" || accepted == (op.answer == "accept"),
          $sformatf("%s: request %s, expected %s", where, accepted ? "accepted" : "denied",
                    op.answer));
    if (q_after_fetch) begin
      q_after_fetch = 1'b0;
      for (waited = 0; waited < 1000 && last_command_aw_cycle < q_fetch_cycle; waited++) begin
        @(posedge clk);
      end
      $display("czn_tb_env: %s: qreq_n fell in cycle %0d, a record address went out in cycle %0d",
               where, q_request_cycle, last_command_aw_cycle);
    end
    if (!accepted) begin
      qch.continue_after_deny(op.cycles, ok);
      judge(ok, $sformatf("%s: Q_CONTINUE not completed", where));
    end
    if (q_race_write) begin
      for (waited = 0; waited < 4 * op.cycles && !q_race_done && !case_abort; waited++) begin
        @(posedge clk);
      end
      judge(q_race_done, $sformatf("%s: the raced write never completed", where));
      q_race_write = 1'b0;
      $display("czn_tb_env: %s: raced write's address taken at cycle %0d", where, last_aw_cycle);
      if (accepted) begin
        judge(last_aw_cycle > q_answer_cycle,
              $sformatf("%s: accepted at cycle %0d, but the raced write's address was taken at %0d",
                        where, q_answer_cycle, last_aw_cycle));
      end else begin
        judge(last_aw_cycle <= q_answer_cycle,
              $sformatf("%s: denied at cycle %0d with the block idle, raced write taken at %0d",
                        where, q_answer_cycle, last_aw_cycle));
      end
    end
  endtask

  // The register read started with a reset and the first write after it were both presented
  // in the first cycle after the release, and were held until the block ran
  task automatic reset_followup_checks(input string where);
    int unsigned waited;
    reset_followup = 1'b0;
    for (waited = 0; waited < 1000 && !reset_read_done; waited++) @(posedge clk);
    host.random_delays = 1'b1;
    judge(reset_read_done && reset_read_resp === 2'b00 && reset_read_data === ID_VALUE,
          $sformatf("%s: ID read after the reset gave %h resp %0d", where, reset_read_data,
                    reset_read_resp));
    judge(first_ar_cycle == release_cycle + 1 && first_aw_cycle == release_cycle + 1,
          $sformatf("%s: first read at cycle %0d, first write at %0d, release edge at %0d", where,
                    first_ar_cycle, first_aw_cycle, release_cycle));
    judge(run_cycle == release_cycle + RESET_SYNC_EDGES + RELEASE_TO_RUN_EDGES,
          $sformatf("%s: qaccept_n rose at cycle %0d, release edge at %0d", where, run_cycle,
                    release_cycle));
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
        if (!quiet) $error("czn_tb_env: %s: ring %0d consumed record %0d at %h unexpected: %h",
                           case_dir, consumed[c].ring, consumed[c].count, consumed[c].slot, consumed[c].raw);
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
        if (!quiet) $error("czn_tb_env: %s: ring %0d holds %0d unread records in a queue of %0d",
                           case_dir, ring, pending, size);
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
          if (!quiet) $error("czn_tb_env: %s: ring %0d record %0d at %h unexpected: ring %0d index %h status %h seq %h",
                             case_dir, ring, count, slot, raw[25:24], raw[15:0], raw[23:16], raw[63:32]);
        end
      end
    end

    foreach (expected[i]) begin
      if (!matched[i]) begin
        problems++;
        if (!quiet) $error("czn_tb_env: %s: record missing: ring %0d index %h status %h seq %h",
                           case_dir, expected[i].ring, expected[i].index, expected[i].status, expected[i].seq);
      end
    end
  endtask

  // Memory, faults and DRAM settings, loaded before the host starts work. The memory is cleared
  // first, so that nothing left by an earlier case can match what this one expects.
  task automatic load_case(input string dir, output czn_tb_case test_case);
    case_dir = dir;
    q_armed_write = 1'b0;
    q_requested = 1'b0;
    q_race_write = 1'b0;
    q_after_fetch = 1'b0;
    reset_followup = 1'b0;
    qch.wake_after = 0;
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
    // A case with its own seed meets the same DRAM and host timing whatever the run's seed
    if (test_case.has_seed) begin
      dram.set_seed(test_case.seed);
      process::self().srandom(test_case.seed);
    end
    dram.clear_options();
    if (test_case.has_error_data) dram.set_error_data(test_case.error_data);
    foreach (test_case.write_delays[i]) begin
      dram.add_write_delay(test_case.write_delays[i].lo, test_case.write_delays[i].hi,
                           test_case.write_delays[i].cycles);
    end
    if (test_case.latency_max > 0) dram.set_random_latency(test_case.latency_min, test_case.latency_max);
    if (test_case.stall_pct > 0) dram.set_stalls(test_case.stall_pct, test_case.stall_run);
    axi_chk.clear_burst_watches();
    foreach (test_case.burst_watches[i]) begin
      axi_chk.watch_bursts(test_case.burst_watches[i].lo, test_case.burst_watches[i].hi,
                           test_case.burst_watches[i].is_write, test_case.burst_watches[i].limit);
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
      if (reset_followup && test_case.ops[i].kind != HOST_RESET) begin
        reset_followup_checks($sformatf("%s/host.txt line %0d", case_dir, test_case.ops[i].line));
      end
    end
    if (case_abort) begin
      case_running = 1'b0;
      return;
    end

    dram.check_hex({case_dir, "/expect.hex"}, hex_checks, mismatches, 1'b0, {case_dir, ": "});
    checks += hex_checks;
    check(mismatches == 0,
          $sformatf("%s: %0d of %0d expected bytes differ", case_dir, mismatches, hex_checks));
    check_records(test_case, 1'b0, problems);
    check(problems == 0, $sformatf("%s: %0d record problems", case_dir, problems));
    if (test_case.burst_watches.size() > 0) begin
      problems = axi_chk.check_burst_watches({case_dir, ": "});
      check(problems == 0, $sformatf("%s: %0d burst watches failed", case_dir, problems));
    end
    $display("czn_tb_env: %s: DRAM model reordered %0d and interleaved %0d read beats so far",
             case_dir, dram.reordered_responses, dram.interleaved_beats);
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
