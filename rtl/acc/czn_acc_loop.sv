// FP32 accumulate loop of one pipe: acc = round(acc + S * 2^E), one rounding
// per block. The loop has four stages (align, add, normalize, round), and the
// four slots of an engine follow each other, so a slot register written by
// the round stage is read by the align stage exactly when the slot comes back.
// Both addends sit in a 74-bit window (carry, 70-bit significand, guard,
// round, sticky), wide enough to hold the block sum whole.
module czn_acc_loop
  import czn_acc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic norm_loop_valid_n2,
    input czn_acc_pkg::acc_operand_t norm_loop_operand_n2,
    output logic loop_buffer_valid_l4,
    output czn_acc_pkg::acc_result_t loop_buffer_result_l4
);

  localparam int unsigned LZC_W = $clog2(WIN_W + 1);

  acc_operand_t operand;
  logic [SLOTS-1:0][31:0] slot_value_q;

  assign operand = norm_loop_operand_n2;

  // Accumulator in, from the slot or from the bias on a tile's first block.
  // A tile without bias holds zeros as its bias.
  logic        [SOURCES-1:0][31:0] source_value;
  logic        [       31:0]       acc_value;
  logic                            acc_sign;
  logic        [        7:0]       acc_exp_field;
  logic                            acc_nan;
  logic                            acc_inf;
  logic signed [  EXP_W-1:0]       acc_exp;
  logic        [  SIG_W-1:0]       acc_sig;

  assign source_value = {operand.start, slot_value_q};

  always_comb begin
    acc_value = '0;
    for (int source = 0; source < SOURCES; source++) begin
      acc_value |= source_value[source] & {32{operand.source[source]}};
    end
  end

  assign acc_sign = acc_value[31];
  assign acc_exp_field = acc_value[30:23];
  assign acc_nan = (acc_exp_field == 8'hFF) && (acc_value[22:0] != '0);
  assign acc_inf = (acc_exp_field == 8'hFF) && (acc_value[22:0] == '0);
  assign acc_exp = (acc_exp_field == 8'd0) ? EXP_W'(1) : EXP_W'(acc_exp_field);
  assign acc_sig = {acc_exp_field != 8'd0, acc_value[22:0], {(SIG_W - 24) {1'b0}}};

  // Align
  logic         [BOUND_W-1:0] acc_exp_wide;
  logic                       acc_large;
  logic                       operand_saturated;
  logic                       acc_saturated;
  logic         [SHIFT_W-1:0] operand_shift;
  logic         [SHIFT_W-1:0] acc_shift;
  logic         [  WIN_W-2:0] operand_shifted;
  logic         [  WIN_W-2:0] acc_shifted;
  logic                       operand_sticky;
  logic                       acc_sticky;
  logic         [        4:0] acc_trailing_24;
  logic         [        8:0] acc_lowest;
  logic         [        8:0] operand_lowest;
  logic                       block_inf;
  logic                       valid_l1;
  acc_aligned_t               aligned_l1;

  // The exponent difference is never formed here. The accumulator's 8-bit
  // exponent is compared with bounds that the normalize stage prepared from
  // the block exponent, and each shift takes only the low seven bits of the
  // difference. Saturation clears the shifted value afterwards, so the compares
  // stay off the shifter's select.
  assign acc_exp_wide = BOUND_W'(acc_exp[7:0]);
  assign acc_large = acc_exp_wide >= operand.align.acc_larger;
  assign operand_saturated = acc_exp_wide >= operand.align.block_saturated;
  assign acc_saturated = acc_exp_wide < operand.align.acc_saturated;

  // Both operands are shifted, each by its own difference, and the smaller
  // one is picked last
  assign operand_shift = acc_exp[SHIFT_W-1:0] + operand.align.exp_negated;
  assign acc_shift = operand.exp[SHIFT_W-1:0] - acc_exp[SHIFT_W-1:0];
  assign operand_shifted = ({1'b0, operand.sig, 2'b00} >> operand_shift)
      & {(WIN_W - 1) {!operand_saturated}};
  assign acc_shifted = ({1'b0, acc_sig, 2'b00} >> acc_shift) & {(WIN_W - 1) {!acc_saturated}};

  // The sticky bit is set when the lowest one of the smaller operand lands at
  // or below window bit 0. Comparing its position with the shift is quicker
  // than masking the shifted-out bits.
  czn_acc_lzc #(
      .WIDTH(24)
  ) u_acc_tzc (
      .value({<<{acc_sig[SIG_W-1-:24]}}),
      .count(acc_trailing_24)
  );

  assign acc_lowest = (acc_sig == '0) ? '1 : 9'(3 + SIG_W - 24) + 9'(acc_trailing_24);
  assign operand_lowest = 9'(3) + 9'(operand.trailing);
  assign operand_sticky = operand_lowest <= (operand_saturated ? 9'(WIN_W) : 9'(operand_shift));
  assign acc_sticky = acc_lowest <= (acc_saturated ? 9'(WIN_W) : 9'(acc_shift));
  assign block_inf = operand.flags.is_inf && !operand.flags.is_nan;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_l1 <= 1'b0;
    end else begin
      valid_l1 <= norm_loop_valid_n2;
    end
  end

  always_ff @(posedge clk) begin
    if (norm_loop_valid_n2) begin
      aligned_l1.ctrl <= operand.ctrl;
      aligned_l1.special.is_nan <= operand.flags.is_nan || acc_nan
          || (block_inf && acc_inf && (operand.flags.inf_neg != acc_sign));
      aligned_l1.special.is_inf <= block_inf || acc_inf;
      aligned_l1.special.inf_sign <= block_inf ? operand.flags.inf_neg : acc_sign;
      aligned_l1.subtract <= acc_sign ^ operand.sign;
      aligned_l1.large_sign <= acc_large ? acc_sign : operand.sign;
      aligned_l1.small_sign <= acc_large ? operand.sign : acc_sign;
      aligned_l1.exp <= acc_large ? acc_exp : operand.exp;
      aligned_l1.larger <= {1'b0, acc_large ? acc_sig : operand.sig, 3'b000};
      aligned_l1.addend <= {WIN_W{acc_sign ^ operand.sign}}
          ^ (acc_large ? {operand_shifted, operand_sticky} : {acc_shifted, acc_sticky});
    end
  end

  // Add. A subtraction forms both differences and keeps the positive one.
  logic     [WIN_W-1:0] forward_sum;
  logic                 forward_carry;
  logic     [WIN_W-1:0] reverse_sum;
  logic                 reversed;
  logic                 valid_l2;
  acc_sum_t             sum_l2;

  czn_acc_adder #(
      .WIDTH(WIN_W)
  ) u_forward (
      .augend   (aligned_l1.larger),
      .addend   (aligned_l1.addend),
      .carry_in (aligned_l1.subtract),
      .sum      (forward_sum),
      .carry_out(forward_carry)
  );

  // The carry out of the reverse difference is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  czn_acc_adder #(
      .WIDTH(WIN_W)
  ) u_reverse (
      .augend   (~aligned_l1.addend),
      .addend   (~aligned_l1.larger),
      .carry_in (1'b1),
      .sum      (reverse_sum),
      .carry_out()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign reversed = aligned_l1.subtract && !forward_carry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_l2 <= 1'b0;
    end else begin
      valid_l2 <= valid_l1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_l1) begin
      sum_l2.ctrl <= aligned_l1.ctrl;
      sum_l2.special <= aligned_l1.special;
      sum_l2.sign <= reversed ? aligned_l1.small_sign : aligned_l1.large_sign;
      sum_l2.exp <= aligned_l1.exp;
      sum_l2.total <= reversed ? reverse_sum : forward_sum;
    end
  end

  // Normalize. The shift stops at the smallest normal exponent, which leaves
  // subnormal results with their rounding point in the right place.
  // Whether the stop applies is read from the sum's top bits against a mask
  // of the exponent, and the stopped shift runs beside the full one, so the
  // leading-zero count only drives its own shifter. The sticky bit compares
  // trailing and leading zeros instead of masking the shifted value.
  localparam int unsigned KEPT_W = 25;
  localparam int unsigned STICKY_TOP = WIN_W - KEPT_W - 1;

  logic          [ LZC_W-1:0] leading_zeros;
  logic          [ LZC_W-1:0] trailing_zeros;
  logic          [ WIN_W-1:0] limit_mask;
  logic                       shift_limited;
  logic          [ LZC_W-1:0] limit_shift;
  logic signed   [ EXP_W-1:0] exp_unlimited;
  logic          [KEPT_W-1:0] kept_full;
  logic          [KEPT_W-1:0] kept_limited;
  logic          [KEPT_W-1:0] kept;
  logic                       sticky_full;
  logic                       sticky_limited;
  logic                       valid_l3;
  acc_rounding_t              rounding_l3;

  czn_acc_lzc #(
      .WIDTH(WIN_W)
  ) u_lzc (
      .value(sum_l2.total),
      .count(leading_zeros)
  );

  czn_acc_lzc #(
      .WIDTH(WIN_W)
  ) u_tzc (
      .value({<<{sum_l2.total}}),
      .count(trailing_zeros)
  );

  // The stop applies when the top exp + 1 bits are all zero
  always_comb begin
    for (int bit_index = 0; bit_index < WIN_W; bit_index++) begin
      limit_mask[bit_index] = sum_l2.exp >= signed'(EXP_W'(WIN_W - 1 - bit_index));
    end
  end

  assign shift_limited = (sum_l2.exp < signed'(EXP_W'(WIN_W))) &&
      ((sum_l2.total & limit_mask) == '0);
  assign limit_shift = sum_l2.exp[LZC_W-1:0];

  // A limited shift always ends at biased exponent 1, so the exponent does
  // not wait for the shift amount
  assign exp_unlimited = sum_l2.exp + EXP_W'(1) - EXP_W'(leading_zeros);
  assign kept_full = KEPT_W'((sum_l2.total << leading_zeros) >> (WIN_W - KEPT_W));
  assign kept_limited = KEPT_W'((sum_l2.total << limit_shift) >> (WIN_W - KEPT_W));
  assign kept = shift_limited ? kept_limited : kept_full;

  // Bit i of the sum lands below the kept bits when i + shift <= STICKY_TOP.
  // A zero sum counts WIN_W trailing zeros and never sets it.
  assign sticky_full = ({1'b0, trailing_zeros} + {1'b0, leading_zeros}) <= (LZC_W + 1)'(STICKY_TOP);
  assign sticky_limited = ({1'b0, trailing_zeros} + {1'b0, limit_shift}) <= (LZC_W + 1)'(STICKY_TOP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_l3 <= 1'b0;
    end else begin
      valid_l3 <= valid_l2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_l2) begin
      rounding_l3.ctrl <= sum_l2.ctrl;
      rounding_l3.special <= sum_l2.special;
      rounding_l3.sign <= sum_l2.sign;
      rounding_l3.zero <= (sum_l2.total == '0);
      rounding_l3.exp <= shift_limited ? EXP_W'(1) : exp_unlimited;
      rounding_l3.sig <= kept[KEPT_W-1:1];
      rounding_l3.guard <= kept[0];
      rounding_l3.sticky <= shift_limited ? sticky_limited : sticky_full;
    end
  end

  // Round. The carry of the increment runs into the exponent field, which
  // also covers subnormal to normal and overflow to infinity.
  logic        round_up;
  logic        overflow;
  logic [ 7:0] exp_field_base;
  logic [30:0] magnitude;
  logic [31:0] result_value;

  assign round_up = rounding_l3.guard && (rounding_l3.sticky || rounding_l3.sig[0]);
  assign overflow = (rounding_l3.exp > EXP_FIELD_MAX);
  assign exp_field_base = 8'(rounding_l3.exp - EXP_W'(1));
  assign magnitude = {exp_field_base, 23'd0} + {7'd0, rounding_l3.sig} + {30'd0, round_up};

  always_comb begin
    if (rounding_l3.special.is_nan) begin
      result_value = czn_pkg::FP32_QNAN;
    end else if (rounding_l3.special.is_inf) begin
      result_value = {rounding_l3.special.inf_sign, 8'hFF, 23'd0};
    end else if (overflow) begin
      result_value = {rounding_l3.sign, 8'hFF, 23'd0};
    end else if (rounding_l3.zero) begin
      result_value = 32'd0;
    end else begin
      result_value = {rounding_l3.sign, magnitude};
    end
  end

  // Slot registers
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (valid_l3 && rounding_l3.ctrl.slot == 2'(slot)) begin
        slot_value_q[slot] <= result_value;
      end
    end
  end

  assign loop_buffer_valid_l4 = valid_l3;
  assign loop_buffer_result_l4.ctrl = rounding_l3.ctrl;
  assign loop_buffer_result_l4.value = result_value;

endmodule
