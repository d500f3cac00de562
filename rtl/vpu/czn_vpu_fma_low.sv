// Lower BF16 half of a lane in split mode: round(a * b + c) to BF16 for bits [15:0].
// It follows the stages of the FP32 datapath on a 38-bit window. The product comes from the
// shared multiplier array, which takes this half's significands in its low byte and hands the
// product back in stage 3, so the exponents, the alignment, the add, the normalization and the
// rounding are its own.
module czn_vpu_fma_low
  import czn_vpu_pkg::*;
(
    input  logic                  clk,
    input  logic [FMA_STAGES-1:0] stage_enable,
    input  logic [          15:0] a,
    input  logic [          15:0] b,
    input  logic [          15:0] c,
    output logic [           7:0] multiplicand,
    output logic [           7:0] multiplier,
    input  logic [          15:0] product,
    output logic [          15:0] result
);

  localparam int unsigned WINDOW_W = 38;
  localparam int unsigned PRODUCT_OFFSET = 11;
  localparam int signed ADDEND_TOP_POS = 29;
  localparam int signed POSITION_BIAS = 145;
  localparam int signed TOP_BIAS = 115;
  localparam int signed ZERO_PRODUCT_TOP = 19;
  localparam logic [15:0] BF16_QNAN = 16'h7FC0;
  localparam logic [14:0] BF16_INF = 15'h7F80;

  typedef logic [WINDOW_W-1:0] window_t;
  typedef logic signed [10:0] position_t;

  function automatic logic [7:0] significand(logic [14:0] magnitude);
    return {magnitude[14:7] != '0, magnitude[6:0]};
  endfunction

  function automatic logic [7:0] exponent(logic [7:0] field);
    return (field == '0) ? 8'd1 : field;
  endfunction

  // Classes of a BF16 magnitude
  function automatic logic is_nan(logic [14:0] magnitude);
    return (magnitude[14:7] == 8'hFF) && (magnitude[6:0] != '0);
  endfunction

  function automatic logic is_inf(logic [14:0] magnitude);
    return (magnitude[14:7] == 8'hFF) && (magnitude[6:0] == '0);
  endfunction

  function automatic logic is_zero(logic [14:0] magnitude);
    return magnitude == '0;
  endfunction

  function automatic logic [5:0] leading_zeros(window_t value);
    logic [5:0] count;
    count = 6'(WINDOW_W);
    for (int i = 0; i < WINDOW_W; i++) begin
      if (value[i]) begin
        count = 6'(WINDOW_W - 1 - i);
      end
    end
    return count;
  endfunction

  // Stage 1: unpack and special cases
  logic s1_product_sign;
  logic s1_addend_sign;
  logic [7:0] s1_c_significand;
  position_t s1_position;
  logic s1_epsilon;
  logic s1_subtract;
  logic s1_addend_zero;
  scale_t s1_top_exponent;
  logic s1_special;
  logic [15:0] s1_special_value;

  logic in_any_nan;
  logic in_product_inf;
  logic in_product_zero;
  logic in_addend_zero;
  logic in_product_sign;
  logic [8:0] in_exponent_sum;
  position_t in_position;
  logic in_anchor_addend;

  assign in_any_nan = is_nan(a[14:0]) || is_nan(b[14:0]) || is_nan(c[14:0]);
  assign in_product_inf = is_inf(a[14:0]) || is_inf(b[14:0]);
  assign in_product_zero = is_zero(a[14:0]) || is_zero(b[14:0]);
  assign in_addend_zero = is_zero(c[14:0]);
  assign in_product_sign = a[15] ^ b[15];
  assign in_exponent_sum = 9'(exponent(a[14:7])) + 9'(exponent(b[14:7]));
  assign in_position = position_t'(exponent(
      c[14:7]
  )) - position_t'(in_exponent_sum) + position_t'(POSITION_BIAS);
  assign in_anchor_addend = !in_product_zero && !in_addend_zero &&
      (in_position > position_t'(ADDEND_TOP_POS));

  // Significands for the shared array, registered there. A zero or negligible product is made
  // zero at the multiplier input, as in the FP32 datapath.
  assign multiplicand = (in_product_zero || in_anchor_addend) ? '0 : significand(a[14:0]);
  assign multiplier = significand(b[14:0]);

  always_ff @(posedge clk) begin
    if (stage_enable[0]) begin
      s1_product_sign <= in_product_sign;
      s1_addend_sign <= c[15];
      s1_subtract <= in_product_sign != c[15];
      s1_c_significand <= significand(c[14:0]);
      s1_addend_zero <= in_addend_zero;
      s1_epsilon <= in_anchor_addend;

      if (in_product_zero) begin
        s1_position <= position_t'(PRODUCT_OFFSET);
        s1_top_exponent <= scale_t'(exponent(c[14:7])) + scale_t'(ZERO_PRODUCT_TOP);
      end else if (in_anchor_addend) begin
        s1_position <= position_t'(ADDEND_TOP_POS);
        s1_top_exponent <= scale_t'(exponent(c[14:7])) + scale_t'(1);
      end else begin
        s1_position <= in_position;
        s1_top_exponent <= scale_t'(in_exponent_sum) - scale_t'(TOP_BIAS);
      end

      s1_special <= 1'b1;
      if (in_any_nan || (in_product_inf && in_product_zero) || (in_product_inf && is_inf(
              c[14:0]
          ) && (in_product_sign != c[15]))) begin
        s1_special_value <= BF16_QNAN;
      end else if (in_product_inf) begin
        s1_special_value <= {in_product_sign, BF16_INF};
      end else if (is_inf(c[14:0])) begin
        s1_special_value <= c;
      end else if (in_product_zero && in_addend_zero) begin
        s1_special_value <= {in_product_sign & c[15], 15'b0};
      end else begin
        s1_special <= 1'b0;
        s1_special_value <= '0;
      end
    end
  end

  // Stage 2: addend alignment, beside the shared partial products
  window_t s2_addend;
  logic s2_subtract;
  logic s2_epsilon;
  logic s2_product_sign;
  logic s2_addend_sign;
  scale_t s2_top_exponent;
  logic s2_special;
  logic [15:0] s2_special_value;

  window_t aligned_addend;
  position_t addend_right_shift;
  logic [7:0] addend_lost_mask;

  always_comb begin
    addend_right_shift = position_t'(1) - s1_position;
    addend_lost_mask = (addend_right_shift >= position_t'(8)) ? '1 :
        ((8'(1) << addend_right_shift) - 8'(1));
    if (s1_addend_zero) begin
      aligned_addend = '0;
    end else if (s1_position >= position_t'(1)) begin
      aligned_addend = window_t'(s1_c_significand) << s1_position;
    end else if (addend_right_shift >= position_t'(8)) begin
      aligned_addend = window_t'(1);
    end else begin
      aligned_addend = ((window_t'(s1_c_significand) >> addend_right_shift) << 1) |
          window_t'(|(s1_c_significand & addend_lost_mask));
    end
  end

  always_ff @(posedge clk) begin
    if (stage_enable[1]) begin
      s2_addend <= s1_subtract ? ~aligned_addend : aligned_addend;
      s2_subtract <= s1_subtract;
      s2_epsilon <= s1_epsilon;
      s2_product_sign <= s1_product_sign;
      s2_addend_sign <= s1_addend_sign;
      s2_top_exponent <= s1_top_exponent;
      s2_special <= s1_special;
      s2_special_value <= s1_special_value;
    end
  end

  // Stage 3: product from the shared array
  logic [15:0] s3_product;
  window_t s3_addend;
  logic s3_subtract;
  logic s3_epsilon;
  logic s3_product_sign;
  logic s3_addend_sign;
  scale_t s3_top_exponent;
  logic s3_special;
  logic [15:0] s3_special_value;

  always_ff @(posedge clk) begin
    if (stage_enable[2]) begin
      s3_product <= product;
      s3_addend <= s2_addend;
      s3_subtract <= s2_subtract;
      s3_epsilon <= s2_epsilon;
      s3_product_sign <= s2_product_sign;
      s3_addend_sign <= s2_addend_sign;
      s3_top_exponent <= s2_top_exponent;
      s3_special <= s2_special;
      s3_special_value <= s2_special_value;
    end
  end

  // Stage 4: add, or subtract with the addend inverted in stage 2
  logic [WINDOW_W:0] s4_sum;
  logic s4_subtract;
  logic s4_product_sign;
  logic s4_addend_sign;
  scale_t s4_top_exponent;
  logic s4_special;
  logic [15:0] s4_special_value;

  window_t product_window;

  assign product_window = (window_t'(s3_product) << PRODUCT_OFFSET) |
      window_t'({s3_epsilon & s3_subtract, s3_epsilon ^ s3_subtract});

  always_ff @(posedge clk) begin
    if (stage_enable[3]) begin
      s4_sum <= {1'b0, product_window} + {s3_subtract, s3_addend};
      s4_subtract <= s3_subtract;
      s4_product_sign <= s3_product_sign;
      s4_addend_sign <= s3_addend_sign;
      s4_top_exponent <= s3_top_exponent;
      s4_special <= s3_special;
      s4_special_value <= s3_special_value;
    end
  end

  // Stage 5: magnitude
  window_t s5_magnitude;
  logic s5_sign;
  logic s5_exact_zero;
  scale_t s5_top_exponent;
  logic s5_special;
  logic [15:0] s5_special_value;

  always_ff @(posedge clk) begin
    if (stage_enable[4]) begin
      if (s4_sum[WINDOW_W]) begin
        s5_magnitude <= ~s4_sum[WINDOW_W-1:0] + window_t'(1);
        s5_sign <= s4_addend_sign;
      end else begin
        s5_magnitude <= s4_sum[WINDOW_W-1:0];
        s5_sign <= s4_product_sign;
      end
      s5_exact_zero <= s4_subtract && (s4_sum == '0);
      s5_top_exponent <= s4_top_exponent;
      s5_special <= s4_special;
      s5_special_value <= s4_special_value;
    end
  end

  // Stage 6: leading-zero count, stopping at the subnormal boundary
  window_t s6_magnitude;
  scale_t s6_shift;
  scale_t s6_top_exponent;
  logic s6_sign;
  logic s6_exact_zero;
  logic s6_special;
  logic [15:0] s6_special_value;

  scale_t leading_shift;
  scale_t shift_limit;

  always_comb begin
    leading_shift = scale_t'(leading_zeros(s5_magnitude));
    shift_limit   = s5_top_exponent - scale_t'(1);
  end

  always_ff @(posedge clk) begin
    if (stage_enable[5]) begin
      s6_magnitude <= s5_magnitude;
      s6_shift <= (leading_shift < shift_limit) ? leading_shift : shift_limit;
      s6_top_exponent <= s5_top_exponent;
      s6_sign <= s5_sign;
      s6_exact_zero <= s5_exact_zero;
      s6_special <= s5_special;
      s6_special_value <= s5_special_value;
    end
  end

  // Stage 7: normalize
  logic [WINDOW_W-2:0] s7_normalized;
  logic s7_lost;
  scale_t s7_exponent;
  logic s7_sign;
  logic s7_exact_zero;
  logic s7_special;
  logic [15:0] s7_special_value;

  scale_t right_shift;
  window_t shifted;
  logic shifted_lost;

  always_comb begin
    right_shift = -s6_shift;
    if (s6_shift >= 0) begin
      shifted = s6_magnitude << s6_shift;
      shifted_lost = 1'b0;
    end else if (right_shift >= scale_t'(WINDOW_W)) begin
      shifted = '0;
      shifted_lost = s6_magnitude != '0;
    end else begin
      shifted = s6_magnitude >> right_shift;
      shifted_lost = |(s6_magnitude & ((window_t'(1) << right_shift) - window_t'(1)));
    end
  end

  always_ff @(posedge clk) begin
    if (stage_enable[6]) begin
      s7_normalized <= shifted[WINDOW_W-2:0];
      s7_lost <= shifted_lost;
      s7_exponent <= shifted[WINDOW_W-1] ? (s6_top_exponent - s6_shift) : '0;
      s7_sign <= s6_sign;
      s7_exact_zero <= s6_exact_zero;
      s7_special <= s6_special;
      s7_special_value <= s6_special_value;
    end
  end

  // Stage 8: round to nearest even and pack
  logic [15:0] s8_result;

  logic guard;
  logic sticky;
  logic round_up;
  logic [14:0] packed_value;
  logic [15:0] rounded;

  always_comb begin
    guard = s7_normalized[WINDOW_W-9];
    sticky = (|s7_normalized[WINDOW_W-10:0]) | s7_lost;
    round_up = guard && (sticky || s7_normalized[WINDOW_W-8]);
    packed_value = {s7_exponent[7:0], s7_normalized[WINDOW_W-2:WINDOW_W-8]} + 15'(round_up);
    if (s7_special) begin
      rounded = s7_special_value;
    end else if (s7_exact_zero) begin
      rounded = '0;
    end else if (s7_exponent >= scale_t'(255)) begin
      rounded = {s7_sign, BF16_INF};
    end else begin
      rounded = {s7_sign, packed_value};
    end
  end

  always_ff @(posedge clk) begin
    if (stage_enable[7]) begin
      s8_result <= rounded;
    end
  end

  // Stage 9 only aligns the result with the FP32 datapath
  logic [15:0] s9_result;

  always_ff @(posedge clk) begin
    if (stage_enable[8]) begin
      s9_result <= s8_result;
    end
  end

  assign result = s9_result;

endmodule
