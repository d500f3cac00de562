// Destination realigner: row-relative chunks in, aligned masked words out
//
// Word k of a row takes chunk k shifted up by the row's start offset and the
// spill of chunk k-1. A row that spills past its last chunk gets one more
// word from the held chunk (the flush).
module czn_dma_align_out
  import czn_dma_pkg::*;
#(
    parameter int unsigned BYTES = 32
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            row_valid,
    output logic                            row_ready,
    input  dma_row_t                        row,
    input  logic                            chunk_valid,
    output logic                            chunk_ready,
    input  logic           [   BYTES*8-1:0] chunk_data,
    input  dma_chunk_tag_t                  chunk_tag,
    output logic                            word_valid,
    input  logic                            word_ready,
    output logic           [DMA_ADDR_W-1:0] word_addr,
    output logic           [   BYTES*8-1:0] word_data,
    output logic           [     BYTES-1:0] word_mask,
    output logic                            word_job_last,
    output logic                            word_poison,
    output logic           [DMA_SLOT_W-1:0] word_slot
);

  localparam int unsigned LANE_W = $clog2(BYTES);
  localparam int unsigned DATA_W = BYTES * 8;

  logic [LANE_W-1:0] offset;
  logic [LANE_W-1:0] end_lane;
  logic [DMA_BYTES_W-1:0] chunks_seen;
  logic [DMA_ADDR_W-LANE_W-1:0] word_index_q;
  logic [DATA_W-1:0] prev_data_q;
  logic prev_poison_q;
  logic flush_q;
  logic out_free;
  logic chunk_fire;
  logic first_chunk;
  logic last_chunk;
  logic needs_flush;
  logic emit;
  logic emit_first;
  logic emit_last;
  logic [2*DATA_W-1:0] funnel;
  logic unused_funnel;
  logic [DATA_W-1:0] emit_data;
  logic [BYTES-1:0] emit_mask;
  logic [DMA_ADDR_W-LANE_W-1:0] emit_index;

  assign offset = row.addr[LANE_W-1:0];
  assign end_lane = offset + row.bytes[LANE_W-1:0];
  assign out_free = !word_valid || word_ready;
  assign first_chunk = (chunks_seen == '0);
  assign last_chunk = (chunks_seen == row.chunks - 1'b1);
  assign needs_flush = (row.words != row.chunks);
  assign emit = flush_q || chunk_fire;
  assign chunk_ready = row_valid && !flush_q && out_free;
  assign chunk_fire = chunk_valid && chunk_ready;
  assign row_ready = (flush_q && out_free) || (chunk_fire && last_chunk && !needs_flush);

  // Data and byte mask
  assign funnel = flush_q ? {{DATA_W{1'b0}}, prev_data_q} << {offset, 3'b000} :
      {chunk_data, (first_chunk ? {DATA_W{1'b0}} : prev_data_q)} << {offset, 3'b000};
  assign emit_data = funnel[2*DATA_W-1:DATA_W];
  assign unused_funnel = ^funnel[DATA_W-1:0];
  assign emit_first = first_chunk && !flush_q;
  assign emit_last = flush_q || (last_chunk && !needs_flush);
  assign emit_index = first_chunk && !flush_q ? row.addr[DMA_ADDR_W-1:LANE_W] : word_index_q + 1'b1;

  always_comb begin
    for (int lane = 0; lane < BYTES; lane++) begin
      emit_mask[lane] = 1'b1;
      if (emit_first && (lane < offset)) begin
        emit_mask[lane] = 1'b0;
      end
      if (emit_last && (end_lane != '0) && (lane >= end_lane)) begin
        emit_mask[lane] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
      word_valid <= 1'b0;
    end else begin
      if (out_free) begin
        word_valid <= emit;
      end
      if (row_valid && row_ready) begin
        flush_q <= 1'b0;
      end else if (chunk_fire) begin
        flush_q <= last_chunk;
      end
    end
  end

  // Chunk count
  // chunk_fire follows the downstream ready and arrives late, and synthesis folded it into
  // the carry of a plain increment. So only the low bits count, and the high bits take
  // an increment that was registered while the low bits wound up.
  localparam int unsigned COUNT_LOW_W = 4;
  localparam int unsigned COUNT_HIGH_W = DMA_BYTES_W - COUNT_LOW_W;

  logic [ COUNT_LOW_W-1:0] chunks_low_q;
  logic [COUNT_HIGH_W-1:0] chunks_high_q;
  logic [COUNT_HIGH_W-1:0] chunks_high_plus_q;

  assign chunks_seen = {chunks_high_q, chunks_low_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunks_low_q  <= '0;
      chunks_high_q <= '0;
    end else if (row_valid && row_ready) begin
      chunks_low_q  <= '0;
      chunks_high_q <= '0;
    end else if (chunk_fire) begin
      chunks_low_q <= chunks_low_q + 1'b1;
      if (&chunks_low_q) begin
        chunks_high_q <= chunks_high_plus_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    chunks_high_plus_q <= chunks_high_q + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (chunk_fire) begin
      prev_data_q   <= chunk_data;
      prev_poison_q <= chunk_tag.poison;
    end
    if (emit && out_free) begin
      word_index_q <= emit_index;
      word_addr <= {emit_index, LANE_W'(0)};
      word_data <= emit_data;
      word_mask <= emit_mask;
      word_job_last <= emit_last && row.job_last;
      word_poison <= flush_q ? prev_poison_q :
          (chunk_tag.poison || (!first_chunk && prev_poison_q));
      word_slot <= row.slot;
    end
  end

endmodule
