// Ranks the lanes of a source word pair for 2:4 pruning along its row. Within
// each group of four lanes we compare every pair of magnitudes, every NaN
// ranking above infinity and lanes past the matrix edge counting as +0, and
// register the results beside the pair. The unpacker then keeps the two lanes
// of each group that rank highest, the lower lane winning a tie.
module czn_qnt_prune
  import czn_pkg::*;
  import czn_qnt_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              pair_valid,
    output logic              pair_ready,
    input  logic [PAIR_W-1:0] pair_data,
    input  qnt_tag_t          pair_tag,
    output logic              out_valid,
    input  logic              out_ready,
    output logic [PAIR_W-1:0] out_data,
    output qnt_tag_t          out_tag,
    output rank_t             out_rank
);

  localparam int unsigned KEY_W = 31;
  localparam logic [KEY_W-1:0] KEY_INF = 31'h7F80_0000;

  logic valid_q;
  logic [PAIR_W-1:0] data_q;
  qnt_tag_t tag_q;
  rank_t rank_q;
  logic load;

  logic [LANES-1:0][KEY_W-1:0] magnitudes;
  logic [LANES-1:0] nan;
  logic [LANES-1:0] outside;
  rank_t rank;

  // Magnitudes and lanes past the last column
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [INDEX_W:0] column;
      if (pair_tag.mode.src_bf16) begin
        magnitudes[lane] = {pair_data[16*lane+:15], 16'h0000};
        column = (INDEX_W + 1)'(lane);
      end else begin
        magnitudes[lane] = (lane < HALF_LANES) ? pair_data[32*lane+:KEY_W] : '0;
        column = (INDEX_W + 1)'(lane % HALF_LANES) + (pair_tag.half ? (INDEX_W + 1)'(HALF_LANES) : '0);
      end
      nan[lane] = magnitudes[lane] > KEY_INF;
      outside[lane] = column >= pair_tag.cols;
    end
  end

  // Pairwise ranks. The edge and NaN cases only select among compares made in parallel, so the
  // late column bound does not wait for the magnitude compare. Columns rise with the lane, so
  // when the lower lane of a pair is past the edge the higher one is too.
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      for (int low = 0; low < GROUP_LANES; low++) begin
        for (int high = low + 1; high < GROUP_LANES; high++) begin
          int unsigned l;
          int unsigned h;
          logic above;
          l = GROUP_LANES * group + low;
          h = GROUP_LANES * group + high;
          if (nan[h] || nan[l]) begin
            above = nan[h] && !nan[l];
          end else begin
            above = magnitudes[h] > magnitudes[l];
          end
          if (outside[h]) begin
            above = 1'b0;
          end
          rank[group][pair_index(low, high)] = above;
        end
      end
    end
  end

  assign pair_ready = !valid_q || out_ready;
  assign load = pair_valid && pair_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else if (pair_ready) begin
      valid_q <= pair_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      tag_q  <= pair_tag;
      data_q <= pair_data;
      rank_q <= rank;
    end
  end

  assign out_valid = valid_q;
  assign out_data  = data_q;
  assign out_tag   = tag_q;
  assign out_rank  = rank_q;

endmodule
