// Start from unknown values, then reset: every control output must be known and quiet
module tb_netlist_reset;
  timeunit 1ns;
  timeprecision 1ps;

  localparam int DATA_W = 256;
  localparam int RESET_CYCLES = 8;
  localparam int AFTER_CYCLES = 64;

  logic                clk;
  logic                rst_n;
  int unsigned         checks;
  int unsigned         failures;

  logic [        15:0] axil_awaddr;
  logic [         2:0] axil_awprot;
  logic                axil_awvalid;
  logic                axil_awready;
  logic [        31:0] axil_wdata;
  logic [         3:0] axil_wstrb;
  logic                axil_wvalid;
  logic                axil_wready;
  logic [         1:0] axil_bresp;
  logic                axil_bvalid;
  logic                axil_bready;
  logic [        15:0] axil_araddr;
  logic [         2:0] axil_arprot;
  logic                axil_arvalid;
  logic                axil_arready;
  logic [        31:0] axil_rdata;
  logic [         1:0] axil_rresp;
  logic                axil_rvalid;
  logic                axil_rready;

  logic [         3:0] awid;
  logic [        39:0] awaddr;
  logic [         7:0] awlen;
  logic [         2:0] awsize;
  logic [         1:0] awburst;
  logic                awlock;
  logic [         3:0] awcache;
  logic [         2:0] awprot;
  logic [         3:0] awqos;
  logic                awvalid;
  logic                awready;
  logic [  DATA_W-1:0] wdata;
  logic [DATA_W/8-1:0] wstrb;
  logic                wlast;
  logic                wvalid;
  logic                wready;
  logic [         3:0] bid;
  logic [         1:0] bresp;
  logic                bvalid;
  logic                bready;
  logic [         3:0] arid;
  logic [        39:0] araddr;
  logic [         7:0] arlen;
  logic [         2:0] arsize;
  logic [         1:0] arburst;
  logic                arlock;
  logic [         3:0] arcache;
  logic [         2:0] arprot;
  logic [         3:0] arqos;
  logic                arvalid;
  logic                arready;
  logic [         3:0] rid;
  logic [  DATA_W-1:0] rdata;
  logic [         1:0] rresp;
  logic                rlast;
  logic                rvalid;
  logic                rready;

  logic                irq_done;
  logic                irq_error;
  logic                qreq_n;
  logic                qaccept_n;
  logic                qdeny;
  logic                qactive;

  // Clock, 400 MHz
  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  czn_npu_small dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (axil_awaddr),
      .s_axil_awprot (axil_awprot),
      .s_axil_awvalid(axil_awvalid),
      .s_axil_awready(axil_awready),
      .s_axil_wdata  (axil_wdata),
      .s_axil_wstrb  (axil_wstrb),
      .s_axil_wvalid (axil_wvalid),
      .s_axil_wready (axil_wready),
      .s_axil_bresp  (axil_bresp),
      .s_axil_bvalid (axil_bvalid),
      .s_axil_bready (axil_bready),
      .s_axil_araddr (axil_araddr),
      .s_axil_arprot (axil_arprot),
      .s_axil_arvalid(axil_arvalid),
      .s_axil_arready(axil_arready),
      .s_axil_rdata  (axil_rdata),
      .s_axil_rresp  (axil_rresp),
      .s_axil_rvalid (axil_rvalid),
      .s_axil_rready (axil_rready),
      .m_axi_awid    (awid),
      .m_axi_awaddr  (awaddr),
      .m_axi_awlen   (awlen),
      .m_axi_awsize  (awsize),
      .m_axi_awburst (awburst),
      .m_axi_awlock  (awlock),
      .m_axi_awcache (awcache),
      .m_axi_awprot  (awprot),
      .m_axi_awqos   (awqos),
      .m_axi_awvalid (awvalid),
      .m_axi_awready (awready),
      .m_axi_wdata   (wdata),
      .m_axi_wstrb   (wstrb),
      .m_axi_wlast   (wlast),
      .m_axi_wvalid  (wvalid),
      .m_axi_wready  (wready),
      .m_axi_bid     (bid),
      .m_axi_bresp   (bresp),
      .m_axi_bvalid  (bvalid),
      .m_axi_bready  (bready),
      .m_axi_arid    (arid),
      .m_axi_araddr  (araddr),
      .m_axi_arlen   (arlen),
      .m_axi_arsize  (arsize),
      .m_axi_arburst (arburst),
      .m_axi_arlock  (arlock),
      .m_axi_arcache (arcache),
      .m_axi_arprot  (arprot),
      .m_axi_arqos   (arqos),
      .m_axi_arvalid (arvalid),
      .m_axi_arready (arready),
      .m_axi_rid     (rid),
      .m_axi_rdata   (rdata),
      .m_axi_rresp   (rresp),
      .m_axi_rlast   (rlast),
      .m_axi_rvalid  (rvalid),
      .m_axi_rready  (rready),
      .irq_done      (irq_done),
      .irq_error     (irq_error),
      .qreq_n        (qreq_n),
      .qaccept_n     (qaccept_n),
      .qdeny         (qdeny),
      .qactive       (qactive)
  );

  // Control outputs
  logic [14:0] control;
  logic [9:0] handshake;
  logic [1:0] interrupts;

  assign handshake = {
    axil_awready, axil_wready, axil_bvalid, axil_arready, axil_rvalid,
    awvalid, wvalid, bready, arvalid, rready
  };
  assign interrupts = {irq_done, irq_error};
  assign control = {handshake, interrupts, qaccept_n, qdeny, qactive};

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      failures++;
      $error("tb_netlist_reset: %s", what);
    end
  endfunction

  // Inputs of a quiet system: no host request, no DRAM response, no Q-Channel request
  initial begin
    {axil_awaddr, axil_awprot, axil_awvalid, axil_wdata, axil_wstrb, axil_wvalid} = '0;
    {axil_bready, axil_araddr, axil_arprot, axil_arvalid, axil_rready} = '0;
    {awready, wready, bid, bresp, bvalid, arready} = '0;
    {rid, rdata, rresp, rlast, rvalid} = '0;
    qreq_n = 1'b1;
  end

  // The first edge of rst_n comes after some clock edges have seen unknown state
  initial begin
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    #0.3 rst_n = 1'b0;
    repeat (RESET_CYCLES) begin
      @(posedge clk);
      #0.2;
      check(!$isunknown(control), $sformatf("unknown control output in reset: %b", control));
      check(handshake === '0 && interrupts === '0,
            $sformatf("VALID, READY or interrupt high in reset: %b %b", handshake, interrupts));
    end
    #0.1 rst_n = 1'b1;

    // The release edge: still nothing accepted or offered
    @(posedge clk);
    #0.2;
    check(!$isunknown(control), $sformatf("unknown control output at release: %b", control));
    check(handshake === '0 && interrupts === '0,
          $sformatf("VALID, READY or interrupt high at release: %b %b", handshake, interrupts));

    repeat (AFTER_CYCLES) begin
      @(posedge clk);
      #0.2;
      check(!$isunknown(control), $sformatf("unknown control output after reset: %b", control));
      check(interrupts === '0, "interrupt raised with no job");
      check({awvalid, wvalid, arvalid} === '0, "AXI request with no job");
    end

    if (failures == 0 && checks > 0) begin
      $display("PASS netlist_reset seed=0 checks=%0d", checks);
    end else begin
      $error("FAIL netlist_reset seed=0 checks=%0d failures=%0d", checks, failures);
    end
    $finish;
  end

endmodule
