// One tile buffer of the transposer: 4*BYTES words of BYTES bytes
//
// The word is cut into 256-bit lanes for the macros. Where the wrapper has no
// macro of the full depth (128 words on the small build), two banks of half
// the depth are selected by the address MSB.
module czn_dma_tile_ram #(
    parameter int unsigned BYTES = 32
) (
    input  logic                       clk,
    input  logic                       enable,
    input  logic                       write,
    input  logic [$clog2(4*BYTES)-1:0] addr,
    input  logic [        BYTES*8-1:0] wdata,
    output logic [        BYTES*8-1:0] rdata
);

  localparam int unsigned WORDS = 4 * BYTES;
  localparam int unsigned ADDR_W = $clog2(WORDS);
  localparam int unsigned LANE_BITS = 256;
  localparam int unsigned LANES = BYTES * 8 / LANE_BITS;
  localparam int unsigned BANKS = (WORDS == 128) ? 2 : 1;
  localparam int unsigned BANK_DEPTH = WORDS / BANKS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);

  logic [BANKS-1:0] bank_enable;
  logic [BANKS-1:0][BYTES*8-1:0] bank_rdata;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    if (BANKS > 1) begin : g_select
      assign bank_enable[bank] = enable && (addr[ADDR_W-1] == 1'(bank));
    end else begin : g_single
      assign bank_enable[bank] = enable;
    end

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      czn_ram_sp #(
          .WIDTH(LANE_BITS),
          .DEPTH(BANK_DEPTH)
      ) u_ram (
          .clk(clk),
          .enable(bank_enable[bank]),
          .write(write),
          .addr(addr[BANK_ADDR_W-1:0]),
          .wdata(wdata[lane*LANE_BITS+:LANE_BITS]),
          .rdata(bank_rdata[bank][lane*LANE_BITS+:LANE_BITS])
      );
    end
  end

  // Bank of the last read
  if (BANKS > 1) begin : g_read_select
    logic bank_read_q;

    always_ff @(posedge clk) begin
      if (enable && !write) begin
        bank_read_q <= addr[ADDR_W-1];
      end
    end
    assign rdata = bank_rdata[bank_read_q];
  end else begin : g_read_single
    assign rdata = bank_rdata[0];
  end

endmodule
