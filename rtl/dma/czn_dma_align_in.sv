// Source realigner: aligned words in, row-relative chunks out
//
// Chunk k of a row holds row bytes k*BYTES and up, so it takes the top of
// word k and the bottom of word k+1. When the row starts mid-word and its end
// fits in the last word, the last chunk needs one extra cycle (the flush).
module czn_dma_align_in
  import czn_dma_pkg::*;
#(
    parameter int unsigned BYTES = 32
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         row_valid,
    output logic                         row_ready,
    input  dma_row_t                     row,
    input  logic                         word_valid,
    output logic                         word_ready,
    input  logic           [BYTES*8-1:0] word_data,
    input  logic                         word_poison,
    output logic                         chunk_valid,
    input  logic                         chunk_ready,
    output logic           [BYTES*8-1:0] chunk_data,
    output dma_chunk_tag_t               chunk_tag
);

  localparam int unsigned LANE_W = $clog2(BYTES);
  localparam int unsigned DATA_W = BYTES * 8;

  logic [LANE_W-1:0] offset;
  logic started_q;
  logic [DMA_BYTES_W-1:0] words_seen;
  logic [DMA_BYTES_W-1:0] bytes_left_q;
  logic [DMA_BYTES_W-1:0] bytes_left;
  logic [DATA_W-1:0] prev_data_q;
  logic prev_poison_q;
  logic flush_q;
  logic out_free;
  logic word_fire;
  logic first_word;
  logic last_word;
  logic emit;
  logic emit_last;
  logic [2*DATA_W-1:0] funnel;
  logic [DATA_W-1:0] emit_data;
  logic emit_poison;

  assign offset = row.addr[LANE_W-1:0];
  assign bytes_left = started_q ? bytes_left_q : row.bytes;
  assign out_free = !chunk_valid || chunk_ready;
  assign first_word = (words_seen == '0);
  assign last_word = (words_seen == row.words - 1'b1);

  // A word emits a chunk unless it is the first of a multi-word row that
  // starts mid-word
  assign emit = flush_q || ((offset == '0) || !first_word || (row.words == DMA_BYTES_W'(1)));
  assign word_ready = row_valid && !flush_q && out_free;
  assign word_fire = word_valid && word_ready;

  assign funnel = flush_q ? {{DATA_W{1'b0}}, prev_data_q} :
      ((offset == '0) ? {{DATA_W{1'b0}}, word_data} :
      (first_word ? {{DATA_W{1'b0}}, word_data} : {word_data, prev_data_q}));
  assign emit_data = DATA_W'(funnel >> {offset, 3'b000});
  assign emit_poison = flush_q ? prev_poison_q :
      (word_poison || (!first_word && (offset != '0) && prev_poison_q));
  assign emit_last = (bytes_left <= DMA_BYTES_W'(BYTES));

  // A row is done with its last chunk, which is either the flush or the last word
  assign row_ready = (flush_q && out_free) ||
      (word_fire && last_word && !((offset != '0) && (row.chunks == row.words) &&
      (row.words != DMA_BYTES_W'(1))));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      flush_q <= 1'b0;
      chunk_valid <= 1'b0;
    end else begin
      if (out_free) begin
        chunk_valid <= flush_q || (word_fire && emit);
      end
      if (row_valid && row_ready) begin
        started_q <= 1'b0;
        flush_q   <= 1'b0;
      end else if (word_fire) begin
        started_q <= started_q || emit;
        flush_q   <= last_word;
      end
    end
  end

  // Word count
  // word_fire follows the downstream ready and arrives late, and synthesis folded it into
  // the carry of a plain increment. So only the low bits count, and the high bits take
  // an increment that was registered while the low bits wound up.
  localparam int unsigned COUNT_LOW_W = 4;
  localparam int unsigned COUNT_HIGH_W = DMA_BYTES_W - COUNT_LOW_W;

  logic [ COUNT_LOW_W-1:0] words_low_q;
  logic [COUNT_HIGH_W-1:0] words_high_q;
  logic [COUNT_HIGH_W-1:0] words_high_plus_q;

  assign words_seen = {words_high_q, words_low_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_low_q  <= '0;
      words_high_q <= '0;
    end else if (row_valid && row_ready) begin
      words_low_q  <= '0;
      words_high_q <= '0;
    end else if (word_fire) begin
      words_low_q <= words_low_q + 1'b1;
      if (&words_low_q) begin
        words_high_q <= words_high_plus_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    words_high_plus_q <= words_high_q + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (word_fire) begin
      prev_data_q   <= word_data;
      prev_poison_q <= word_poison;
    end
    if ((flush_q && out_free) || (word_fire && emit)) begin
      bytes_left_q <= bytes_left - DMA_BYTES_W'(BYTES);
      chunk_data <= emit_data;
      chunk_tag.bytes <= emit_last ? DMA_CHUNK_BYTES_W'(bytes_left) : DMA_CHUNK_BYTES_W'(BYTES);
      chunk_tag.row_last <= emit_last;
      chunk_tag.tile_last <= emit_last && row.tile_last;
      chunk_tag.job_last <= emit_last && row.job_last;
      chunk_tag.slot <= row.slot;
      chunk_tag.poison <= emit_poison;
    end
  end

endmodule
