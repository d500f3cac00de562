// Block sum normalization ahead of the accumulate loop. Stage n1 turns the
// two's complement sum into sign and magnitude, stage n2 shifts the magnitude
// up to a leading one and moves its weight into the exponent. The whole
// significand is kept, so the loop sees the exact block value.
module czn_acc_norm
  import czn_acc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input czn_pkg::dpe_result_t dpe_norm_result,
    input logic [czn_acc_pkg::TILE_BUFFERS-1:0][1:0][31:0] tile_norm_bias,
    output logic norm_loop_valid_n2,
    output czn_acc_pkg::acc_operand_t norm_loop_operand_n2
);

  logic                       valid_n1;
  acc_magnitude_t             magnitude_n1;
  logic                       valid_n2;
  acc_operand_t               operand_n2;
  logic signed    [SIG_W-1:0] block_sum;

  assign block_sum = dpe_norm_result.total;

  // Negation through the carry-select adder, because synthesis turned both a
  // plain -x and a prefix form of it into one 70-gate ripple
  logic [SIG_W-1:0] block_negated;
  logic [SIG_W-1:0] block_magnitude;

  /* verilator lint_off PINCONNECTEMPTY */
  czn_acc_adder #(
      .WIDTH(SIG_W)
  ) u_negate (
      .augend   (~block_sum),
      .addend   ('0),
      .carry_in (1'b1),
      .sum      (block_negated),
      .carry_out()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign block_magnitude = block_sum[SIG_W-1] ? block_negated : block_sum;

  // Trailing zeros, which negation keeps, for the sticky bit at alignment
  logic [BIT_COUNT_W-1:0] block_trailing;
  logic [SIG_W-1:0] block_sum_reversed;

  assign block_sum_reversed = {<<{block_sum}};

  czn_acc_lzc #(
      .WIDTH(SIG_W)
  ) u_tzc (
      .value(block_sum_reversed),
      .count(block_trailing)
  );

  // Sign and magnitude
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_n1 <= 1'b0;
    end else begin
      valid_n1 <= dpe_norm_result.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (dpe_norm_result.valid) begin
      magnitude_n1.ctrl.slot <= dpe_norm_result.slot;
      magnitude_n1.ctrl.first <= dpe_norm_result.first;
      magnitude_n1.ctrl.last <= dpe_norm_result.last;
      magnitude_n1.ctrl.tile <= dpe_norm_result.tile;
      magnitude_n1.flags.is_nan <= dpe_norm_result.nan;
      magnitude_n1.flags.is_inf <= dpe_norm_result.infinite;
      magnitude_n1.flags.inf_neg <= dpe_norm_result.infinite_neg;
      magnitude_n1.sign <= block_sum[SIG_W-1];
      magnitude_n1.magnitude <= block_magnitude;
      magnitude_n1.trailing <= block_trailing;
      magnitude_n1.exp <= dpe_norm_result.exp;
    end
  end

  // Leading one to the top. The accumulator source goes along as a one-hot
  // select, and the column's bias is picked here to keep it off the loop.
  logic        [BIT_COUNT_W-1:0] leading_zeros_n1;
  logic                          zero_n1;
  logic signed [      EXP_W-1:0] exp_n1;

  czn_acc_lzc #(
      .WIDTH(SIG_W)
  ) u_lzc (
      .value(magnitude_n1.magnitude),
      .count(leading_zeros_n1)
  );

  assign zero_n1 = (magnitude_n1.magnitude == '0);
  assign exp_n1 = EXP_W'(magnitude_n1.exp) + EXP_W'(SIG_W - 1 + EXP_BIAS) - EXP_W'(leading_zeros_n1);

  // Alignment terms
  logic signed      [EXP_W-1:0] block_exp_n1;
  acc_align_terms_t             align_n1;

  function automatic logic [BOUND_W-1:0] exp_bound(logic signed [EXP_W:0] value);
    if (value < 0) begin
      return '0;
    end else if (value > 256) begin
      return BOUND_W'(256);
    end
    return BOUND_W'(value);
  endfunction

  assign block_exp_n1 = zero_n1 ? EXP_ZERO_SUM : exp_n1;

  always_comb begin
    align_n1.acc_larger = exp_bound((EXP_W + 1)'(block_exp_n1));
    align_n1.block_saturated = exp_bound((EXP_W + 1)'(block_exp_n1) + (EXP_W + 1)'(128));
    align_n1.acc_saturated = exp_bound((EXP_W + 1)'(block_exp_n1) - (EXP_W + 1)'(127));
    align_n1.exp_negated = SHIFT_W'(-block_exp_n1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_n2 <= 1'b0;
    end else begin
      valid_n2 <= valid_n1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_n1) begin
      operand_n2.ctrl <= magnitude_n1.ctrl;
      operand_n2.source <= magnitude_n1.ctrl.first ? SOURCES'(1) << SLOTS :
          SOURCES'(1) << magnitude_n1.ctrl.slot;
      if (magnitude_n1.ctrl.first) begin
        operand_n2.start <= tile_norm_bias[magnitude_n1.ctrl.tile][magnitude_n1.ctrl.slot[0]];
      end
      operand_n2.flags <= magnitude_n1.flags;
      operand_n2.sign <= magnitude_n1.sign;
      operand_n2.exp <= block_exp_n1;
      operand_n2.align <= align_n1;
      operand_n2.sig <= magnitude_n1.magnitude << leading_zeros_n1;
      operand_n2.trailing <= zero_n1 ? TRAILING_ZERO_SUM : magnitude_n1.trailing + leading_zeros_n1;
    end
  end

  assign norm_loop_valid_n2   = valid_n2;
  assign norm_loop_operand_n2 = operand_n2;

endmodule
