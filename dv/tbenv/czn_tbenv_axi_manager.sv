// Behavioural AXI4 manager that checks the DRAM model against its own byte image
module czn_tbenv_axi_manager #(
  parameter int DATA_W = 256,
  parameter int ID_W = 4,
  parameter int ADDR_W = 40
) (
  input  logic                clk,
  input  logic                rst_n,

  output logic [ID_W-1:0]     m_axi_awid,
  output logic [ADDR_W-1:0]   m_axi_awaddr,
  output logic [7:0]          m_axi_awlen,
  output logic [2:0]          m_axi_awsize,
  output logic [1:0]          m_axi_awburst,
  output logic                m_axi_awlock,
  output logic [3:0]          m_axi_awcache,
  output logic [2:0]          m_axi_awprot,
  output logic [3:0]          m_axi_awqos,
  output logic                m_axi_awvalid,
  input  logic                m_axi_awready,

  output logic [DATA_W-1:0]   m_axi_wdata,
  output logic [DATA_W/8-1:0] m_axi_wstrb,
  output logic                m_axi_wlast,
  output logic                m_axi_wvalid,
  input  logic                m_axi_wready,

  input  logic [ID_W-1:0]     m_axi_bid,
  input  logic [1:0]          m_axi_bresp,
  input  logic                m_axi_bvalid,
  output logic                m_axi_bready,

  output logic [ID_W-1:0]     m_axi_arid,
  output logic [ADDR_W-1:0]   m_axi_araddr,
  output logic [7:0]          m_axi_arlen,
  output logic [2:0]          m_axi_arsize,
  output logic [1:0]          m_axi_arburst,
  output logic                m_axi_arlock,
  output logic [3:0]          m_axi_arcache,
  output logic [2:0]          m_axi_arprot,
  output logic [3:0]          m_axi_arqos,
  output logic                m_axi_arvalid,
  input  logic                m_axi_arready,

  input  logic [ID_W-1:0]     m_axi_rid,
  input  logic [DATA_W-1:0]   m_axi_rdata,
  input  logic [1:0]          m_axi_rresp,
  input  logic                m_axi_rlast,
  input  logic                m_axi_rvalid,
  output logic                m_axi_rready
);
  timeunit 1ns;
  timeprecision 1ps;

  localparam int BYTES = DATA_W / 8;
  localparam int SIZE_LOG2 = $clog2(BYTES);
  localparam int IDS = 2 ** ID_W;

  typedef logic [ADDR_W-1:0] addr_t;

  typedef struct {
    logic [ID_W-1:0] id;
    addr_t           addr;
    logic [7:0]      len;
    logic [1:0]      resp;
    longint unsigned order;
    longint unsigned issued;
  } request_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [BYTES-1:0]  strb;
    logic              last;
  } beat_t;

  typedef struct {
    addr_t      lo;
    addr_t      hi;
    logic [1:0] resp;
    bit         on_read;
    bit         on_write;
  } fault_t;

  // Expected image, from writes answered OKAY only
  logic [7:0] image[addr_t];
  fault_t faults[$];

  typedef struct {
    addr_t      addr;
    logic [7:0] value;
  } byte_write_t;

  // Pending bytes of each write, committed on its B
  byte_write_t write_bytes[longint unsigned][$];

  request_t aw_queue[$];
  beat_t w_queue[$];
  request_t ar_queue[$];
  request_t writes_open[IDS][$];
  request_t reads_open[IDS][$];
  int unsigned r_beat[IDS];
  longint unsigned next_order;

  int unsigned valid_delay_pct;
  int unsigned ready_delay_pct;

  int unsigned checks;
  int unsigned errors;
  int unsigned overtakes;
  int unsigned error_responses;
  int unsigned reads_done;
  int unsigned writes_done;

  // Observed timing: shortest address-to-response time, and cycles the subordinate held us up
  longint unsigned cycle;
  longint unsigned min_read_latency = '1;
  longint unsigned min_write_latency = '1;
  int unsigned aw_stalls;
  int unsigned w_stalls;
  int unsigned ar_stalls;
  int unsigned r_gaps;

  function automatic void add_fault(addr_t lo, addr_t hi, logic [1:0] resp, string dir);
    fault_t fault;
    fault.lo = lo;
    fault.hi = hi;
    fault.resp = resp;
    fault.on_read = (dir == "R") || (dir == "RW");
    fault.on_write = (dir == "W") || (dir == "RW");
    faults.push_back(fault);
  endfunction

  function automatic void clear_faults();
    faults.delete();
  endfunction

  function automatic logic [1:0] expected_resp(addr_t addr, logic [7:0] len, bit is_write);
    addr_t last;
    last = ((addr >> SIZE_LOG2) << SIZE_LOG2) + ((addr_t'(len) + 1) << SIZE_LOG2) - 1;
    foreach (faults[i]) begin
      if ((is_write ? faults[i].on_write : faults[i].on_read) &&
          addr <= faults[i].hi && last >= faults[i].lo) begin
        return faults[i].resp;
      end
    end
    return 2'b00;
  endfunction

  function automatic bit idle();
    int open;
    open = aw_queue.size() + w_queue.size() + ar_queue.size();
    for (int id = 0; id < IDS; id++) open += writes_open[id].size() + reads_open[id].size();
    return open == 0;
  endfunction

  function automatic int unsigned outstanding();
    int unsigned open;
    open = 0;
    for (int id = 0; id < IDS; id++) open += writes_open[id].size() + reads_open[id].size();
    return open;
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("czn_tbenv_axi_manager: %s", message);
  endfunction

  // Queue a write of random bytes, with random strobes when partial is set
  function automatic void write(logic [ID_W-1:0] id, addr_t addr, logic [7:0] len, bit partial);
    request_t request;
    beat_t beat;
    addr_t beat_base;
    addr_t byte_addr;
    byte_write_t written;
    request.id = id;
    request.addr = addr;
    request.len = len;
    request.resp = expected_resp(addr, len, 1'b1);
    request.order = next_order++;
    for (int b = 0; b <= int'(len); b++) begin
      beat_base = ((addr >> SIZE_LOG2) << SIZE_LOG2) + addr_t'(b * BYTES);
      for (int lane = 0; lane < BYTES; lane++) begin
        byte_addr = beat_base + addr_t'(lane);
        beat.data[8*lane+:8] = 8'($urandom);
        beat.strb[lane] = (byte_addr >= addr) && (!partial || $urandom_range(3) != 0);
        if (beat.strb[lane]) begin
          written.addr = byte_addr;
          written.value = beat.data[8*lane+:8];
          write_bytes[request.order].push_back(written);
        end
      end
      beat.last = (b == int'(len));
      w_queue.push_back(beat);
    end
    aw_queue.push_back(request);
    writes_open[id].push_back(request);
  endfunction

  function automatic void read(logic [ID_W-1:0] id, addr_t addr, logic [7:0] len);
    request_t request;
    request.id = id;
    request.addr = addr;
    request.len = len;
    request.resp = expected_resp(addr, len, 1'b0);
    request.order = next_order++;
    ar_queue.push_back(request);
    reads_open[id].push_back(request);
  endfunction

  function automatic void stamp_issue(longint unsigned order, bit is_write);
    for (int id = 0; id < IDS; id++) begin
      if (is_write) begin
        for (int i = 0; i < writes_open[id].size(); i++) begin
          if (writes_open[id][i].order == order) writes_open[id][i].issued = cycle;
        end
      end else begin
        for (int i = 0; i < reads_open[id].size(); i++) begin
          if (reads_open[id][i].order == order) reads_open[id][i].issued = cycle;
        end
      end
    end
  endfunction

  // Another ID has an older request still open
  function automatic bit older_open(request_t request, bit for_read);
    for (int id = 0; id < IDS; id++) begin
      if (id == int'(request.id)) continue;
      if (for_read && reads_open[id].size() > 0 && reads_open[id][0].order < request.order) return 1;
      if (!for_read && writes_open[id].size() > 0 && writes_open[id][0].order < request.order) return 1;
    end
    return 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_queue.delete();
      w_queue.delete();
      ar_queue.delete();
      write_bytes.delete();
      for (int id = 0; id < IDS; id++) begin
        writes_open[id].delete();
        reads_open[id].delete();
        r_beat[id] = 0;
      end
      m_axi_awvalid <= 1'b0;
      m_axi_wvalid <= 1'b0;
      m_axi_arvalid <= 1'b0;
      m_axi_bready <= 1'b0;
      m_axi_rready <= 1'b0;
    end else begin
      request_t request;
      addr_t beat_base;
      logic [7:0] expected;
      byte_write_t pending[$];

      cycle++;
      if (m_axi_awvalid && !m_axi_awready) aw_stalls++;
      if (m_axi_wvalid && !m_axi_wready) w_stalls++;
      if (m_axi_arvalid && !m_axi_arready) ar_stalls++;
      if (m_axi_rready && !m_axi_rvalid && reads_open[m_axi_rid].size() > 0 && r_beat[m_axi_rid] > 0) begin
        r_gaps++;
      end

      // Write address
      if (m_axi_awvalid && m_axi_awready) begin
        request = aw_queue.pop_front();
        stamp_issue(request.order, 1'b1);
      end
      if (!m_axi_awvalid || m_axi_awready) begin
        if (aw_queue.size() > 0 && $urandom_range(99) >= valid_delay_pct) begin
          m_axi_awvalid <= 1'b1;
          m_axi_awid <= aw_queue[0].id;
          m_axi_awaddr <= aw_queue[0].addr;
          m_axi_awlen <= aw_queue[0].len;
        end else begin
          m_axi_awvalid <= 1'b0;
        end
      end

      // Write data
      if (m_axi_wvalid && m_axi_wready) void'(w_queue.pop_front());
      if (!m_axi_wvalid || m_axi_wready) begin
        if (w_queue.size() > 0 && $urandom_range(99) >= valid_delay_pct) begin
          m_axi_wvalid <= 1'b1;
          m_axi_wdata <= w_queue[0].data;
          m_axi_wstrb <= w_queue[0].strb;
          m_axi_wlast <= w_queue[0].last;
        end else begin
          m_axi_wvalid <= 1'b0;
        end
      end

      // Read address
      if (m_axi_arvalid && m_axi_arready) begin
        request = ar_queue.pop_front();
        stamp_issue(request.order, 1'b0);
      end
      if (!m_axi_arvalid || m_axi_arready) begin
        if (ar_queue.size() > 0 && $urandom_range(99) >= valid_delay_pct) begin
          m_axi_arvalid <= 1'b1;
          m_axi_arid <= ar_queue[0].id;
          m_axi_araddr <= ar_queue[0].addr;
          m_axi_arlen <= ar_queue[0].len;
        end else begin
          m_axi_arvalid <= 1'b0;
        end
      end

      // Write response against the oldest write of its ID
      if (m_axi_bvalid && m_axi_bready) begin
        checks++;
        if (writes_open[m_axi_bid].size() == 0) begin
          fail($sformatf("B for ID %0d with no write open", m_axi_bid));
        end else begin
          request = writes_open[m_axi_bid].pop_front();
          if (cycle - request.issued < min_write_latency) min_write_latency = cycle - request.issued;
          if (older_open(request, 1'b0)) overtakes++;
          if (m_axi_bresp != request.resp) begin
            fail($sformatf("B ID %0d at %h: resp %0d, expected %0d", request.id, request.addr,
                           m_axi_bresp, request.resp));
          end
          if (request.resp != 2'b00) error_responses++;
          if (request.resp == 2'b00 && write_bytes.exists(request.order)) begin
            pending = write_bytes[request.order];
            foreach (pending[i]) image[pending[i].addr] = pending[i].value;
          end
          write_bytes.delete(request.order);
          writes_done++;
        end
      end

      // Read data against the image, beat by beat
      if (m_axi_rvalid && m_axi_rready) begin
        checks++;
        if (reads_open[m_axi_rid].size() == 0) begin
          fail($sformatf("R beat for ID %0d with no read open", m_axi_rid));
        end else begin
          request = reads_open[m_axi_rid][0];
          if (r_beat[request.id] == 0 && cycle - request.issued < min_read_latency) begin
            min_read_latency = cycle - request.issued;
          end
          if (m_axi_rresp != request.resp) begin
            fail($sformatf("R ID %0d at %h beat %0d: resp %0d, expected %0d", request.id,
                           request.addr, r_beat[request.id], m_axi_rresp, request.resp));
          end
          if (m_axi_rlast != (r_beat[request.id] == int'(request.len))) begin
            fail($sformatf("R ID %0d at %h: rlast %0d on beat %0d of %0d", request.id,
                           request.addr, m_axi_rlast, r_beat[request.id], request.len + 1));
          end
          if (request.resp == 2'b00) begin
            beat_base = ((request.addr >> SIZE_LOG2) << SIZE_LOG2) +
                        addr_t'(r_beat[request.id] * BYTES);
            for (int lane = 0; lane < BYTES; lane++) begin
              if (beat_base + addr_t'(lane) < request.addr) continue;
              expected = image.exists(beat_base + addr_t'(lane)) ?
                         image[beat_base + addr_t'(lane)] : 8'h00;
              if (m_axi_rdata[8*lane+:8] !== expected) begin
                fail($sformatf("R ID %0d byte %h: %h, expected %h", request.id,
                               beat_base + addr_t'(lane), m_axi_rdata[8*lane+:8], expected));
              end
            end
          end
          r_beat[request.id]++;
          if (m_axi_rlast || r_beat[request.id] > int'(request.len)) begin
            if (older_open(request, 1'b1)) overtakes++;
            if (request.resp != 2'b00) error_responses++;
            void'(reads_open[m_axi_rid].pop_front());
            r_beat[request.id] = 0;
            reads_done++;
          end
        end
      end

      m_axi_bready <= $urandom_range(99) >= ready_delay_pct;
      m_axi_rready <= $urandom_range(99) >= ready_delay_pct;
    end
  end

  assign m_axi_awsize = 3'(SIZE_LOG2);
  assign m_axi_awburst = 2'b01;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'b000;
  assign m_axi_awqos = 4'b0000;
  assign m_axi_arsize = 3'(SIZE_LOG2);
  assign m_axi_arburst = 2'b01;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = 3'b000;
  assign m_axi_arqos = 4'b0000;

endmodule
