// Small AXI4-Lite register file standing in for the block's registers
module czn_tbenv_reg_responder (
  input  logic        clk,
  input  logic        rst_n,

  input  logic [15:0] s_axil_awaddr,
  input  logic [2:0]  s_axil_awprot,
  input  logic        s_axil_awvalid,
  output logic        s_axil_awready,
  input  logic [31:0] s_axil_wdata,
  input  logic [3:0]  s_axil_wstrb,
  input  logic        s_axil_wvalid,
  output logic        s_axil_wready,
  output logic [1:0]  s_axil_bresp,
  output logic        s_axil_bvalid,
  input  logic        s_axil_bready,
  input  logic [15:0] s_axil_araddr,
  input  logic [2:0]  s_axil_arprot,
  input  logic        s_axil_arvalid,
  output logic        s_axil_arready,
  output logic [31:0] s_axil_rdata,
  output logic [1:0]  s_axil_rresp,
  output logic        s_axil_rvalid,
  input  logic        s_axil_rready,

  output logic        irq_done,
  output logic        irq_error
);
  timeunit 1ns;
  timeprecision 1ps;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  int unsigned stall_pct = 30;

  // Register state. The bench moves cq_tail and irq_status as its stand-in device.
  logic [31:0] ring_regs[4][16];
  logic [15:0] cq_tail[4];
  logic [7:0] irq_status;
  logic [7:0] irq_enable;
  int unsigned writes;
  int unsigned reads;

  logic        aw_held;
  logic [15:0] aw_addr;
  logic        w_held;
  logic [31:0] w_data;
  logic [3:0]  w_strb;
  logic        ar_held;
  logic [15:0] ar_addr;

  assign irq_done = |(irq_status[3:0] & irq_enable[3:0]);
  assign irq_error = |(irq_status[7:4] & irq_enable[7:4]);

  function automatic bit stall();
    return $urandom_range(99) < stall_pct;
  endfunction

  // The stand-in device finishes one descriptor of ring 0 and returns where its record goes
  function automatic logic [39:0] complete_one();
    logic [39:0] base;
    int unsigned size;
    int unsigned offset;
    base = {ring_regs[0][6][7:0], ring_regs[0][5][31:3], 3'b000};
    size = 1 << ring_regs[0][2][3:0];
    cq_tail[0]++;
    irq_status[0] = 1'b1;
    offset = 8 * ((32'(cq_tail[0]) - 1) % size);
    return base + 40'(offset);
  endfunction

  function automatic bit idle();
    return cq_tail[0] == ring_regs[0][4][15:0];
  endfunction

  function automatic logic [1:0] write_register(logic [15:0] addr, logic [31:0] data,
                                                logic [3:0] strb);
    int ring;
    int index;
    if (strb != 4'hF || addr[1:0] != 2'b00) return SLVERR;
    if (addr == 16'h0020) begin
      irq_status = irq_status & ~data[7:0];
      return OKAY;
    end
    if (addr == 16'h0024) begin
      irq_enable = data[7:0];
      return OKAY;
    end
    if (addr[15:8] == 8'h01) begin
      ring = int'(addr[7:6]);
      index = int'(addr[5:2]);
      if (index == 3 || index == 8 || index > 9) return SLVERR;
      ring_regs[ring][index] = data;
      return OKAY;
    end
    return SLVERR;
  endfunction

  function automatic logic [33:0] read_register(logic [15:0] addr);
    int ring;
    int index;
    if (addr == 16'h0000) return {OKAY, 32'h435A_4E31};
    if (addr == 16'h0010) return {OKAY, 15'd0, idle(), 16'd0};
    if (addr == 16'h0020) return {OKAY, 24'd0, irq_status};
    if (addr == 16'h0024) return {OKAY, 24'd0, irq_enable};
    if (addr[15:8] == 8'h01 && addr[1:0] == 2'b00) begin
      ring = int'(addr[7:6]);
      index = int'(addr[5:2]);
      if (index == 8) return {OKAY, 16'd0, cq_tail[ring]};
      if (index <= 9) return {OKAY, ring_regs[ring][index]};
    end
    return {SLVERR, 32'd0};
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_awready <= 1'b0;
      s_axil_wready <= 1'b0;
      s_axil_arready <= 1'b0;
      s_axil_bvalid <= 1'b0;
      s_axil_rvalid <= 1'b0;
      aw_held = 1'b0;
      w_held = 1'b0;
      ar_held = 1'b0;
      irq_status = '0;
      irq_enable = '0;
      for (int ring = 0; ring < 4; ring++) begin
        cq_tail[ring] = '0;
        for (int index = 0; index < 16; index++) ring_regs[ring][index] = '0;
      end
    end else begin
      logic [33:0] result;

      // Address and data may come in either order
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held = 1'b1;
        aw_addr = s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held = 1'b1;
        w_data = s_axil_wdata;
        w_strb = s_axil_wstrb;
      end
      if (s_axil_bvalid && s_axil_bready) s_axil_bvalid <= 1'b0;
      if (aw_held && w_held && !s_axil_bvalid && !stall()) begin
        s_axil_bresp <= write_register(aw_addr, w_data, w_strb);
        s_axil_bvalid <= 1'b1;
        aw_held = 1'b0;
        w_held = 1'b0;
        writes++;
      end

      if (s_axil_arvalid && s_axil_arready) begin
        ar_held = 1'b1;
        ar_addr = s_axil_araddr;
      end
      if (s_axil_rvalid && s_axil_rready) s_axil_rvalid <= 1'b0;
      if (ar_held && !s_axil_rvalid && !stall()) begin
        result = read_register(ar_addr);
        s_axil_rresp <= result[33:32];
        s_axil_rdata <= result[31:0];
        s_axil_rvalid <= 1'b1;
        ar_held = 1'b0;
        reads++;
      end

      s_axil_awready <= !aw_held && !stall();
      s_axil_wready <= !w_held && !stall();
      s_axil_arready <= !ar_held && !stall();
    end
  end

endmodule
