// Transpose buffer
//
// A tile of up to BYTES/4 row segments, each one chunk wide, fills the buffer
// row by row. It then drains column by column: column c gathers element c of
// every stored row, so each output chunk is one destination row segment of
// rows*esize bytes. Jobs that are not transposed pass straight through.
module czn_dma_xpose
  import czn_dma_pkg::*;
#(
    parameter int unsigned BYTES = 32
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         xform_valid,
    output logic                         xform_ready,
    input  dma_xform_t                   xform,
    input  logic                         in_valid,
    output logic                         in_ready,
    input  logic           [BYTES*8-1:0] in_data,
    input  dma_chunk_tag_t               in_tag,
    output logic                         out_valid,
    input  logic                         out_ready,
    output logic           [BYTES*8-1:0] out_data,
    output dma_chunk_tag_t               out_tag
);

  localparam int unsigned ROWS = BYTES / 4;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned LANE_W = $clog2(BYTES);

  typedef enum logic {
    XPOSE_FILL,
    XPOSE_DRAIN
  } xpose_state_e;

  xpose_state_e state_q;
  // Flops, not a RAM: a column reads one element of every row in the same cycle
  logic [ROWS-1:0][BYTES*8-1:0] tile_q;
  logic [ROW_W:0] rows_q;
  logic [LANE_W:0] cols_q;
  logic [LANE_W:0] col_q;
  logic tile_job_last_q;
  logic tile_poison_q;
  logic [DMA_SLOT_W-1:0] tile_slot_q;
  logic bypass;
  logic out_free;
  logic in_fire;
  logic drain;
  logic drain_last;
  logic [BYTES*8-1:0] column;
  logic [LANE_W:0] column_bytes;
  logic unused_xform;

  assign unused_xform = ^{xform.pack, xform.bit_offset, xform.row_len, xform.out_bytes};
  assign bypass = !xform.transpose;
  assign out_free = !out_valid || out_ready;
  assign in_ready = xform_valid && (bypass ? out_free : (state_q == XPOSE_FILL));
  assign in_fire = in_valid && in_ready;
  assign drain = xform_valid && !bypass && (state_q == XPOSE_DRAIN) && out_free;
  assign drain_last = (col_q == cols_q - 1'b1);
  assign xform_ready = bypass ? (in_fire && in_tag.job_last) :
      (drain && drain_last && tile_job_last_q);
  assign column_bytes = (LANE_W + 1)'(rows_q) << xform.elem_size_log2;

  // Column gather
  always_comb begin
    column = '0;
    for (int size = 0; size < 3; size++) begin
      for (int row = 0; row < ROWS; row++) begin
        for (int part = 0; part < (1 << size); part++) begin
          if ((xform.elem_size_log2 == 2'(size)) && (row < int'(rows_q))) begin
            column[((row<<size)+part)*8+:8] =
                tile_q[row][(((int'(col_q) << size) + part) & (BYTES - 1))*8+:8];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= XPOSE_FILL;
      rows_q <= '0;
      col_q <= '0;
      out_valid <= 1'b0;
    end else begin
      if (out_free) begin
        out_valid <= drain || (bypass && in_fire);
      end
      if (!bypass && in_fire) begin
        rows_q <= rows_q + 1'b1;
        if (in_tag.tile_last) begin
          state_q <= XPOSE_DRAIN;
          col_q   <= '0;
        end
      end
      if (drain) begin
        col_q <= col_q + 1'b1;
        if (drain_last) begin
          state_q <= XPOSE_FILL;
          rows_q  <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!bypass && in_fire) begin
      tile_q[rows_q[ROW_W-1:0]] <= in_data;
      tile_job_last_q <= in_tag.job_last;
      tile_slot_q <= in_tag.slot;
      tile_poison_q <= ((rows_q != '0) && tile_poison_q) || in_tag.poison;
      if (in_tag.tile_last) begin
        cols_q <= (LANE_W + 1)'(in_tag.bytes) >> xform.elem_size_log2;
      end
    end
    if (bypass && in_fire) begin
      out_data <= in_data;
      out_tag  <= in_tag;
    end else if (drain) begin
      out_data <= column;
      out_tag.bytes <= DMA_CHUNK_BYTES_W'(column_bytes);
      out_tag.row_last <= 1'b1;
      out_tag.tile_last <= drain_last;
      out_tag.job_last <= drain_last && tile_job_last_q;
      out_tag.poison <= tile_poison_q;
      out_tag.slot <= tile_slot_q;
    end
  end

endmodule
