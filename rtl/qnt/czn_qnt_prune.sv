// Prunes a source word pair 2:4 along its row when the job asks for it. Each
// group of four lanes keeps its two largest magnitudes, every NaN ranking
// above infinity and equal magnitudes going to the lower lane, and the other
// two become +0. Lanes past the matrix edge count as +0. The kept positions of
// every group travel beside the pair for the row metadata.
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
    output keep_t             out_keep
);

  localparam int unsigned KEY_W = 31;
  localparam logic [KEY_W-1:0] KEY_INF = 31'h7F80_0000;
  localparam logic [KEY_W-1:0] KEY_NAN = 31'h7F80_0001;

  logic valid_q;
  logic [PAIR_W-1:0] data_q;
  qnt_tag_t tag_q;
  keep_t keep_q;
  logic load;

  logic [LANES-1:0][KEY_W-1:0] keys;
  logic [LANES-1:0] kept;
  logic [PAIR_W-1:0] data;
  keep_t keep;

  function automatic logic [3:0] positions_of(logic [GROUP_LANES-1:0] flags);
    case (flags)
      4'b0011: return {2'd1, 2'd0};
      4'b0101: return {2'd2, 2'd0};
      4'b1001: return {2'd3, 2'd0};
      4'b0110: return {2'd2, 2'd1};
      4'b1010: return {2'd3, 2'd1};
      default: return {2'd3, 2'd2};
    endcase
  endfunction

  // Magnitudes, zero past the last column
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [KEY_W-1:0] value;
      logic [INDEX_W:0] column;
      if (pair_tag.mode.src_bf16) begin
        value  = {pair_data[16*lane+:15], 16'h0000};
        column = (INDEX_W + 1)'(lane);
      end else begin
        value = (lane < HALF_LANES) ? pair_data[32*lane+:KEY_W] : '0;
        column = (INDEX_W + 1)'(lane % HALF_LANES) + (pair_tag.half ? (INDEX_W + 1)'(HALF_LANES) : '0);
      end
      if (column >= pair_tag.cols) begin
        value = '0;
      end
      keys[lane] = (value > KEY_INF) ? KEY_NAN : value;
    end
  end

  // Two of four
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      for (int i = 0; i < GROUP_LANES; i++) begin
        logic [1:0] above;
        above = '0;
        for (int j = 0; j < GROUP_LANES; j++) begin
          if (j < i) begin
            above += 2'(keys[GROUP_LANES*group+j] >= keys[GROUP_LANES*group+i]);
          end else if (j > i) begin
            above += 2'(keys[GROUP_LANES*group+j] > keys[GROUP_LANES*group+i]);
          end
        end
        kept[GROUP_LANES*group+i] = (above < 2'd2);
      end
      keep[4*group+:4] = positions_of(kept[GROUP_LANES*group+:GROUP_LANES]);
    end
  end

  // Dropped lanes cleared in the source layout
  always_comb begin
    data = pair_data;
    for (int lane = 0; lane < LANES; lane++) begin
      if (pair_tag.mode.src_bf16) begin
        if (!kept[lane]) begin
          data[16*lane+:16] = '0;
        end
      end else if ((lane < HALF_LANES) && !kept[lane]) begin
        data[32*lane+:32] = '0;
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
      data_q <= pair_tag.mode.prune ? data : pair_data;
      keep_q <= keep;
    end
  end

  assign out_valid = valid_q;
  assign out_data  = data_q;
  assign out_tag   = tag_q;
  assign out_keep  = keep_q;

endmodule
