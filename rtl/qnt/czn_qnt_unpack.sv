// Splits a source word pair into 32 lanes (16 FP32 or 32 BF16 values), clears
// values past the matrix edge and, in a pruned job, the two lanes of each group
// of four that rank lowest, and normalizes each lane for rounding. The
// largest exponent of each group of four lanes is registered too, so the row
// maximum starts two compare levels in.
module czn_qnt_unpack
  import czn_pkg::*;
  import czn_qnt_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   pair_valid,
    output logic                   pair_ready,
    input  logic      [PAIR_W-1:0] pair_data,
    input  qnt_tag_t               pair_tag,
    input  rank_t                  pair_rank,
    output logic                   lanes_valid,
    input  logic                   lanes_ready,
    output qnt_elem_t [ LANES-1:0] lanes_elem,
    output biased_t   [ LANES-1:0] lanes_biased,
    output biased_t   [GROUPS-1:0] lanes_group_max,
    output qnt_tag_t               lanes_tag,
    output keep_t                  lanes_keep
);

  logic valid_q;
  qnt_elem_t [LANES-1:0] elem_q;
  biased_t [LANES-1:0] biased_q;
  biased_t [GROUPS-1:0] group_max_q;
  biased_t [LANES-1:0] biased;
  qnt_tag_t tag_q;
  keep_t keep_q;
  logic [LANES-1:0][31:0] values;
  logic load;
  logic [LANES-1:0] kept;
  keep_t keep;

  // Pruning
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      kept[GROUP_LANES*group+:GROUP_LANES] = kept_of(pair_rank[group]);
      keep[4*group+:4] = positions_of(kept[GROUP_LANES*group+:GROUP_LANES]);
    end
  end

  // Lanes as FP32, cleared past the last column
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [INDEX_W:0] column;
      if (pair_tag.mode.src_bf16) begin
        values[lane] = {pair_data[16*lane+:16], 16'h0000};
        column = (INDEX_W + 1)'(lane);
      end else begin
        values[lane] = (lane < HALF_LANES) ? pair_data[32*lane+:32] : '0;
        column = (INDEX_W + 1)'(lane % HALF_LANES) + (pair_tag.half ? (INDEX_W + 1)'(HALF_LANES) : '0);
      end
      if ((column >= pair_tag.cols) || (pair_tag.mode.prune && !kept[lane])) begin
        values[lane] = '0;
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      biased[lane] = values[lane][30:23];
    end
  end

  assign pair_ready = !valid_q || lanes_ready;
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
      tag_q <= pair_tag;
      keep_q <= keep;
      for (int lane = 0; lane < LANES; lane++) begin
        elem_q[lane]   <= normalize(values[lane]);
        biased_q[lane] <= biased[lane];
      end
      for (int group = 0; group < GROUPS; group++) begin
        group_max_q[group] <= max_of_four(biased[GROUP_LANES*group+:GROUP_LANES]);
      end
    end
  end

  assign lanes_valid = valid_q;
  assign lanes_elem = elem_q;
  assign lanes_biased = biased_q;
  assign lanes_group_max = group_max_q;
  assign lanes_tag = tag_q;
  assign lanes_keep = keep_q;

endmodule
