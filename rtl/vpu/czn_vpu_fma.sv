// One lane of the fused multiply-add, round(a * b + c) to FP32, or two of them to BF16.
// We place the product and the addend in one 102-bit window, add them exactly (addend bits
// below the window fold into a sticky bit), and normalize and round once, over nine stages.
// In BF16 the multiplier array is split, the upper half runs through this window rounded at
// eight bits and the lower half through czn_vpu_fma_low. The lane's simple operations ride
// through the stages as a bypass value, which the lane gives one stage after its operands.
module czn_vpu_fma
  import czn_vpu_pkg::*;
(
    input  logic                  clk,
    input  logic [FMA_STAGES-1:0] stage_enable,
    input  logic                  bf16,
    input  logic [          31:0] a,
    input  logic [          31:0] b,
    input  logic [          31:0] c,
    input  logic                  bypass,
    input  logic [          31:0] bypass_value,
    output logic [          31:0] result
);

  localparam int unsigned WINDOW_W = 102;
  localparam int unsigned PRODUCT_OFFSET = 27;
  localparam int signed ADDEND_TOP_POS = 77;
  localparam int unsigned SHIFT_W = 8;
  localparam int unsigned LOW_W = 52;
  localparam int unsigned HIGH_W = WINDOW_W - LOW_W;

  typedef logic [WINDOW_W-1:0] window_t;
  typedef logic signed [10:0] position_t;

  // Operand fields with the hidden bit, subnormal exponents read as 1
  function automatic logic [23:0] significand(logic [30:0] magnitude);
    return {magnitude[30:23] != '0, magnitude[22:0]};
  endfunction

  function automatic logic [7:0] exponent(logic [7:0] field);
    return (field == '0) ? 8'd1 : field;
  endfunction

  function automatic logic [6:0] leading_zeros(window_t value);
    logic [6:0] count;
    count = 7'(WINDOW_W);
    for (int i = 0; i < WINDOW_W; i++) begin
      if (value[i]) begin
        count = 7'(WINDOW_W - 1 - i);
      end
    end
    return count;
  endfunction

  // Operands of the FP32 window, the upper BF16 half alone in split mode
  logic split;
  logic [31:0] a_upper;
  logic [31:0] b_upper;
  logic [31:0] c_upper;

  assign split   = bf16 && !bypass;
  assign a_upper = {a[31:16], a[15:0] & {16{!bf16}}};
  assign b_upper = {b[31:16], b[15:0] & {16{!bf16}}};
  assign c_upper = {c[31:16], c[15:0] & {16{!bf16}}};

  // Lower BF16 half
  logic [ 7:0] low_multiplicand;
  logic [ 7:0] low_multiplier;
  logic [15:0] low_result;
  logic [47:0] product;

  czn_vpu_fma_low u_low (
      .clk         (clk),
      .stage_enable(stage_enable),
      .a           (a[15:0]),
      .b           (b[15:0]),
      .c           (c[15:0]),
      .multiplicand(low_multiplicand),
      .multiplier  (low_multiplier),
      .product     (product[15:0]),
      .result      (low_result)
  );

  // Stage 1: unpack and special cases
  logic s1_product_sign;
  logic s1_addend_sign;
  logic [23:0] s1_a_significand;
  logic [23:0] s1_b_significand;
  logic [23:0] s1_c_significand;
  position_t s1_position;
  logic s1_epsilon;
  logic s1_subtract;
  logic s1_addend_zero;
  scale_t s1_top_exponent;
  logic s1_bypass;
  logic s1_any_nan;
  logic s1_product_inf;
  logic s1_product_zero;
  logic s1_addend_inf;
  logic s1_bf16;

  logic in_any_nan;
  logic in_product_inf;
  logic in_product_zero;
  logic in_addend_zero;
  logic in_product_sign;
  logic [8:0] in_exponent_sum;
  position_t in_position;
  logic in_anchor_addend;

  assign in_any_nan = fp32_is_nan(a_upper) || fp32_is_nan(b_upper) || fp32_is_nan(c_upper);
  assign in_product_inf = fp32_is_inf(a_upper) || fp32_is_inf(b_upper);
  assign in_product_zero = fp32_is_zero(a_upper) || fp32_is_zero(b_upper);
  assign in_addend_zero = fp32_is_zero(c_upper);
  assign in_product_sign = a[31] ^ b[31];
  assign in_exponent_sum = 9'(exponent(a[30:23])) + 9'(exponent(b[30:23]));
  assign in_position = position_t'(exponent(
      c[30:23]
  )) - position_t'(in_exponent_sum) + position_t'(177);
  assign in_anchor_addend = !in_product_zero && !in_addend_zero && (in_position > position_t'(ADDEND_TOP_POS));

  always_ff @(posedge clk) begin
    if (stage_enable[0]) begin
      s1_product_sign <= in_product_sign;
      s1_addend_sign <= c[31];
      s1_subtract <= in_product_sign != c[31];
      // A zero or negligible product is made zero at the multiplier inputs, which keeps the
      // product window free of muxes in the add stage.
      s1_a_significand <= ((in_product_zero || in_anchor_addend) ? '0 : significand(
          a_upper[30:0]
      )) | {16'b0, split ? low_multiplicand : 8'b0};
      s1_b_significand <= significand(b_upper[30:0]) | {16'b0, split ? low_multiplier : 8'b0};
      s1_c_significand <= significand(c_upper[30:0]);
      s1_addend_zero <= in_addend_zero;
      s1_epsilon <= in_anchor_addend;
      s1_bf16 <= split;

      // The window anchors on the product, or on the addend when the product is zero or
      // lies wholly below a quarter of the addend's last place.
      if (in_product_zero) begin
        s1_position <= position_t'(PRODUCT_OFFSET);
        s1_top_exponent <= scale_t'(exponent(c[30:23])) + scale_t'(51);
      end else if (in_anchor_addend) begin
        s1_position <= position_t'(ADDEND_TOP_POS);
        s1_top_exponent <= scale_t'(exponent(c[30:23])) + scale_t'(1);
      end else begin
        s1_position <= in_position;
        s1_top_exponent <= scale_t'(in_exponent_sum) - scale_t'(99);
      end

      // Only the operand classes are kept here, and the special result is picked from them
      // in stage 2, so its 32-bit select is off the operand path.
      s1_bypass <= bypass;
      s1_any_nan <= in_any_nan;
      s1_product_inf <= in_product_inf;
      s1_product_zero <= in_product_zero;
      s1_addend_inf <= fp32_is_inf(c_upper);
    end
  end

  // Stage 2: partial products in carry-save form and addend alignment
  logic [47:0] s2_product_sum;
  logic [47:0] s2_product_carry;
  window_t s2_addend;
  logic s2_subtract;
  logic s2_epsilon;
  logic s2_product_sign;
  logic s2_addend_sign;
  scale_t s2_top_exponent;
  logic s2_special;
  logic [31:0] s2_special_value;
  logic s2_bf16;

  window_t aligned_addend;
  logic [SHIFT_W-1:0] addend_right_shift;
  logic [23:0] addend_lost_mask;
  logic [47:0] product_sum;
  logic [47:0] product_carry;

  // The product stays in two rows here and the carries resolve in stage 3, because
  // synthesis gave the partial products of the stage a slow ripple adder.
  czn_vpu_product_tree #(
      .WIDTH(24),
      .PART (8)
  ) u_product_tree (
      .split       (s1_bf16),
      .multiplicand(s1_a_significand),
      .multiplier  (s1_b_significand),
      .sum_row     (product_sum),
      .carry_row   (product_carry)
  );

  always_comb begin
    addend_right_shift = SHIFT_W'(position_t'(1) - s1_position);
    addend_lost_mask = (addend_right_shift >= SHIFT_W'(24)) ? '1 :
        ((24'(1) << addend_right_shift) - 24'(1));
    if (s1_addend_zero) begin
      aligned_addend = '0;
    end else if (s1_position >= position_t'(1)) begin
      aligned_addend = window_t'(s1_c_significand) << s1_position;
    end else if (addend_right_shift >= SHIFT_W'(24)) begin
      aligned_addend = window_t'(1);
    end else begin
      aligned_addend = ((window_t'(s1_c_significand) >> addend_right_shift) << 1) |
          window_t'(|(s1_c_significand & addend_lost_mask));
    end
  end

  // Special results, in order: the bypass value, NaN (also from inf * 0 and inf - inf), an
  // infinite product, an infinite addend, and the zero from two zeros.
  logic special;
  logic [31:0] special_value;

  always_comb begin
    special = 1'b1;
    if (s1_bypass) begin
      special_value = bypass_value;
    end else if (s1_any_nan || (s1_product_inf && s1_product_zero) ||
        (s1_product_inf && s1_addend_inf && s1_subtract)) begin
      special_value = czn_pkg::FP32_QNAN;
    end else if (s1_product_inf) begin
      special_value = {s1_product_sign, FP32_POS_INF[30:0]};
    end else if (s1_addend_inf) begin
      special_value = {s1_addend_sign, FP32_POS_INF[30:0]};
    end else if (s1_product_zero && s1_addend_zero) begin
      special_value = {s1_product_sign & s1_addend_sign, 31'b0};
    end else begin
      special = 1'b0;
      special_value = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_enable[1]) begin
      s2_product_sum <= product_sum;
      s2_product_carry <= product_carry;
      s2_addend <= s1_subtract ? ~aligned_addend : aligned_addend;
      s2_subtract <= s1_subtract;
      s2_epsilon <= s1_epsilon;
      s2_product_sign <= s1_product_sign;
      s2_addend_sign <= s1_addend_sign;
      s2_top_exponent <= s1_top_exponent;
      s2_special <= special;
      s2_special_value <= special_value;
      s2_bf16 <= s1_bf16;
    end
  end

  // Stage 3: product
  logic [47:0] s3_product;
  window_t s3_addend;
  logic s3_subtract;
  logic s3_epsilon;
  logic s3_product_sign;
  logic s3_addend_sign;
  scale_t s3_top_exponent;
  logic s3_special;
  logic [31:0] s3_special_value;
  logic s3_bf16;

  czn_vpu_adder #(
      .WIDTH  (48),
      .SEGMENT(8)
  ) u_product_adder (
      .augend(s2_product_sum),
      .addend(s2_product_carry),
      .sum   (product)
  );

  always_ff @(posedge clk) begin
    if (stage_enable[2]) begin
      s3_product <= {product[47:32], product[31:0] & {32{!s2_bf16}}};
      s3_addend <= s2_addend;
      s3_subtract <= s2_subtract;
      s3_epsilon <= s2_epsilon;
      s3_product_sign <= s2_product_sign;
      s3_addend_sign <= s2_addend_sign;
      s3_top_exponent <= s2_top_exponent;
      s3_special <= s2_special;
      s3_special_value <= s2_special_value;
      s3_bf16 <= s2_bf16;
    end
  end

  // Stage 4: the add, or the two's complement subtract with the addend inverted in stage 2.
  // Its +1 goes into the product window's low bits, which are free.
  logic [WINDOW_W:0] s4_sum;
  logic s4_subtract;
  logic s4_product_sign;
  logic s4_addend_sign;
  scale_t s4_top_exponent;
  logic s4_special;
  logic [31:0] s4_special_value;
  logic s4_bf16;

  window_t product_window;
  logic [WINDOW_W:0] window_sum;

  assign product_window = (window_t'(s3_product) << PRODUCT_OFFSET) |
      window_t'({s3_epsilon & s3_subtract, s3_epsilon ^ s3_subtract});

  czn_vpu_adder #(
      .WIDTH  (WINDOW_W + 1),
      .SEGMENT(10)
  ) u_window_adder (
      .augend({1'b0, product_window}),
      .addend({s3_subtract, s3_addend}),
      .sum   (window_sum)
  );

  always_ff @(posedge clk) begin
    if (stage_enable[3]) begin
      s4_sum <= window_sum;
      s4_subtract <= s3_subtract;
      s4_product_sign <= s3_product_sign;
      s4_addend_sign <= s3_addend_sign;
      s4_top_exponent <= s3_top_exponent;
      s4_special <= s3_special;
      s4_special_value <= s3_special_value;
      s4_bf16 <= s3_bf16;
    end
  end

  // Stage 5: negate a negative result, low half first
  logic [LOW_W-1:0] s5_magnitude_low;
  logic s5_low_carry;
  logic [HIGH_W-1:0] s5_high;
  logic s5_sign;
  logic s5_exact_zero;
  scale_t s5_top_exponent;
  logic s5_special;
  logic [31:0] s5_special_value;
  logic s5_bf16;

  logic [HIGH_W:0] raw_high;
  logic [LOW_W-1:0] raw_low;

  assign raw_high = s4_sum[WINDOW_W:LOW_W];
  assign raw_low  = s4_sum[LOW_W-1:0];

  always_ff @(posedge clk) begin
    if (stage_enable[4]) begin
      if (raw_high[HIGH_W]) begin
        {s5_low_carry, s5_magnitude_low} <= {1'b0, ~raw_low} + (LOW_W + 1)'(1);
        s5_high <= ~raw_high[HIGH_W-1:0];
        s5_sign <= s4_addend_sign;
      end else begin
        s5_low_carry <= 1'b0;
        s5_magnitude_low <= raw_low;
        s5_high <= raw_high[HIGH_W-1:0];
        s5_sign <= s4_product_sign;
      end
      s5_exact_zero <= s4_subtract && (raw_low == '0) && (raw_high == '0);
      s5_top_exponent <= s4_top_exponent;
      s5_special <= s4_special;
      s5_special_value <= s4_special_value;
      s5_bf16 <= s4_bf16;
    end
  end

  // Stage 6: high half of the magnitude. The increment is a carry-select adder, because
  // synthesis made the plain increment a ripple chain that missed the clock.
  window_t s6_magnitude;
  logic s6_sign;
  logic s6_exact_zero;
  scale_t s6_top_exponent;
  logic s6_special;
  logic [31:0] s6_special_value;
  logic s6_bf16;

  logic [HIGH_W-1:0] magnitude_high;

  czn_vpu_adder #(
      .WIDTH  (HIGH_W),
      .SEGMENT(10)
  ) u_high_increment (
      .augend(s5_high),
      .addend(HIGH_W'(s5_low_carry)),
      .sum   (magnitude_high)
  );

  always_ff @(posedge clk) begin
    if (stage_enable[5]) begin
      s6_magnitude <= {magnitude_high, s5_magnitude_low};
      s6_sign <= s5_sign;
      s6_exact_zero <= s5_exact_zero;
      s6_top_exponent <= s5_top_exponent;
      s6_special <= s5_special;
      s6_special_value <= s5_special_value;
      s6_bf16 <= s5_bf16;
    end
  end

  // Stage 7: normalize shift, stopping at the subnormal boundary
  window_t s7_magnitude;
  scale_t s7_shift;
  logic s7_normal;
  scale_t s7_exponent;
  logic s7_sign;
  logic s7_exact_zero;
  logic s7_special;
  logic [31:0] s7_special_value;
  logic s7_bf16;

  scale_t leading_shift;
  scale_t shift_limit;
  logic normal;

  // The shifted magnitude has its top bit set when it is not zero and the subnormal limit
  // lets the shift reach its leading one, and then the shift equals the leading count. We
  // register that flag and the exponent here, because in stage 8 they waited for the shifter.
  always_comb begin
    leading_shift = scale_t'(leading_zeros(s6_magnitude));
    shift_limit   = s6_top_exponent - scale_t'(1);
    normal        = (s6_magnitude != '0) && (leading_shift <= shift_limit);
  end

  always_ff @(posedge clk) begin
    if (stage_enable[6]) begin
      s7_magnitude <= s6_magnitude;
      s7_shift <= (leading_shift < shift_limit) ? leading_shift : shift_limit;
      s7_normal <= normal;
      s7_exponent <= s6_top_exponent - leading_shift;
      s7_sign <= s6_sign;
      s7_exact_zero <= s6_exact_zero;
      s7_special <= s6_special;
      s7_special_value <= s6_special_value;
      s7_bf16 <= s6_bf16;
    end
  end

  // Stage 8: normalize
  logic [WINDOW_W-2:0] s8_normalized;
  logic s8_lost;
  scale_t s8_exponent;
  logic s8_sign;
  logic s8_exact_zero;
  logic s8_special;
  logic [31:0] s8_special_value;
  logic s8_bf16;

  logic [SHIFT_W-1:0] right_shift;
  window_t shifted;
  logic shifted_lost;

  always_comb begin
    right_shift = (s7_shift < -scale_t'(WINDOW_W)) ? SHIFT_W'(WINDOW_W) : SHIFT_W'(-s7_shift);
    if (s7_shift >= 0) begin
      shifted = s7_magnitude << s7_shift;
      shifted_lost = 1'b0;
    end else if (right_shift >= SHIFT_W'(WINDOW_W)) begin
      shifted = '0;
      shifted_lost = s7_magnitude != '0;
    end else begin
      shifted = s7_magnitude >> right_shift;
      shifted_lost = |(s7_magnitude & ((window_t'(1) << right_shift) - window_t'(1)));
    end
  end

  always_ff @(posedge clk) begin
    if (stage_enable[7]) begin
      s8_normalized <= shifted[WINDOW_W-2:0];
      s8_lost <= shifted_lost;
      s8_exponent <= s7_normal ? s7_exponent : '0;
      s8_sign <= s7_sign;
      s8_exact_zero <= s7_exact_zero;
      s8_special <= s7_special;
      s8_special_value <= s7_special_value;
      s8_bf16 <= s7_bf16;
    end
  end

  // Stage 9: round to nearest even and pack
  logic [31:0] s9_result;

  logic guard;
  logic sticky;
  logic last_place;
  logic round_up;
  logic overflow;
  logic [30:0] fp32_packed;
  logic [14:0] bf16_packed;
  logic [31:0] rounded;

  always_comb begin
    if (s8_bf16) begin
      last_place = s8_normalized[94];
      guard = s8_normalized[93];
      sticky = (|s8_normalized[92:0]) | s8_lost;
    end else begin
      last_place = s8_normalized[78];
      guard = s8_normalized[77];
      sticky = (|s8_normalized[76:0]) | s8_lost;
    end
    round_up = guard && (sticky || last_place);
    overflow = s8_exponent >= scale_t'(255);
    fp32_packed = {s8_exponent[7:0], s8_normalized[100:78]} + 31'(round_up);
    bf16_packed = {s8_exponent[7:0], s8_normalized[100:94]} + 15'(round_up);
    if (s8_special) begin
      rounded = s8_special_value;
    end else if (s8_exact_zero) begin
      rounded = '0;
    end else if (overflow) begin
      rounded = {s8_sign, FP32_POS_INF[30:0]};
    end else if (s8_bf16) begin
      rounded = {s8_sign, bf16_packed, 16'b0};
    end else begin
      rounded = {s8_sign, fp32_packed};
    end
  end

  logic s9_bf16;

  always_ff @(posedge clk) begin
    if (stage_enable[8]) begin
      s9_result <= rounded;
      s9_bf16   <= s8_bf16;
    end
  end

  assign result = {s9_result[31:16], s9_bf16 ? low_result : s9_result[15:0]};

endmodule
