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
      magnitude_n1.zero <= (block_sum == '0);
      magnitude_n1.magnitude <= block_magnitude;
      magnitude_n1.trailing <= block_trailing;
      magnitude_n1.exp <= dpe_norm_result.exp;
    end
  end

  // Leading one to the top. The accumulator source goes along as a one-hot
  // select, and the column's bias is picked here to keep it off the loop.
  logic [BIT_COUNT_W-1:0] leading_zeros_n1;
  logic zero_n1;

  czn_acc_lzc #(
      .WIDTH(SIG_W)
  ) u_lzc (
      .value(magnitude_n1.magnitude),
      .count(leading_zeros_n1)
  );

  assign zero_n1 = magnitude_n1.zero;

  // Exponent and alignment terms
  // The count arrives last, so everything that depends on the block's exponent alone is formed
  // beside the count from flops: the exponent of an unshifted sum, each bound's range tests
  // against every possible count, and the decremented upper bits. The count then only meets
  // 7-bit compares and 7-bit subtracts with a carry select.
  localparam int unsigned BOUND_MAX = 256;
  localparam logic signed [EXP_W:0] COUNT_SPAN = (EXP_W + 1)'(1 << BIT_COUNT_W);
  localparam logic signed [EXP_W:0] BOUND_TOP = (EXP_W + 1)'(BOUND_MAX);
  localparam logic signed [EXP_W:0] HIGH_FROM = (EXP_W + 1)'(BOUND_MAX + 1);

  typedef struct packed {
    logic                               low_always;
    logic                               low_never;
    logic [BIT_COUNT_W-1:0]             low_limit;
    logic                               high_always;
    logic                               high_never;
    logic [BIT_COUNT_W-1:0]             high_limit;
    logic [BOUND_W-1:0]                 value;
    logic [BOUND_W-1:BIT_COUNT_W]       value_less;
  } bound_base_t;

  function automatic logic [BOUND_W-1:0] exp_bound(logic signed [EXP_W:0] value);
    if (value < 0) begin
      return '0;
    end else if (value > BOUND_TOP) begin
      return BOUND_W'(BOUND_MAX);
    end
    return BOUND_W'(value);
  endfunction

  // Tests of exp_bound(base - count) for a count of 0 to 2^BIT_COUNT_W - 1
  function automatic bound_base_t bound_base(logic signed [EXP_W:0] base);
    bound_base_t terms;
    logic signed [EXP_W:0] over;
    over = base - HIGH_FROM;
    terms.low_always = (base < 0);
    terms.low_never = (base >= COUNT_SPAN);
    terms.low_limit = base[BIT_COUNT_W-1:0];
    terms.high_always = (over >= COUNT_SPAN - 1);
    terms.high_never = (over < 0);
    terms.high_limit = over[BIT_COUNT_W-1:0];
    terms.value = base[BOUND_W-1:0];
    terms.value_less = base[BOUND_W-1:BIT_COUNT_W] - 1'b1;
    return terms;
  endfunction

  function automatic logic [BOUND_W-1:0] bound_after(bound_base_t terms,
                                                     logic [BIT_COUNT_W-1:0] count);
    logic below;
    logic above;
    logic [BIT_COUNT_W:0] value_low;
    below = terms.low_always || (!terms.low_never && (terms.low_limit < count));
    above = terms.high_always || (!terms.high_never && (count <= terms.high_limit));
    value_low = {1'b0, terms.value[BIT_COUNT_W-1:0]} - {1'b0, count};
    if (below) begin
      return '0;
    end else if (above) begin
      return BOUND_W'(BOUND_MAX);
    end
    return {
      value_low[BIT_COUNT_W] ? terms.value_less : terms.value[BOUND_W-1:BIT_COUNT_W],
      value_low[BIT_COUNT_W-1:0]
    };
  endfunction

  logic signed [EXP_W-1:0] exp_top_n1;
  logic [EXP_W-1:BIT_COUNT_W] exp_top_less_n1;
  logic [BIT_COUNT_W:0] exp_low_n1;
  logic signed [EXP_W-1:0] block_exp_n1;
  bound_base_t larger_base_n1;
  bound_base_t block_saturated_base_n1;
  bound_base_t acc_saturated_base_n1;
  acc_align_terms_t align_n1;
  acc_align_terms_t align_zero;

  assign exp_top_n1 = EXP_W'(magnitude_n1.exp) + EXP_W'(SIG_W - 1 + EXP_BIAS);
  assign exp_top_less_n1 = exp_top_n1[EXP_W-1:BIT_COUNT_W] - 1'b1;
  assign larger_base_n1 = bound_base((EXP_W + 1)'(exp_top_n1));
  assign block_saturated_base_n1 = bound_base((EXP_W + 1)'(exp_top_n1) + (EXP_W + 1)'(128));
  assign acc_saturated_base_n1 = bound_base((EXP_W + 1)'(exp_top_n1) - (EXP_W + 1)'(127));

  // A zero sum takes constant terms
  always_comb begin
    align_zero.acc_larger = exp_bound((EXP_W + 1)'(EXP_ZERO_SUM));
    align_zero.block_saturated = exp_bound((EXP_W + 1)'(EXP_ZERO_SUM) + (EXP_W + 1)'(128));
    align_zero.acc_saturated = exp_bound((EXP_W + 1)'(EXP_ZERO_SUM) - (EXP_W + 1)'(127));
    align_zero.exp_negated = SHIFT_W'(-EXP_ZERO_SUM);
  end

  assign exp_low_n1 = {1'b0, exp_top_n1[BIT_COUNT_W-1:0]} - {1'b0, leading_zeros_n1};

  always_comb begin
    block_exp_n1 = {
      exp_low_n1[BIT_COUNT_W] ? exp_top_less_n1 : exp_top_n1[EXP_W-1:BIT_COUNT_W],
      exp_low_n1[BIT_COUNT_W-1:0]
    };
    align_n1.acc_larger = bound_after(larger_base_n1, leading_zeros_n1);
    align_n1.block_saturated = bound_after(block_saturated_base_n1, leading_zeros_n1);
    align_n1.acc_saturated = bound_after(acc_saturated_base_n1, leading_zeros_n1);
    align_n1.exp_negated = SHIFT_W'(leading_zeros_n1) - exp_top_n1[SHIFT_W-1:0];
    if (zero_n1) begin
      block_exp_n1 = EXP_ZERO_SUM;
      align_n1 = align_zero;
    end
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
