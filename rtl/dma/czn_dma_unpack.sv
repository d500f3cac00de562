// FP6 and FP4 unpacking on load
//
// Packed DRAM bytes collect in a three-chunk byte buffer. Each output chunk
// takes the next 3/4 chunk (FP6) or whole chunk (FP4) of input plus one byte
// for the bit offset, spreads it one element per byte (FP6) or keeps the
// nibble pairs (FP4), and clears every element past row_len, which also gives
// the zero padding up to the 32-element block. Unpacked jobs pass straight
// through.
module czn_dma_unpack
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
    input  logic                         xform_bypass,
    input  logic                         xform_fp6,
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
  localparam int unsigned BUF_BYTES = 3 * BYTES;
  localparam int unsigned LEVEL_W = $clog2(BUF_BYTES + 1);
  localparam int unsigned FP6_STEP = 3 * BYTES / 4;

  logic bypass;
  logic out_free;
  logic in_fire;
  logic [BUF_BYTES*8-1:0] buffer_q;
  logic [LEVEL_W-1:0] level_q;
  logic in_done_q;
  logic started_q;
  logic [DMA_BYTES_W-1:0] out_left_q;
  logic [DMA_BYTES_W-1:0] elems_left_q;
  logic row_job_last_q;
  logic row_poison_q;
  logic [DMA_SLOT_W-1:0] row_slot_q;
  logic [DMA_BYTES_W-1:0] out_left;
  logic [DMA_BYTES_W-1:0] elems_left;
  logic [LEVEL_W-1:0] step;
  logic [LEVEL_W-1:0] need;
  logic emit;
  logic emit_last;
  logic [LEVEL_W-1:0] level_after;
  logic [LEVEL_W-1:0] level_shifted;
  logic [LEVEL_W-1:0] level_next;
  logic [LEVEL_W-1:0] level_shifted_q;
  logic level_full_q;
  logic [BUF_BYTES*8-1:0] buffer_shifted;
  logic [BUF_BYTES*8-1:0] buffer_kept_in;
  logic [BUF_BYTES*8-1:0] buffer_shifted_in;
  logic [BUF_BYTES*8-1:0] buffer_next;
  logic [DATA_W+7:0] window;
  logic [DATA_W-1:0] unpacked;
  logic [8:0] limit;
  logic [8:0] limit_first;
  logic [8:0] limit_next;
  logic [DMA_BYTES_W-1:0] elems_step;
  logic unused_xform;
  logic [BUF_BYTES*8-1:0] place_mask;

  assign unused_xform = ^{xform.pack, xform.transpose, xform.elem_size_log2};
  assign bypass = xform_bypass;
  assign place_mask = (BUF_BYTES * 8)'({DATA_W{1'b1}});
  assign out_free = !out_valid || out_ready;
  assign step = xform_fp6 ? LEVEL_W'(FP6_STEP) : LEVEL_W'(BYTES);
  assign need = step + ((xform.bit_offset != '0) ? LEVEL_W'(1) : LEVEL_W'(0));
  assign out_left = started_q ? out_left_q : xform.out_bytes;
  assign elems_left = started_q ? elems_left_q : DMA_BYTES_W'(xform.row_len);
  assign emit_last = (out_left <= DMA_BYTES_W'(BYTES));

  // Input side
  assign in_ready = xform_valid && (bypass ? out_free :
      (!in_done_q && (level_q <= LEVEL_W'(2 * BYTES))));
  assign in_fire = in_valid && in_ready;

  // Output side: the last chunk of a row waits for the whole input row
  assign emit = xform_valid && !bypass && out_free &&
      (emit_last ? in_done_q : (in_done_q || level_full_q));
  assign xform_ready = bypass ? (in_fire && in_tag.job_last) :
      (emit && emit_last && row_job_last_q);

  // Element extraction
  assign window = (DATA_W + 8)'(buffer_q >> xform.bit_offset);
  assign elems_step = xform_fp6 ? DMA_BYTES_W'(BYTES) : DMA_BYTES_W'(2 * BYTES);

  // Both limits are clamped before started_q picks one, so the lane masks do not wait for
  // the select and a 27-bit compare after it
  assign limit_first = (DMA_BYTES_W'(xform.row_len) > DMA_BYTES_W'(2 * BYTES)) ? 9'(2 * BYTES) :
      9'(xform.row_len);
  assign limit_next = (elems_left_q > DMA_BYTES_W'(2 * BYTES)) ? 9'(2 * BYTES) : 9'(elems_left_q);
  assign limit = started_q ? limit_next : limit_first;

  always_comb begin
    for (int lane = 0; lane < BYTES; lane++) begin
      if (xform_fp6) begin
        unpacked[lane*8+:8] = {2'b00, window[lane*6+:6]};
        if (9'(lane) >= limit) begin
          unpacked[lane*8+:8] = '0;
        end
      end else begin
        unpacked[lane*8+:8] = window[lane*8+:8];
        if (9'(2 * lane) >= limit) begin
          unpacked[lane*8+:4] = '0;
        end
        if (9'(2 * lane + 1) >= limit) begin
          unpacked[lane*8+4+:4] = '0;
        end
      end
    end
  end

  // Buffer update
  // Both outcomes of emit are built in parallel, because emit follows the
  // downstream ready and arrives late
  assign level_shifted = level_shifted_q;
  assign buffer_shifted = buffer_q >> {step, 3'b000};
  assign buffer_kept_in = (buffer_q & ~(place_mask << {level_q, 3'b000})) |
      ((BUF_BYTES * 8)'(in_data) << {level_q, 3'b000});
  assign buffer_shifted_in = (buffer_shifted & ~(place_mask << {level_shifted, 3'b000})) |
      ((BUF_BYTES * 8)'(in_data) << {level_shifted, 3'b000});
  assign level_after = emit ? level_shifted : level_q;
  assign level_next = level_after + (in_fire ? LEVEL_W'(BYTES) : LEVEL_W'(0));

  always_comb begin
    if (emit) begin
      buffer_next = (in_fire && !bypass) ? buffer_shifted_in : buffer_shifted;
    end else begin
      buffer_next = (in_fire && !bypass) ? buffer_kept_in : buffer_q;
    end
  end

  // The level after a step and the emit test are registered with the level, so the settings
  // are not decoded in front of every byte select of the buffer. A row ends at level zero,
  // where both are zero for any settings, so a new job's settings are never needed early.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
      level_shifted_q <= '0;
      level_full_q <= 1'b0;
      in_done_q <= 1'b0;
      started_q <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      if (out_free) begin
        out_valid <= emit || (bypass && in_fire);
      end
      if (emit && emit_last) begin
        level_q <= '0;
        level_shifted_q <= '0;
        level_full_q <= 1'b0;
        in_done_q <= 1'b0;
        started_q <= 1'b0;
      end else begin
        if (!bypass && (emit || in_fire)) begin
          level_q <= level_next;
          level_shifted_q <= (level_next > step) ? level_next - step : '0;
          level_full_q <= (level_next >= need);
          started_q <= 1'b1;
        end
        if (!bypass && in_fire && in_tag.row_last) begin
          in_done_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!bypass && (emit || in_fire)) begin
      buffer_q <= buffer_next;
    end
    if (!bypass && (emit || in_fire)) begin
      out_left_q <= emit ? out_left - DMA_BYTES_W'(BYTES) : out_left;
      elems_left_q <= emit ? ((elems_left > elems_step) ? elems_left - elems_step : '0) :
          elems_left;
    end
    if (!bypass && in_fire) begin
      row_job_last_q <= in_tag.job_last;
      row_slot_q <= in_tag.slot;
      row_poison_q <= (started_q && row_poison_q) || in_tag.poison;
    end
    if (bypass && in_fire && out_free) begin
      out_data <= in_data;
      out_tag  <= in_tag;
    end else if (emit) begin
      out_data <= unpacked;
      out_tag.bytes <= emit_last ? DMA_CHUNK_BYTES_W'(out_left) : DMA_CHUNK_BYTES_W'(BYTES);
      out_tag.row_last <= emit_last;
      out_tag.tile_last <= emit_last;
      out_tag.job_last <= emit_last && row_job_last_q;
      out_tag.poison <= row_poison_q;
      out_tag.slot <= row_slot_q;
    end
  end

endmodule
