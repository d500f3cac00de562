// AXI4-Lite host for register access from benches
module czn_tb_axil_host #(
  parameter int ADDR_W = 16,
  parameter int DATA_W = 32,
  parameter int MAX_DELAY = 3,
  parameter int TIMEOUT_CYCLES = 2000
) (
  input  logic                clk,
  input  logic                rst_n,

  output logic [ADDR_W-1:0]   m_axil_awaddr,
  output logic [2:0]          m_axil_awprot,
  output logic                m_axil_awvalid,
  input  logic                m_axil_awready,
  output logic [DATA_W-1:0]   m_axil_wdata,
  output logic [DATA_W/8-1:0] m_axil_wstrb,
  output logic                m_axil_wvalid,
  input  logic                m_axil_wready,
  input  logic [1:0]          m_axil_bresp,
  input  logic                m_axil_bvalid,
  output logic                m_axil_bready,
  output logic [ADDR_W-1:0]   m_axil_araddr,
  output logic [2:0]          m_axil_arprot,
  output logic                m_axil_arvalid,
  input  logic                m_axil_arready,
  input  logic [DATA_W-1:0]   m_axil_rdata,
  input  logic [1:0]          m_axil_rresp,
  input  logic                m_axil_rvalid,
  output logic                m_axil_rready
);
  timeunit 1ns;
  timeprecision 1ps;

  // Random gaps between channels, 0 turns them off
  bit random_delays = 1'b1;

  // Set around a deliberate reset: new calls return at once and cut-off accesses are not errors
  bit hold_off;
  int unsigned reset_cuts;

  int unsigned checks;
  int unsigned errors;
  int unsigned writes_done;
  int unsigned reads_done;

  bit write_busy;
  bit read_busy;

  assign m_axil_awprot = 3'b000;
  assign m_axil_arprot = 3'b000;

  // Handshake outputs are forced low in reset. A task cut off by reset clears its own.
  logic aw_valid;
  logic w_valid;
  logic b_ready;
  logic ar_valid;
  logic r_ready;

  initial begin
    aw_valid = 1'b0;
    w_valid = 1'b0;
    b_ready = 1'b0;
    ar_valid = 1'b0;
    r_ready = 1'b0;
  end

  assign m_axil_awvalid = aw_valid && rst_n;
  assign m_axil_wvalid = w_valid && rst_n;
  assign m_axil_bready = b_ready && rst_n;
  assign m_axil_arvalid = ar_valid && rst_n;
  assign m_axil_rready = r_ready && rst_n;

  function automatic int unsigned delay();
    return random_delays ? $urandom_range(MAX_DELAY) : 0;
  endfunction

  // Start on a clock edge. Coming out of reset that is the first edge that sees rst_n high, so
  // VALID can rise in the first cycle after release but never in the cycle of release.
  task automatic start_edge();
    if (rst_n) begin
      @(posedge clk);
    end else begin
      while (!rst_n) @(posedge clk);
    end
  endtask

  task automatic idle_cycles(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic send_aw(logic [ADDR_W-1:0] addr, int unsigned lead, output bit ok);
    int unsigned waited;
    idle_cycles(lead);
    m_axil_awaddr <= addr;
    aw_valid <= 1'b1;
    waited = 0;
    ok = 1'b0;
    do begin
      @(posedge clk);
      waited++;
    end while (rst_n && !m_axil_awready && waited < TIMEOUT_CYCLES);
    ok = rst_n && m_axil_awready;
    aw_valid <= 1'b0;
  endtask

  task automatic send_w(logic [DATA_W-1:0] data, logic [DATA_W/8-1:0] strb, int unsigned lead,
                        output bit ok);
    int unsigned waited;
    idle_cycles(lead);
    m_axil_wdata <= data;
    m_axil_wstrb <= strb;
    w_valid <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (rst_n && !m_axil_wready && waited < TIMEOUT_CYCLES);
    ok = rst_n && m_axil_wready;
    w_valid <= 1'b0;
  endtask

  // Response channel, with ready raised before or after valid
  task automatic take_response(bit is_read, output logic [DATA_W-1:0] data,
                               output logic [1:0] resp, output bit ok);
    int unsigned waited;
    idle_cycles(delay());
    if (is_read) r_ready <= 1'b1;
    else b_ready <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (rst_n && !(is_read ? m_axil_rvalid : m_axil_bvalid) && waited < TIMEOUT_CYCLES);
    ok = rst_n && (is_read ? m_axil_rvalid : m_axil_bvalid);
    data = m_axil_rdata;
    resp = is_read ? m_axil_rresp : m_axil_bresp;
    if (is_read) r_ready <= 1'b0;
    else b_ready <= 1'b0;
  endtask

  function automatic void fail(string message);
    errors++;
    $error("czn_tb_axil_host: %s", message);
  endfunction

  // Write with byte strobes; AW and W go in either order or together
  task automatic write_strobe(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                              input logic [DATA_W/8-1:0] strb, output logic [1:0] resp,
                              output bit ok);
    write_lead(addr, data, strb, delay(), delay(), resp, ok);
  endtask

  // Write whose AW and W are presented aw_lead and w_lead cycles after the first edge
  task automatic write_lead(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                            input logic [DATA_W/8-1:0] strb, input int unsigned aw_lead,
                            input int unsigned w_lead, output logic [1:0] resp, output bit ok);
    bit aw_ok;
    bit w_ok;
    bit b_ok;
    logic [DATA_W-1:0] unused;
    ok = 1'b0;
    resp = 2'bxx;
    if (hold_off) return;
    wait (!write_busy);
    write_busy = 1'b1;
    start_edge();
    fork
      send_aw(addr, aw_lead, aw_ok);
      send_w(data, strb, w_lead, w_ok);
    join
    b_ok = 1'b0;
    resp = 2'bxx;
    if (aw_ok && w_ok) take_response(1'b0, unused, resp, b_ok);
    ok = aw_ok && w_ok && b_ok;
    writes_done++;
    write_busy = 1'b0;
  endtask

  task automatic write(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                       input logic [1:0] expected_resp);
    logic [1:0] resp;
    bit ok;
    write_strobe(addr, data, '1, resp, ok);
    if (!ok && (hold_off || !rst_n)) begin
      reset_cuts++;
      return;
    end
    checks++;
    if (!ok) begin
      fail($sformatf("write %h = %h got no response", addr, data));
    end else if (resp !== expected_resp) begin
      fail($sformatf("write %h = %h answered %0d, expected %0d", addr, data, resp,
                     expected_resp));
    end
  endtask

  task automatic read(input logic [ADDR_W-1:0] addr, output logic [DATA_W-1:0] data,
                      output logic [1:0] resp);
    bit ar_ok;
    bit r_ok;
    int unsigned waited;
    data = 'x;
    resp = 2'bxx;
    if (hold_off) return;
    wait (!read_busy);
    read_busy = 1'b1;
    start_edge();
    idle_cycles(delay());
    m_axil_araddr <= addr;
    ar_valid <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (rst_n && !m_axil_arready && waited < TIMEOUT_CYCLES);
    ar_ok = rst_n && m_axil_arready;
    ar_valid <= 1'b0;
    r_ok = 1'b0;
    if (ar_ok) take_response(1'b1, data, resp, r_ok);
    if (!(ar_ok && r_ok) && (hold_off || !rst_n)) reset_cuts++;
    else if (!(ar_ok && r_ok)) fail($sformatf("read %h got no response", addr));
    reads_done++;
    read_busy = 1'b0;
  endtask

  // Register port of the block
  a_idle_in_reset: assert property (@(posedge clk)
    (!rst_n || $rose(rst_n)) |->
      !(m_axil_awready || m_axil_wready || m_axil_bvalid || m_axil_arready || m_axil_rvalid))
  else $error("czn_tb_axil_host: READY or VALID asserted in reset");

  a_b_stable: assert property (@(posedge clk) disable iff (!rst_n)
    m_axil_bvalid && !m_axil_bready |=> m_axil_bvalid && $stable(m_axil_bresp))
  else $error("czn_tb_axil_host: B changed before bready");

  a_r_stable: assert property (@(posedge clk) disable iff (!rst_n)
    m_axil_rvalid && !m_axil_rready |=> m_axil_rvalid && $stable({m_axil_rdata, m_axil_rresp}))
  else $error("czn_tb_axil_host: R changed before rready");

  a_known: assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({m_axil_awready, m_axil_wready, m_axil_bvalid, m_axil_arready, m_axil_rvalid}))
  else $error("czn_tb_axil_host: handshake input unknown");

endmodule
