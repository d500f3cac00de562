// Command unit testbench

module tb_cmd;

  import czn_pkg::*;
  import cmd_tb_pkg::*;

  localparam int unsigned CYCLE = 10;
  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned KEY_RING_SHIFT = 24;

  logic clk;
  logic rst_n;
  longint cycle;
  int unsigned seed;
  int checks;
  int errors;
  logic release_cycle;
  // Put in front of every error message while a test runs whose failures are listed as known
  string error_tag;

  // Unit ports
  logic [AXIL_ADDR_W-1:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [AXIL_DATA_W-1:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic cmd_dma_rd_req_valid;
  logic cmd_dma_rd_req_ready;
  cmd_rd_req_t cmd_dma_rd_req;
  logic dma_cmd_rd_rsp_valid;
  logic dma_cmd_rd_rsp_ready;
  cmd_rd_rsp_t dma_cmd_rd_rsp;
  logic cmd_dma_wr_req_valid;
  logic cmd_dma_wr_req_ready;
  cmd_wr_req_t cmd_dma_wr_req;
  logic dma_cmd_wr_rsp_valid;
  logic dma_cmd_wr_rsp_ready;
  cmd_wr_rsp_t dma_cmd_wr_rsp;
  logic [ENGINES-1:0] job_valid;
  logic [ENGINES-1:0] job_ready;
  job_t job_bus[ENGINES];
  logic [ENGINES-1:0] done_valid;
  logic [ENGINES-1:0] done_ready;
  job_done_t done_bus[ENGINES];
  logic irq_done;
  logic irq_error;
  logic pwr_cmd_stop;
  logic pwr_cmd_axil_close;
  logic cmd_pwr_axil_busy;
  logic cmd_pwr_idle;
  logic cmd_pwr_active;
  logic [ENGINES-1:0] engine_cmd_busy;
  logic opf_cmd_busy;
  logic [15:0] opf_cmd_macs;
  logic [15:0] pwr_cmd_status;

  czn_cmd #(
      .BUILD(CZN_BUILD_SMALL)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .cmd_dma_rd_req_valid(cmd_dma_rd_req_valid),
      .cmd_dma_rd_req_ready(cmd_dma_rd_req_ready),
      .cmd_dma_rd_req(cmd_dma_rd_req),
      .dma_cmd_rd_rsp_valid(dma_cmd_rd_rsp_valid),
      .dma_cmd_rd_rsp_ready(dma_cmd_rd_rsp_ready),
      .dma_cmd_rd_rsp(dma_cmd_rd_rsp),
      .cmd_dma_wr_req_valid(cmd_dma_wr_req_valid),
      .cmd_dma_wr_req_ready(cmd_dma_wr_req_ready),
      .cmd_dma_wr_req(cmd_dma_wr_req),
      .dma_cmd_wr_rsp_valid(dma_cmd_wr_rsp_valid),
      .dma_cmd_wr_rsp_ready(dma_cmd_wr_rsp_ready),
      .dma_cmd_wr_rsp(dma_cmd_wr_rsp),
      .cmd_load_job_valid(job_valid[ENGINE_LOAD]),
      .load_cmd_job_ready(job_ready[ENGINE_LOAD]),
      .cmd_load_job(job_bus[ENGINE_LOAD]),
      .cmd_store_job_valid(job_valid[ENGINE_STORE]),
      .store_cmd_job_ready(job_ready[ENGINE_STORE]),
      .cmd_store_job(job_bus[ENGINE_STORE]),
      .cmd_gemm_job_valid(job_valid[ENGINE_GEMM]),
      .gemm_cmd_job_ready(job_ready[ENGINE_GEMM]),
      .cmd_gemm_job(job_bus[ENGINE_GEMM]),
      .cmd_quant_job_valid(job_valid[ENGINE_QUANT]),
      .quant_cmd_job_ready(job_ready[ENGINE_QUANT]),
      .cmd_quant_job(job_bus[ENGINE_QUANT]),
      .cmd_vector_job_valid(job_valid[ENGINE_VECTOR]),
      .vector_cmd_job_ready(job_ready[ENGINE_VECTOR]),
      .cmd_vector_job(job_bus[ENGINE_VECTOR]),
      .load_cmd_done_valid(done_valid[ENGINE_LOAD]),
      .cmd_load_done_ready(done_ready[ENGINE_LOAD]),
      .load_cmd_done(done_bus[ENGINE_LOAD]),
      .store_cmd_done_valid(done_valid[ENGINE_STORE]),
      .cmd_store_done_ready(done_ready[ENGINE_STORE]),
      .store_cmd_done(done_bus[ENGINE_STORE]),
      .gemm_cmd_done_valid(done_valid[ENGINE_GEMM]),
      .cmd_gemm_done_ready(done_ready[ENGINE_GEMM]),
      .gemm_cmd_done(done_bus[ENGINE_GEMM]),
      .quant_cmd_done_valid(done_valid[ENGINE_QUANT]),
      .cmd_quant_done_ready(done_ready[ENGINE_QUANT]),
      .quant_cmd_done(done_bus[ENGINE_QUANT]),
      .vector_cmd_done_valid(done_valid[ENGINE_VECTOR]),
      .cmd_vector_done_ready(done_ready[ENGINE_VECTOR]),
      .vector_cmd_done(done_bus[ENGINE_VECTOR]),
      .irq_done(irq_done),
      .irq_error(irq_error),
      .pwr_cmd_stop(pwr_cmd_stop),
      .pwr_cmd_axil_close(pwr_cmd_axil_close),
      .cmd_pwr_axil_busy(cmd_pwr_axil_busy),
      .cmd_pwr_idle(cmd_pwr_idle),
      .cmd_pwr_active(cmd_pwr_active),
      .engine_cmd_busy(engine_cmd_busy),
      .opf_cmd_busy(opf_cmd_busy),
      .opf_cmd_macs(opf_cmd_macs),
      .pwr_cmd_status(pwr_cmd_status)
  );

  // Clock, cycle count and watchdog
  initial begin
    clk = 1'b0;
    forever #(CYCLE / 2) clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s%s", cycle, error_tag, what);
    end
  endfunction

  // Every thread acts one time unit after a rising edge and samples at the falling edge
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic ticks(int n);
    repeat (n) tick();
  endtask

  function automatic int key(int unsigned ring, int unsigned seq);
    return int'((ring << KEY_RING_SHIFT) | seq);
  endfunction

  // Reference state, written by the tests from the specification
  logic [AXI_ADDR_W-1:0] ring_base[RINGS];
  logic [AXI_ADDR_W-1:0] ring_cq_base[RINGS];
  int unsigned ring_size_log2[RINGS];
  int unsigned tail_model[RINGS];
  int unsigned host_cq_head[RINGS];
  int unsigned record_count[RINGS];
  desc_t posted[int];
  int unsigned allowed[int];
  int got_status[int];
  longint record_cycle[int];
  longint start_cycle[int];
  longint done_cycle[int];
  int unsigned expected_records;
  int unsigned seen_records;
  int unsigned fetch_requests[RINGS];
  // Descriptor reads checked against the ring model, only in tests without aborts or moved
  // tails, because those move the fetch count without a read
  bit fetch_addr_check_on;
  longint last_record_cycle;
  bit must_abort[int];
  localparam int unsigned TAGS_TB = 2 ** JOB_TAG_W;
  bit tag_busy[TAGS_TB];

  // Done interrupts from the reference model: a record raises its ring's done bit when it is
  // answered OKAY, if its descriptor was read without error and has irq set
  axi_resp_e read_resp[int];
  longint read_cycle[int];
  longint answered_cycle[int];
  logic [RINGS-1:0] done_model;

  // Keys of the jobs each engine must take next, in dispatch order, for tests that set them
  bit engine_order_check_on;
  int engine_order[ENGINES][$];
  bit job_hold_check_on;

  // First cycle of the latest rise of irq_error
  longint irq_error_rise;
  logic irq_error_seen;

  // Tokens made available by observed completions, for the start check
  bit sem_check_on;
  int sem_available[SEMS];

  function automatic void model_reset();
    for (int r = 0; r < RINGS; r++) begin
      tail_model[r] = 0;
      host_cq_head[r] = 0;
      record_count[r] = 0;
      fetch_requests[r] = 0;
      ring_size_log2[r] = 0;
      ring_base[r] = '0;
      ring_cq_base[r] = '0;
    end
    posted.delete();
    allowed.delete();
    got_status.delete();
    record_cycle.delete();
    start_cycle.delete();
    done_cycle.delete();
    expected_records = 0;
    seen_records = 0;
    last_record_cycle = cycle;
    must_abort.delete();
    read_resp.delete();
    read_cycle.delete();
    answered_cycle.delete();
    record_delay.delete();
    done_model = '0;
    for (int t = 0; t < TAGS_TB; t++) tag_busy[t] = 0;
    sem_check_on = 0;
    fetch_addr_check_on = 0;
    irq_error_rise = -1;
    engine_order_check_on = 0;
    job_hold_check_on = 0;
    for (int e = 0; e < ENGINES; e++) engine_order[e].delete();
    for (int s = 0; s < SEMS; s++) sem_available[s] = 0;
  endfunction

  function automatic void allow(int unsigned ring, int unsigned seq, status_e status);
    allowed[key(ring, seq)] |= (1 << int'(status));
  endfunction

  function automatic void expect_only(int unsigned ring, int unsigned seq, status_e status);
    allowed[key(ring, seq)] = (1 << int'(status));
  endfunction

  // Reset and the monitor of outputs during reset
  task automatic reset_all(int cycles_low = 4);
    tick();
    rst_n = 1'b0;
    ticks(cycles_low);
    model_reset();
    rst_n = 1'b1;
    release_cycle = 1'b1;
    @(posedge clk);
    release_cycle = 1'b0;
    #1;
  endtask

  always @(negedge clk) begin
    if (!rst_n || release_cycle) begin
      check(
          !(s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid ||
              s_axil_rvalid || cmd_dma_rd_req_valid || dma_cmd_rd_rsp_ready ||
              cmd_dma_wr_req_valid || dma_cmd_wr_rsp_ready || (|job_valid) || (|done_ready) ||
              irq_done || irq_error) === 1'b1,
          $sformatf(
          "a READY or VALID output is high in reset or its release (%b%b%b%b%b %b%b%b%b %b %b %b%b)",
          s_axil_awready,
          s_axil_wready,
          s_axil_arready,
          s_axil_bvalid,
          s_axil_rvalid,
          cmd_dma_rd_req_valid,
          dma_cmd_rd_rsp_ready,
          cmd_dma_wr_req_valid,
          dma_cmd_wr_rsp_ready,
          job_valid,
          done_ready,
          irq_done,
          irq_error
          ));
    end
  end

  always @(negedge clk) begin
    if (irq_error && !irq_error_seen) irq_error_rise = cycle;
    irq_error_seen = irq_error;
  end

  // AXI4-Lite host
  semaphore host_lock;
  int host_gap_max;

  task automatic host_aw(logic [15:0] addr);
    ticks($urandom_range(host_gap_max, 0));
    s_axil_awaddr  = addr;
    s_axil_awvalid = 1'b1;
    @(negedge clk);
    while (!s_axil_awready) @(negedge clk);
    tick();
    s_axil_awvalid = 1'b0;
    s_axil_awaddr  = $urandom();
  endtask

  task automatic host_w(logic [31:0] data, logic [3:0] strb);
    ticks($urandom_range(host_gap_max, 0));
    s_axil_wdata  = data;
    s_axil_wstrb  = strb;
    s_axil_wvalid = 1'b1;
    @(negedge clk);
    while (!s_axil_wready) @(negedge clk);
    tick();
    s_axil_wvalid = 1'b0;
    s_axil_wdata  = $urandom();
  endtask

  task automatic axil_write(logic [15:0] addr, logic [31:0] data, output logic [1:0] resp,
                            input logic [3:0] strb = 4'hF);
    host_lock.get();
    fork
      host_aw(addr);
      host_w(data, strb);
    join
    ticks($urandom_range(host_gap_max, 0));
    s_axil_bready = 1'b1;
    @(negedge clk);
    while (!s_axil_bvalid) @(negedge clk);
    resp = s_axil_bresp;
    tick();
    s_axil_bready = 1'b0;
    host_lock.put();
  endtask

  task automatic axil_read(logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
    host_lock.get();
    ticks($urandom_range(host_gap_max, 0));
    s_axil_araddr  = addr;
    s_axil_arvalid = 1'b1;
    @(negedge clk);
    while (!s_axil_arready) @(negedge clk);
    tick();
    s_axil_arvalid = 1'b0;
    ticks($urandom_range(host_gap_max, 0));
    s_axil_rready = 1'b1;
    @(negedge clk);
    while (!s_axil_rvalid) @(negedge clk);
    data = s_axil_rdata;
    resp = s_axil_rresp;
    tick();
    s_axil_rready = 1'b0;
    host_lock.put();
  endtask

  task automatic write_expect(logic [15:0] addr, logic [31:0] data, logic [1:0] expected,
                              string what, input logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    axil_write(addr, data, resp, strb);
    check(resp == expected, $sformatf(
          "%s: write 0x%04h got resp %0d, expected %0d", what, addr, resp, expected));
  endtask

  task automatic write_ok(logic [15:0] addr, logic [31:0] data);
    write_expect(addr, data, AXI_RESP_OKAY, "register write");
  endtask

  task automatic read_reg(logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axil_read(addr, data, resp);
    check(resp == AXI_RESP_OKAY, $sformatf("read 0x%04h got resp %0d", addr, resp));
  endtask

  task automatic read_expect(logic [15:0] addr, logic [31:0] expected, string what);
    logic [31:0] data;
    read_reg(addr, data);
    check(data == expected, $sformatf(
          "%s: read 0x%04h = 0x%08h, expected 0x%08h", what, addr, data, expected));
  endtask

  // Behavioural DRAM on the command port
  typedef struct {
    cmd_rd_rsp_t rsp;
    int key;
    longint due;
  } rd_pending_t;

  typedef struct {
    cmd_wr_rsp_t rsp;
    int key;
    bit done;
    longint due;
  } wr_pending_t;

  logic [63:0] mem[logic [AXI_ADDR_W-1:0]];
  axi_resp_e fetch_inject[logic [AXI_ADDR_W-1:0]];
  axi_resp_e record_inject[int];
  // Extra cycles before the B response of a descriptor's record
  int unsigned record_delay[int];
  longint fetch_cycle[logic [AXI_ADDR_W-1:0]];
  rd_pending_t rd_pending[$];
  wr_pending_t wr_pending[$];
  int dram_ready_pct;
  int dram_delay_max;
  bit dram_rd_hold;
  bit dram_rd_req_hold;
  bit dram_wr_rsp_hold;

  function automatic void mem_put_desc(logic [AXI_ADDR_W-1:0] addr, desc_t desc);
    for (int w = 0; w < 8; w++) mem[addr+8*w] = desc[64*w+:64];
  endfunction

  function automatic desc_t mem_get_desc(logic [AXI_ADDR_W-1:0] addr);
    desc_t desc;
    for (int w = 0; w < 8; w++) begin
      desc[64*w+:64] = mem.exists(addr + 8 * w) ? mem[addr+8*w] : 64'hDEAD_BEEF_DEAD_BEEF;
    end
    return desc;
  endfunction

  // Checks one record against the reference state as it is written
  function automatic void record_seen(cmd_wr_req_t req, axi_resp_e resp);
    int unsigned ring;
    int unsigned size;
    int unsigned seq;
    int k;
    logic [AXI_ADDR_W-1:0] expected_addr;
    ring = req.ring;
    size = 1 << ring_size_log2[ring];
    seq = req.record.seq;
    k = key(ring, seq);
    expected_addr = ring_cq_base[ring] + AXI_ADDR_W'(8 * (record_count[ring] % size));
    check(req.record.ring == 2'(ring), "record ring field matches the request");
    check(req.addr == expected_addr, $sformatf(
          "ring %0d record %0d at 0x%010h, expected 0x%010h",
          ring,
          record_count[ring],
          req.addr,
          expected_addr
          ));
    check(record_count[ring] - host_cq_head[ring] < size, $sformatf(
          "ring %0d record %0d overwrites a slot the host has not consumed (CQ_HEAD %0d)",
          ring,
          record_count[ring],
          host_cq_head[ring]
          ));
    check(seq < tail_model[ring], $sformatf("ring %0d record for seq %0d never posted", ring, seq));
    check(req.record.index == 16'(seq), "record index is seq mod 2^16");
    check(!got_status.exists(k), $sformatf("ring %0d seq %0d completes twice", ring, seq));
    check(allowed.exists(k) && allowed[k][req.record.status], $sformatf(
          "ring %0d seq %0d status 0x%02h not expected (allowed mask 0x%04h)",
          ring,
          seq,
          req.record.status,
          allowed.exists(
              k
          ) ? allowed[k] : 0
          ));
    got_status[k]   = int'(req.record.status);
    record_cycle[k] = cycle;
    record_count[ring]++;
    seen_records++;
    last_record_cycle = cycle;
    if (resp == AXI_RESP_OKAY) begin
      mem[req.addr] = req.record;
    end
  endfunction

  always begin : dram
    @(negedge clk);
    if (!rst_n) begin
      rd_pending.delete();
      wr_pending.delete();
    end else begin
      if (cmd_dma_rd_req_valid && cmd_dma_rd_req_ready) begin
        rd_pending_t item;
        tb_body_t body;
        logic [AXI_ADDR_W-1:0] expected_addr;
        item.rsp.ring = cmd_dma_rd_req.ring;
        item.rsp.slot = cmd_dma_rd_req.slot;
        item.rsp.desc = mem_get_desc(cmd_dma_rd_req.addr);
        item.rsp.resp = AXI_RESP_OKAY;
        body = item.rsp.desc.body;
        item.key = key(body.ring, body.seq);
        // The data of an error beat has no meaning, so it is random here with irq set
        if (fetch_inject.exists(cmd_dma_rd_req.addr)) begin
          item.rsp.resp = fetch_inject[cmd_dma_rd_req.addr];
          fetch_inject.delete(cmd_dma_rd_req.addr);
          for (int w = 0; w < DESC_W / 32; w++) item.rsp.desc[32*w+:32] = $urandom();
          item.rsp.desc.ctrl.irq = 1'b1;
        end
        item.due = cycle + $urandom_range(dram_delay_max, 1);
        fetch_cycle[cmd_dma_rd_req.addr] = cycle;
        if (fetch_addr_check_on) begin
          expected_addr = desc_addr(cmd_dma_rd_req.ring, fetch_requests[cmd_dma_rd_req.ring]);
          check(cmd_dma_rd_req.addr == expected_addr, $sformatf(
                "ring %0d descriptor %0d read at 0x%010h, expected 0x%010h",
                cmd_dma_rd_req.ring,
                fetch_requests[cmd_dma_rd_req.ring],
                cmd_dma_rd_req.addr,
                expected_addr
                ));
        end
        fetch_requests[cmd_dma_rd_req.ring]++;
        check(cmd_dma_rd_req.addr[5:0] == 0, "descriptor read is 64-byte aligned");
        rd_pending.push_back(item);
      end
      if (dma_cmd_rd_rsp_valid && dma_cmd_rd_rsp_ready) begin
        read_resp[rd_pending[0].key] = rd_pending[0].rsp.resp;
        read_cycle[rd_pending[0].key] = cycle;
        void'(rd_pending.pop_front());
      end
      if (cmd_dma_wr_req_valid && cmd_dma_wr_req_ready) begin
        wr_pending_t item;
        int ordinal;
        ordinal = key(cmd_dma_wr_req.ring, record_count[cmd_dma_wr_req.ring]);
        item.rsp.ring = cmd_dma_wr_req.ring;
        item.rsp.resp = AXI_RESP_OKAY;
        if (record_inject.exists(ordinal)) begin
          item.rsp.resp = record_inject[ordinal];
        end
        item.key = key(cmd_dma_wr_req.ring, cmd_dma_wr_req.record.seq);
        item.done = posted.exists(item.key) && posted[item.key].ctrl.irq && read_resp.exists(
            item.key) && (read_resp[item.key] == AXI_RESP_OKAY) && (item.rsp.resp == AXI_RESP_OKAY);
        item.due = cycle + $urandom_range(dram_delay_max, 1);
        if (record_delay.exists(item.key)) item.due += record_delay[item.key];
        record_seen(cmd_dma_wr_req, item.rsp.resp);
        wr_pending.push_back(item);
      end
      if (dma_cmd_wr_rsp_valid && dma_cmd_wr_rsp_ready) begin
        answered_cycle[wr_pending[0].key] = cycle;
        if (wr_pending[0].done) done_model[wr_pending[0].rsp.ring] = 1'b1;
        void'(wr_pending.pop_front());
      end
    end
    tick();
    cmd_dma_rd_req_ready = rst_n && !dram_rd_req_hold && ($urandom_range(99) < dram_ready_pct);
    cmd_dma_wr_req_ready = rst_n && ($urandom_range(99) < dram_ready_pct);
    dma_cmd_rd_rsp_valid = rst_n && !dram_rd_hold && (rd_pending.size() > 0) &&
        (rd_pending[0].due <= cycle);
    dma_cmd_rd_rsp = (rd_pending.size() > 0) ? rd_pending[0].rsp : '0;
    dma_cmd_wr_rsp_valid = rst_n && !dram_wr_rsp_hold && (wr_pending.size() > 0) &&
        (wr_pending[0].due <= cycle);
    dma_cmd_wr_rsp = (wr_pending.size() > 0) ? wr_pending[0].rsp : '0;
  end

  // Behavioural engines
  typedef struct {
    job_t   job;
    longint due;
  } engine_job_t;

  engine_job_t engine_jobs[ENGINES][$];
  int engine_ready_pct;
  bit engine_hold[ENGINES];
  bit engine_done_hold[ENGINES];
  int presented[ENGINES];
  // An engine set here takes a job and reports it done in the cycle the job is first offered,
  // so the completion of a job dispatched in cycle T is granted in cycle T + 1
  bit engine_instant[ENGINES];
  bit instant_now[ENGINES];
  bit any_instant;
  bit job_offered_q[ENGINES];
  int unsigned next_cycle_completions;

  function automatic void job_started(int engine, job_t job);
    tb_body_t body;
    int k;
    body = job.desc.body;
    k = key(body.ring, body.seq);
    check(engine_of(job.desc.ctrl.opcode) == engine, $sformatf(
          "opcode %0d reached engine %0d", job.desc.ctrl.opcode, engine));
    check(posted.exists(k) && (posted[k] == job.desc), $sformatf(
          "ring %0d seq %0d job carries the posted descriptor", body.ring, body.seq));
    check(!tag_busy[job.tag], $sformatf("tag %0d issued while in flight", job.tag));
    check(!start_cycle.exists(k), $sformatf("ring %0d seq %0d started twice", body.ring, body.seq));
    if (engine_order_check_on) begin
      check(engine_order[engine].size() > 0 && engine_order[engine][0] == k, $sformatf(
            "engine %0d took ring %0d seq %0d, expected %s", engine, body.ring, body.seq,
            engine_order[engine].size() > 0 ? $sformatf(
            "seq %0d", engine_order[engine][0] & 24'hFF_FFFF) : "nothing"));
      if (engine_order[engine].size() > 0) void'(engine_order[engine].pop_front());
    end
    tag_busy[job.tag] = 1;
    start_cycle[k] = cycle;
    if (sem_check_on) sem_start_check(body.ring, body.seq);
  endfunction

  function automatic void job_finished(job_t job, status_e status);
    tb_body_t body;
    body = job.desc.body;
    tag_busy[job.tag] = 0;
    done_cycle[key(body.ring, body.seq)] = cycle;
    if (status == STATUS_OK) begin
      if (job.desc.sync.signal0.enable) begin
        sem_available[job.desc.sync.signal0.sem] += job.desc.sync.signal0.count;
      end
      if (job.desc.sync.signal1.enable) begin
        sem_available[job.desc.sync.signal1.sem] += job.desc.sync.signal1.count;
      end
    end
  endfunction

  // A descriptor consumed its waits unless it was taken without dispatch
  function automatic bit was_dispatched(int k);
    if (!got_status.exists(k)) return 1;
    return !(got_status[k] inside {STATUS_ABORTED, STATUS_FETCH_SLVERR, STATUS_FETCH_DECERR}) &&
        !(posted.exists(
        k
    ) && head_invalid(
        posted[k]
    ));
  endfunction

  // Waits of a ring up to and including seq on one semaphore
  function automatic int waits_through(int unsigned ring, int unsigned seq, int unsigned sem);
    int total;
    total = 0;
    for (int unsigned s = 0; s <= seq; s++) begin
      desc_t desc;
      if (!was_dispatched(key(ring, s))) continue;
      desc = posted[key(ring, s)];
      if (desc.sync.wait0.enable && desc.sync.wait0.sem == sem) total += desc.sync.wait0.count;
      if (desc.sync.wait1.enable && desc.sync.wait1.sem == sem) total += desc.sync.wait1.count;
    end
    return total;
  endfunction

  // Only the owning ring waits on a semaphore in the random graphs, so everything it has
  // consumed is the waits of its descriptors up to this one.
  function automatic void sem_start_check(int unsigned ring, int unsigned seq);
    desc_t desc;
    desc = posted[key(ring, seq)];
    if (desc.sync.wait0.enable) begin
      check(
          waits_through(ring, seq, desc.sync.wait0.sem) <= sem_available[desc.sync.wait0.sem],
          $sformatf(
          "ring %0d seq %0d started before semaphore %0d allowed it", ring, seq, desc.sync.wait0.sem
          ));
    end
    if (desc.sync.wait1.enable) begin
      check(
          waits_through(ring, seq, desc.sync.wait1.sem) <= sem_available[desc.sync.wait1.sem],
          $sformatf(
          "ring %0d seq %0d started before semaphore %0d allowed it", ring, seq, desc.sync.wait1.sem
          ));
    end
  endfunction

  // A job that its engine refuses stays offered and unchanged until the engine takes it
  bit job_refused[ENGINES];
  job_t job_refused_bus[ENGINES];

  always @(negedge clk) begin
    for (int e = 0; e < ENGINES; e++) begin
      if (job_hold_check_on && rst_n && job_refused[e]) begin
        check(job_valid[e] && (job_bus[e] == job_refused_bus[e]), $sformatf(
              "engine %0d: refused job (tag %0d) withdrawn or changed", e, job_refused_bus[e].tag));
      end
      job_refused[e] = rst_n && job_valid[e] && !job_ready[e];
      job_refused_bus[e] = job_bus[e];
    end
  end

  always begin : engines
    @(negedge clk);
    if (!rst_n) begin
      for (int e = 0; e < ENGINES; e++) begin
        engine_jobs[e].delete();
        presented[e] = -1;
        job_offered_q[e] = 1'b0;
      end
    end else begin
      // Instant engines answer the job on the bus, then the unit's ready settles
      any_instant = 1'b0;
      for (int e = 0; e < ENGINES; e++) begin
        instant_now[e] = 1'b0;
        if (engine_instant[e] && job_valid[e] && (presented[e] < 0)) begin
          tb_body_t body;
          body = job_bus[e].desc.body;
          job_ready[e] = 1'b1;
          done_valid[e] = 1'b1;
          done_bus[e].tag = job_bus[e].tag;
          done_bus[e].status = status_e'(body.status);
          instant_now[e] = 1'b1;
          any_instant = 1'b1;
        end
      end
      if (any_instant) #1;

      for (int e = 0; e < ENGINES; e++) begin
        if (job_valid[e] && job_ready[e]) begin
          engine_job_t item;
          tb_body_t body;
          body = job_bus[e].desc.body;
          item.job = job_bus[e];
          item.due = cycle + body.latency;
          job_started(e, job_bus[e]);
          engine_jobs[e].push_back(item);
          if (instant_now[e]) presented[e] = engine_jobs[e].size() - 1;
        end
        // A job on a bus that was idle in the cycle before was dispatched in that cycle
        if (instant_now[e] && done_ready[e] && !job_offered_q[e]) next_cycle_completions++;
        job_offered_q[e] = job_valid[e];
        if (done_valid[e] && done_ready[e]) begin
          job_finished(engine_jobs[e][presented[e]].job, done_bus[e].status);
          engine_jobs[e].delete(presented[e]);
          presented[e] = -1;
        end
      end
    end
    tick();
    for (int e = 0; e < ENGINES; e++) begin
      job_ready[e] = rst_n && !engine_hold[e] && ($urandom_range(99) < engine_ready_pct);
      if (presented[e] < 0 && rst_n && !engine_done_hold[e]) begin
        int ready_jobs[$];
        ready_jobs.delete();
        for (int i = 0; i < engine_jobs[e].size(); i++) begin
          if (engine_jobs[e][i].due <= cycle) ready_jobs.push_back(i);
        end
        if (ready_jobs.size() > 0) begin
          presented[e] = ready_jobs[$urandom_range(ready_jobs.size()-1)];
        end
      end
      done_valid[e] = rst_n && (presented[e] >= 0);
      if (presented[e] >= 0) begin
        tb_body_t body;
        body = engine_jobs[e][presented[e]].job.desc.body;
        done_bus[e].tag = engine_jobs[e][presented[e]].job.tag;
        done_bus[e].status = status_e'(body.status);
      end else begin
        done_bus[e] = '0;
      end
    end
  end

  // Host ring operations
  task automatic ring_setup(int unsigned ring, int unsigned size_log2);
    ring_place(ring, size_log2, 40'h10_0000_0000 + 40'(ring) * 40'h100_0000,
               40'h20_0000_0000 + 40'(ring) * 40'h100_0000 + 40'h8);
  endtask

  // Ring and completion queue at given addresses
  task automatic ring_place(int unsigned ring, int unsigned size_log2, logic [AXI_ADDR_W-1:0] base,
                            logic [AXI_ADDR_W-1:0] cq_base);
    ring_base[ring] = base;
    ring_cq_base[ring] = cq_base;
    ring_size_log2[ring] = size_log2;
    write_ok(reg_ring(ring, R_BASE_LO), ring_base[ring][31:0]);
    write_ok(reg_ring(ring, R_BASE_HI), 32'(ring_base[ring][39:32]));
    write_ok(reg_ring(ring, R_SIZE), size_log2);
    write_ok(reg_ring(ring, R_CQ_BASE_LO), ring_cq_base[ring][31:0]);
    write_ok(reg_ring(ring, R_CQ_BASE_HI), 32'(ring_cq_base[ring][39:32]));
  endtask

  // Writes a descriptor at the model tail, without the doorbell
  function automatic int unsigned post_desc(int unsigned ring, desc_t desc,
                                            int expected_status = -1);
    int unsigned seq;
    logic [AXI_ADDR_W-1:0] addr;
    tb_body_t body;
    seq = tail_model[ring];
    body = desc.body;
    body.ring = 2'(ring);
    body.seq = seq;
    desc.body = body;
    addr = ring_base[ring] + AXI_ADDR_W'(64 * (seq % (1 << ring_size_log2[ring])));
    mem_put_desc(addr, desc);
    // An injection left by a descriptor that was aborted before its fetch belongs to that one
    if (fetch_inject.exists(addr)) fetch_inject.delete(addr);
    posted[key(ring, seq)] = desc;
    read_resp.delete(key(ring, seq));
    expect_only(ring, seq, (expected_status < 0) ? decode_status(desc
                ) : status_e'(expected_status));
    tail_model[ring]++;
    expected_records++;
    return seq;
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] desc_addr(int unsigned ring, int unsigned seq);
    return ring_base[ring] + AXI_ADDR_W'(64 * (seq % (1 << ring_size_log2[ring])));
  endfunction

  task automatic doorbell(int unsigned ring);
    write_ok(reg_ring(ring, R_TAIL), 32'(tail_model[ring] & 16'hFFFF));
  endtask

  function automatic desc_t job(
      logic [3:0] opcode, int unsigned latency, status_e status = STATUS_OK, logic irq = 1'b0,
      sem_ref_t wait0 = '0, sem_ref_t wait1 = '0, sem_ref_t signal0 = '0, sem_ref_t signal1 = '0);
    return make_desc(opcode, irq, wait0, wait1, signal0, signal1, 0, 0, status, latency);
  endfunction

  task automatic wait_records(int unsigned count, int unsigned limit = 20000);
    int unsigned waited;
    waited = 0;
    while (seen_records < count && waited < limit) begin
      tick();
      waited++;
    end
    check(seen_records >= count, $sformatf("%0d records seen, expected %0d", seen_records, count));
  endtask

  // Consumes every record written so far
  task automatic consume_all(int unsigned ring);
    logic [31:0] cq_tail;
    read_reg(reg_ring(ring, R_CQ_TAIL), cq_tail);
    host_cq_head[ring] = cq_tail[15:0];
    write_ok(reg_ring(ring, R_CQ_HEAD), cq_tail);
  endtask

  task automatic sem_write(int unsigned sem, int delta, logic [1:0] expected, string what);
    write_expect(reg_sem(sem), 32'(delta), expected, what);
  endtask

  task automatic sem_expect(int unsigned sem, int value, string what);
    read_expect(reg_sem(sem), 32'(value), what);
  endtask

  task automatic status_expect(int unsigned ring, int unsigned seq, status_e status);
    int k;
    k = key(ring, seq);
    check(got_status.exists(k) && got_status[k] == int'(status), $sformatf(
          "ring %0d seq %0d completed with 0x%02h, expected 0x%02h",
          ring,
          seq,
          got_status.exists(
              k
          ) ? got_status[k] : -1,
          status
          ));
  endtask

  task automatic ring_status_expect(int unsigned ring, logic halted, logic aborting, logic empty,
                                    int unsigned error_count);
    poll_reg(reg_ring(ring, R_STATUS), 32'hFFFF_FFFF, {
             16'b0, 8'(error_count), 5'b0, empty, aborting, halted}, $sformatf(
             "RING_STATUS of ring %0d", ring), 100);
  endtask

  task automatic all_records_check();
    foreach (posted[k]) begin
      check(got_status.exists(k), $sformatf(
            "ring %0d seq %0d never completed", k >> KEY_RING_SHIFT, k & 24'hFF_FFFF));
    end
  endtask

  // Done bits of IRQ_STATUS against the model, once the records in question are answered
  task automatic done_expect(string what);
    logic [31:0] data;
    read_reg(REG_IRQ_STATUS, data);
    check(data[RINGS-1:0] == done_model, $sformatf(
          "%s: IRQ_STATUS done bits %04b, model %04b", what, data[RINGS-1:0], done_model));
  endtask

  task automatic irq_clear(logic [31:0] bits);
    write_ok(REG_IRQ_STATUS, bits);
    done_model &= ~bits[RINGS-1:0];
  endtask

  task automatic wait_answered(int unsigned ring, int unsigned seq, int unsigned limit = 5000);
    int unsigned waited;
    waited = 0;
    while (!answered_cycle.exists(
        key(ring, seq)
    ) && waited < limit) begin
      tick();
      waited++;
    end
    check(answered_cycle.exists(key(ring, seq)), $sformatf(
          "ring %0d seq %0d record answered", ring, seq));
  endtask

  `include "tb_cmd_tests.svh"

  // Main
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    host_lock = new(1);
    checks = 0;
    errors = 0;
    host_gap_max = 2;
    dram_ready_pct = 80;
    dram_delay_max = 10;
    dram_rd_hold = 1'b0;
    dram_rd_req_hold = 1'b0;
    dram_wr_rsp_hold = 1'b0;
    error_tag = "";
    engine_ready_pct = 80;
    release_cycle = 1'b0;
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_bready = 1'b0;
    s_axil_rready = 1'b0;
    s_axil_awaddr = '0;
    s_axil_araddr = '0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_awprot = '0;
    s_axil_arprot = '0;
    cmd_dma_rd_req_ready = 1'b0;
    cmd_dma_wr_req_ready = 1'b0;
    dma_cmd_rd_rsp_valid = 1'b0;
    dma_cmd_wr_rsp_valid = 1'b0;
    dma_cmd_rd_rsp = '0;
    dma_cmd_wr_rsp = '0;
    job_ready = '0;
    done_valid = '0;
    for (int e = 0; e < ENGINES; e++) begin
      done_bus[e] = '0;
      engine_hold[e] = 0;
      engine_done_hold[e] = 0;
      engine_instant[e] = 0;
      job_offered_q[e] = 0;
      presented[e] = -1;
    end
    next_cycle_completions = 0;
    pwr_cmd_stop = 1'b0;
    pwr_cmd_axil_close = 1'b0;
    engine_cmd_busy = '0;
    opf_cmd_busy = 1'b0;
    opf_cmd_macs = '0;
    pwr_cmd_status = 16'h1F02;
    model_reset();
    $display("tb_cmd seed=%0d", seed);

    run_tests();

    // Every error has printed its own message, so the FAIL line is a plain one
    if (checks == 0) begin
      $fatal(1, "FAIL cmd seed=%0d: no checks ran", seed);
    end
    if (errors != 0) begin
      $display("FAIL cmd seed=%0d checks=%0d errors=%0d", seed, checks, errors);
    end else begin
      $display("PASS cmd seed=%0d checks=%0d", seed, checks);
    end
    $finish;
  end

endmodule
