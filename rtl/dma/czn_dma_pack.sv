// FP6 and FP4 packing on store
//
// FP6 squeezes each chunk of one-per-byte elements into 3/4 of a chunk and
// collects the result in a two-chunk buffer. FP4 rows already have the DRAM
// layout, so only the nibbles past row_len are cleared. Elements past row_len
// are zeroed first, which writes the pad bits of the last byte as zero.
module czn_dma_pack
  import czn_pkg::*;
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

  localparam int unsigned DATA_W = BYTES * 8;
  localparam int unsigned BUF_BYTES = 2 * BYTES;
  localparam int unsigned LEVEL_W = $clog2(BUF_BYTES + 1);
  localparam int unsigned FP6_STEP = 3 * BYTES / 4;

  logic fp6;
  logic out_free;
  logic in_fire;
  logic started_q;
  logic [DMA_BYTES_W-1:0] elems_left_q;
  logic [DMA_BYTES_W-1:0] elems_left;
  logic [DMA_BYTES_W-1:0] elems_step;
  logic [8:0] limit;
  logic [8:0] limit_first;
  logic [8:0] limit_next;
  logic [DATA_W-1:0] masked;
  logic [FP6_STEP*8-1:0] squeezed;

  logic [BUF_BYTES*8-1:0] buffer_q;
  logic [LEVEL_W-1:0] level_q;
  logic in_done_q;
  logic [DMA_BYTES_W-1:0] out_left_q;
  logic [DMA_BYTES_W-1:0] out_left;
  logic row_job_last_q;
  logic row_poison_q;
  logic [DMA_SLOT_W-1:0] row_slot_q;
  logic emit;
  logic emit_last;
  logic [LEVEL_W-1:0] level_after;
  logic [LEVEL_W-1:0] level_shifted;
  logic [BUF_BYTES*8-1:0] buffer_shifted;
  logic [BUF_BYTES*8-1:0] buffer_kept_in;
  logic [BUF_BYTES*8-1:0] buffer_shifted_in;
  logic [BUF_BYTES*8-1:0] buffer_next;
  logic unused_xform;
  logic [BUF_BYTES*8-1:0] place_mask;

  assign unused_xform = ^{xform.transpose, xform.elem_size_log2, xform.bit_offset};
  assign fp6 = (xform.pack == PACK_FP6);
  assign place_mask = (BUF_BYTES * 8)'({(FP6_STEP * 8) {1'b1}});
  assign out_free = !out_valid || out_ready;

  // Element mask
  assign elems_left = started_q ? elems_left_q : DMA_BYTES_W'(xform.row_len);
  assign elems_step = fp6 ? DMA_BYTES_W'(BYTES) : DMA_BYTES_W'(2 * BYTES);

  // Both limits are clamped before started_q picks one, so the lane masks do not wait for
  // the select and a 27-bit compare after it
  assign limit_first = (DMA_BYTES_W'(xform.row_len) > DMA_BYTES_W'(2 * BYTES)) ? 9'(2 * BYTES) :
      9'(xform.row_len);
  assign limit_next = (elems_left_q > DMA_BYTES_W'(2 * BYTES)) ? 9'(2 * BYTES) : 9'(elems_left_q);
  assign limit = started_q ? limit_next : limit_first;

  always_comb begin
    masked = in_data;
    for (int lane = 0; lane < BYTES; lane++) begin
      if (fp6) begin
        if (9'(lane) >= limit) begin
          masked[lane*8+:8] = '0;
        end
      end else if (xform.pack == PACK_FP4) begin
        if (9'(2 * lane) >= limit) begin
          masked[lane*8+:4] = '0;
        end
        if (9'(2 * lane + 1) >= limit) begin
          masked[lane*8+4+:4] = '0;
        end
      end
    end
    for (int lane = 0; lane < BYTES; lane++) begin
      squeezed[lane*6+:6] = masked[lane*8+:6];
    end
  end

  // FP6 buffer
  assign out_left = started_q ? out_left_q : xform.out_bytes;
  assign emit_last = (out_left <= DMA_BYTES_W'(BYTES));
  assign emit = xform_valid && fp6 && out_free &&
      (emit_last ? in_done_q : (level_q >= LEVEL_W'(BYTES)));

  assign in_ready = xform_valid && (fp6 ? (!in_done_q && (level_q <= LEVEL_W'(BUF_BYTES - FP6_STEP)))
      : out_free);
  assign in_fire = in_valid && in_ready;
  assign xform_ready = fp6 ? (emit && emit_last && row_job_last_q) : (in_fire && in_tag.job_last);

  // Both outcomes of emit are built in parallel, because emit follows the
  // downstream ready and arrives late. The last emit of a row never meets a push.
  assign level_shifted = level_q - LEVEL_W'(BYTES);
  assign buffer_shifted = buffer_q >> DATA_W;
  assign buffer_kept_in = (buffer_q & ~(place_mask << {level_q, 3'b000})) |
      ((BUF_BYTES * 8)'(squeezed) << {level_q, 3'b000});
  assign buffer_shifted_in = (buffer_shifted & ~(place_mask << {level_shifted, 3'b000})) |
      ((BUF_BYTES * 8)'(squeezed) << {level_shifted, 3'b000});
  assign level_after = emit ? (emit_last ? '0 : level_shifted) : level_q;

  always_comb begin
    if (emit) begin
      buffer_next = in_fire ? buffer_shifted_in : buffer_shifted;
    end else begin
      buffer_next = in_fire ? buffer_kept_in : buffer_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q   <= '0;
      in_done_q <= 1'b0;
      started_q <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      if (out_free) begin
        out_valid <= emit || (!fp6 && in_fire);
      end
      if ((fp6 && emit && emit_last) || (!fp6 && in_fire && in_tag.row_last)) begin
        level_q   <= '0;
        in_done_q <= 1'b0;
        started_q <= 1'b0;
      end else if (emit || in_fire) begin
        level_q   <= level_after + (in_fire ? LEVEL_W'(FP6_STEP) : LEVEL_W'(0));
        started_q <= 1'b1;
        if (in_fire && in_tag.row_last) begin
          in_done_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (emit || in_fire) begin
      buffer_q   <= buffer_next;
      out_left_q <= emit ? out_left - DMA_BYTES_W'(BYTES) : out_left;
      if (in_fire) begin
        elems_left_q <= (elems_left > elems_step) ? elems_left - elems_step : '0;
      end else begin
        elems_left_q <= elems_left;
      end
    end
    if (in_fire) begin
      row_job_last_q <= in_tag.job_last;
      row_slot_q <= in_tag.slot;
      row_poison_q <= (started_q && row_poison_q) || in_tag.poison;
    end
    if (!fp6 && in_fire) begin
      out_data <= masked;
      out_tag  <= in_tag;
    end else if (emit) begin
      out_data <= buffer_q[DATA_W-1:0];
      out_tag.bytes <= emit_last ? DMA_CHUNK_BYTES_W'(out_left) : DMA_CHUNK_BYTES_W'(BYTES);
      out_tag.row_last <= emit_last;
      out_tag.tile_last <= emit_last;
      out_tag.job_last <= emit_last && row_job_last_q;
      out_tag.poison <= row_poison_q;
      out_tag.slot <= row_slot_q;
    end
  end

endmodule
