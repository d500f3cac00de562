// One-port RAM wrapper. We build arrays of up to 4,096 bits from flops and map
// the 256-bit scratchpad shapes onto ASAP7 fakeram macros, stacking 256-word
// macros in depth. The macros have no write mask, so callers merge partial
// writes themselves, and any other shape stops elaboration.
module czn_ram_sp #(
    parameter int unsigned WIDTH = 256,
    parameter int unsigned DEPTH = 512
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned MACRO_WIDTH = 256;
  localparam int unsigned DEEP_MACRO_WORDS = 256;
  localparam int unsigned SHALLOW_MACRO_WORDS = 64;

  if (DEPTH < 2) begin : g_bad_depth
    $fatal(1, "czn_ram_sp: DEPTH %0d is below 2", DEPTH);

  end else if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] storage_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (enable && write) begin
        storage_q[addr] <= wdata;
      end
      if (enable && !write) begin
        rdata_q <= storage_q[addr];
      end
    end

    assign rdata = rdata_q;

  end else if (WIDTH == MACRO_WIDTH && DEPTH == SHALLOW_MACRO_WORDS) begin : g_macro_64
    fakeram7_64x256 u_macro (
        .clk    (clk),
        .ce_in  (enable),
        .we_in  (write),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );

  end else if (WIDTH == MACRO_WIDTH &&
               (DEPTH == DEEP_MACRO_WORDS || DEPTH == 2 * DEEP_MACRO_WORDS ||
                DEPTH == 4 * DEEP_MACRO_WORDS)) begin : g_macro_256
    localparam int unsigned MACROS = DEPTH / DEEP_MACRO_WORDS;
    localparam int unsigned MACRO_ADDR_W = $clog2(DEEP_MACRO_WORDS);
    localparam int unsigned SELECT_W = (MACROS > 1) ? $clog2(MACROS) : 1;

    logic [SELECT_W-1:0] select;
    logic [WIDTH-1:0] macro_rdata[MACROS];

    if (MACROS > 1) begin : g_select
      assign select = addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_single
      assign select = '0;
    end


    for (genvar m = 0; m < MACROS; m++) begin : g_bank
      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (enable && (select == SELECT_W'(m))),
          .we_in  (write),
          .addr_in(addr[MACRO_ADDR_W-1:0]),
          .wd_in  (wdata),
          .rd_out (macro_rdata[m])
      );
    end

    // Only the macro that was read last drives rdata. The others are not
    // accessed in the meantime, so their outputs hold as well.
    if (MACROS > 1) begin : g_read_select
      logic [SELECT_W-1:0] read_select_q;

      always_ff @(posedge clk) begin
        if (enable && !write) begin
          read_select_q <= select;
        end
      end

      assign rdata = macro_rdata[read_select_q];
    end else begin : g_read_single
      assign rdata = macro_rdata[0];
    end

  end else begin : g_bad_shape
    $fatal(1, "czn_ram_sp: no mapping for %0d words of %0d bits", DEPTH, WIDTH);
  end

endmodule
