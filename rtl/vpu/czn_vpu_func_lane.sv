// One pipe of the function unit: VEXP2, VRCP or VRSQRT of one FP32 value in ten stages.
// The input is reduced to a table row, a 24-bit step and a power of two, the quadratic is
// summed in fixed point, and the sum is rounded once to FP32 at its final position, subnormal
// or overflowing results included. Stage n registers its result when stage_enable[n-1] is set.
module czn_vpu_func_lane
  import czn_vpu_pkg::*;
  import czn_vpu_func_pkg::*;
(
    input  logic                       clk,
    input  logic     [FUNC_STAGES-1:0] stage_enable,
    input  func_op_e                   lane_op,
    input  logic     [           31:0] lane_operand,
    output logic     [           31:0] lane_result
);

  localparam int unsigned LINEAR_W = (C1_W - 1) + STEP_W;
  localparam int unsigned QUADRATIC_W = (C2_W - 1) + SQUARE_W;
  localparam int unsigned P2_W = QUADRATIC_W + 2;
  localparam int unsigned TOTAL_W = C0_W + STEP_W + 2;

  // Stage 1: classes, special results, subnormal leading zeros
  typedef struct packed {
    func_op_e    op;
    logic        sign;
    logic [7:0]  exponent;
    logic [22:0] fraction;
    logic [4:0]  zeros;
    logic        special;
    logic [31:0] special_value;
  } unpack_t;

  // Stage 2: normalized fraction and exponent, exp2 operand in fixed point
  typedef struct packed {
    func_op_e                op;
    logic                    sign;
    logic [22:0]             fraction;
    func_exp_t               exponent;
    logic [EXP2_FIXED_W-1:0] fixed_base;
    logic                    fixed_increment;
    logic                    special;
    logic [31:0]             special_value;
  } reduce_t;

  // Stage 3: table row, step and scale
  typedef struct packed {
    func_table_addr_t  addr;
    logic [STEP_W-1:0] step;
    func_exp_t         scale;
    logic              sign;
    logic              special;
    logic [31:0]       special_value;
  } index_t;

  // Stage 4: coefficients and the squared step
  typedef struct packed {
    func_coeff_t         coeff;
    logic [STEP_W-1:0]   step;
    logic [SQUARE_W-1:0] square;
    func_exp_t           scale;
    logic                sign;
    logic                special;
    logic [31:0]         special_value;
  } lookup_t;

  // Stage 5: products as sum and carry rows of their unsigned parts
  typedef struct packed {
    logic [C0_W-1:0]        c0;
    logic [LINEAR_W-1:0]    linear_sum;
    logic [LINEAR_W-1:0]    linear_carry;
    logic                   linear_negative;
    logic [STEP_W-1:0]      step;
    logic [QUADRATIC_W-1:0] quadratic_sum;
    logic [QUADRATIC_W-1:0] quadratic_carry;
    logic                   quadratic_negative;
    logic [SQUARE_W-1:0]    square;
    func_exp_t              scale;
    logic                   sign;
    logic                   special;
    logic [31:0]            special_value;
  } product_t;

  // Stage 6: the fixed-point result as two rows
  typedef struct packed {
    logic [TOTAL_W-1:0] sum_row;
    logic [TOTAL_W-1:0] carry_row;
    func_exp_t          scale;
    logic               sign;
    logic               special;
    logic [31:0]        special_value;
  } rows_t;

  // Stage 7: fixed-point result
  typedef struct packed {
    logic [POLY_W-1:0] poly;
    func_exp_t         scale;
    logic              sign;
    logic              special;
    logic [31:0]       special_value;
  } sum_t;

  // Stage 8: leading one at bit 31, result exponent, subnormal shift
  typedef struct packed {
    logic [POLY_W-1:0] poly;
    func_exp_t         exponent;
    logic [4:0]        denormal_shift;
    logic              normal;
    logic              sign;
    logic              special;
    logic [31:0]       special_value;
  } align_t;

  // Stage 9: significand at its final position with round and sticky bits
  typedef struct packed {
    logic [23:0] significand;
    logic        round_bit;
    logic        sticky;
    func_exp_t   exponent;
    logic        normal;
    logic        sign;
    logic        special;
    logic [31:0] special_value;
  } shift_t;

  unpack_t unpack_d, unpack_q1;
  reduce_t reduce_d, reduce_q2;
  index_t index_d, index_q3;
  lookup_t lookup_d, lookup_q4;
  product_t product_d, product_q5;
  rows_t rows_d, rows_q6;
  sum_t sum_d, sum_q7;
  align_t align_d, align_q8;
  shift_t shift_d, shift_q9;
  logic [31:0] result_d, result_q10;

  // Stage 1
  logic operand_nan;
  logic operand_inf;
  logic operand_zero;
  logic operand_tiny;
  logic exp2_underflow;
  logic exp2_overflow;

  assign operand_nan = fp32_is_nan(lane_operand);
  assign operand_inf = fp32_is_inf(lane_operand);
  assign operand_zero = fp32_is_zero(lane_operand);
  assign operand_tiny = lane_operand[30:23] < 8'd102;
  assign exp2_underflow = lane_operand[31] && (lane_operand[30:0] > 31'h4317_0000);
  assign exp2_overflow = !lane_operand[31] && (lane_operand[30:0] >= 31'h4300_0000);

  always_comb begin
    unpack_d.op = lane_op;
    unpack_d.sign = lane_operand[31];
    unpack_d.exponent = lane_operand[30:23];
    unpack_d.fraction = lane_operand[22:0];
    unpack_d.zeros = 5'd22;
    for (int i = 0; i < 23; i++) begin
      if (lane_operand[i]) begin
        unpack_d.zeros = 5'(22 - i);
      end
    end

    unpack_d.special = 1'b1;
    unpack_d.special_value = FP32_CANONICAL_NAN;
    unique case (lane_op)
      FUNC_RCP: begin
        if (operand_nan) begin
          unpack_d.special_value = FP32_CANONICAL_NAN;
        end else if (operand_zero) begin
          unpack_d.special_value = {lane_operand[31], FP32_POS_INF[30:0]};
        end else if (operand_inf) begin
          unpack_d.special_value = {lane_operand[31], 31'h0};
        end else begin
          unpack_d.special = 1'b0;
        end
      end
      FUNC_RSQRT: begin
        if (operand_zero) begin
          unpack_d.special_value = {lane_operand[31], FP32_POS_INF[30:0]};
        end else if (operand_nan || lane_operand[31]) begin
          unpack_d.special_value = FP32_CANONICAL_NAN;
        end else if (operand_inf) begin
          unpack_d.special_value = 32'h0;
        end else begin
          unpack_d.special = 1'b0;
        end
      end
      default: begin
        if (operand_nan) begin
          unpack_d.special_value = FP32_CANONICAL_NAN;
        end else if (exp2_underflow) begin
          unpack_d.special_value = 32'h0;
        end else if (exp2_overflow) begin
          unpack_d.special_value = FP32_POS_INF;
        end else if (operand_tiny) begin
          unpack_d.special_value = FP32_ONE;
        end else begin
          unpack_d.special = 1'b0;
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (stage_enable[0]) begin
      unpack_q1 <= unpack_d;
    end
  end

  // Stage 2
  logic signed [6:0] exp2_shift;
  logic [23:0] exp2_significand;
  logic [EXP2_FIXED_W-2:0] exp2_left;
  logic [23:0] exp2_right;
  logic [23:0] exp2_lost_mask;
  logic [EXP2_FIXED_W-2:0] exp2_magnitude;
  logic exp2_inexact;

  assign exp2_shift = 7'(signed'({1'b0, unpack_q1.exponent}) - 9'sd119);
  assign exp2_significand = {1'b1, unpack_q1.fraction};
  assign exp2_left = (EXP2_FIXED_W - 1)'(exp2_significand) << exp2_shift[3:0];
  assign exp2_right = exp2_significand >> (-exp2_shift);
  assign exp2_lost_mask = ~(24'hFF_FFFF << (-exp2_shift));

  always_comb begin
    reduce_d.op   = unpack_q1.op;
    reduce_d.sign = unpack_q1.sign;
    if (unpack_q1.exponent == '0) begin
      reduce_d.fraction = unpack_q1.fraction << (unpack_q1.zeros + 5'd1);
      reduce_d.exponent = -func_exp_t'(127) - func_exp_t'(unpack_q1.zeros);
    end else begin
      reduce_d.fraction = unpack_q1.fraction;
      reduce_d.exponent = func_exp_t'(unpack_q1.exponent) - func_exp_t'(127);
    end

    // An exp2 operand that is not special has an exponent field of 102 to 134, so the shift
    // into units of 2^-31 is -17 to 15
    if (exp2_shift >= 0) begin
      exp2_magnitude = exp2_left;
      exp2_inexact   = 1'b0;
    end else begin
      exp2_magnitude = (EXP2_FIXED_W - 1)'(exp2_right);
      exp2_inexact   = |(exp2_significand & exp2_lost_mask);
    end

    // floor(x * 2^31) of a negative x is -ceil(|x| * 2^31), which is ~magnitude when bits were
    // lost and ~magnitude + 1 when none were. We invert here and leave only the increment to
    // stage 3, because the sign would otherwise fan out to every bit in front of its adder.
    reduce_d.fixed_base = unpack_q1.sign ? ~{1'b0, exp2_magnitude} : {1'b0, exp2_magnitude};
    reduce_d.fixed_increment = unpack_q1.sign && !exp2_inexact;
    reduce_d.special = unpack_q1.special;
    reduce_d.special_value = unpack_q1.special_value;
  end

  always_ff @(posedge clk) begin
    if (stage_enable[1]) begin
      reduce_q2 <= reduce_d;
    end
  end

  // Stage 3
  logic signed [EXP2_FIXED_W-1:0] exp2_fixed;
  logic rsqrt_odd;
  func_exp_t rsqrt_even_exponent;

  assign exp2_fixed = reduce_q2.fixed_base + EXP2_FIXED_W'(reduce_q2.fixed_increment);
  assign rsqrt_odd = reduce_q2.exponent[0];
  assign rsqrt_even_exponent = reduce_q2.exponent - func_exp_t'(rsqrt_odd);

  always_comb begin
    index_d.step = {reduce_q2.fraction[15:0], 8'h00};
    index_d.sign = 1'b0;
    unique case (reduce_q2.op)
      FUNC_RCP: begin
        index_d.addr  = {2'b00, reduce_q2.fraction[22:16]};
        index_d.scale = -reduce_q2.exponent;
        index_d.sign  = reduce_q2.sign;
      end
      FUNC_RSQRT: begin
        index_d.addr  = RSQRT_BASE + {1'b0, rsqrt_odd, reduce_q2.fraction[22:16]};
        index_d.scale = -(rsqrt_even_exponent >>> 1);
      end
      default: begin
        index_d.addr  = EXP2_BASE + {2'b00, exp2_fixed[EXP2_FRAC_W-1:EXP2_FRAC_W-7]};
        index_d.step  = exp2_fixed[STEP_W-1:0];
        index_d.scale = func_exp_t'(signed'(exp2_fixed[EXP2_FIXED_W-1:EXP2_FRAC_W]));
      end
    endcase
    index_d.special = reduce_q2.special;
    index_d.special_value = reduce_q2.special_value;
  end

  always_ff @(posedge clk) begin
    if (stage_enable[2]) begin
      index_q3 <= index_d;
    end
  end

  // Stage 4
  func_coeff_t table_coeff;
  logic [SQUARE_W-1:0] step_top;
  logic [2*SQUARE_W-1:0] step_square;

  czn_vpu_func_table u_table (
      .table_addr (index_q3.addr),
      .table_coeff(table_coeff)
  );

  assign step_top = index_q3.step[STEP_W-1-:SQUARE_W];
  assign step_square = step_top * step_top;

  always_comb begin
    lookup_d.coeff = table_coeff;
    lookup_d.step = index_q3.step;
    lookup_d.square = SQUARE_W'(step_square >> SQUARE_W);
    lookup_d.scale = index_q3.scale;
    lookup_d.sign = index_q3.sign;
    lookup_d.special = index_q3.special;
    lookup_d.special_value = index_q3.special_value;
  end

  always_ff @(posedge clk) begin
    if (stage_enable[3]) begin
      lookup_q4 <= lookup_d;
    end
  end

  // Stage 5. A signed coefficient is its low bits, taken as unsigned, less its sign bit times
  // the top power of two, so the sign comes back as a correction in stage 6.
  czn_vpu_func_product #(
      .MULTIPLICAND_W(C1_W - 1),
      .MULTIPLIER_W  (STEP_W)
  ) u_linear (
      .multiplicand(lookup_q4.coeff.c1[C1_W-2:0]),
      .multiplier  (lookup_q4.step),
      .sum_row     (product_d.linear_sum),
      .carry_row   (product_d.linear_carry)
  );

  czn_vpu_func_product #(
      .MULTIPLICAND_W(C2_W - 1),
      .MULTIPLIER_W  (SQUARE_W)
  ) u_quadratic (
      .multiplicand(lookup_q4.coeff.c2[C2_W-2:0]),
      .multiplier  (lookup_q4.square),
      .sum_row     (product_d.quadratic_sum),
      .carry_row   (product_d.quadratic_carry)
  );

  always_comb begin
    product_d.c0 = lookup_q4.coeff.c0;
    product_d.linear_negative = lookup_q4.coeff.c1[C1_W-1];
    product_d.step = lookup_q4.step;
    product_d.quadratic_negative = lookup_q4.coeff.c2[C2_W-1];
    product_d.square = lookup_q4.square;
    product_d.scale = lookup_q4.scale;
    product_d.sign = lookup_q4.sign;
    product_d.special = lookup_q4.special;
    product_d.special_value = lookup_q4.special_value;
  end

  always_ff @(posedge clk) begin
    if (stage_enable[4]) begin
      product_q5 <= product_d;
    end
  end

  // Stage 6: P2 = floor(C2 * Q / 2^16) is added out, then (C0 + P2) * 2^24 + C1 * T is
  // brought to two rows. Its bits from 2^24 up are C0 + P1 + P2. A correction row is the
  // complement of the value, and the 1 that completes its negation goes in at bit 0 of a
  // carry row, which is always free.
  logic [P2_W-1:0] quadratic_correction;
  logic [P2_W-1:0] quadratic_first_sum;
  logic [P2_W-1:0] quadratic_first_carry;
  logic [P2_W-1:0] quadratic_total;
  logic signed [C2_W-1:0] quadratic;
  logic [TOTAL_W-1:0] c0_row;
  logic [TOTAL_W-1:0] linear_sum_row;
  logic [TOTAL_W-1:0] linear_carry_row;
  logic [TOTAL_W-1:0] linear_correction;
  logic [TOTAL_W-1:0] quadratic_row;
  logic [TOTAL_W-1:0] first_sum;
  logic [TOTAL_W-1:0] first_carry;
  logic [TOTAL_W-1:0] second_sum;
  logic [TOTAL_W-1:0] second_carry;

  assign quadratic_correction = product_q5.quadratic_negative ?
      ~(P2_W'(product_q5.square) << (C2_W - 1)) : '0;
  assign quadratic_first_sum = P2_W'(product_q5.quadratic_sum) ^
      P2_W'(product_q5.quadratic_carry) ^ quadratic_correction;
  assign quadratic_first_carry = {
    ((P2_W - 1)'(product_q5.quadratic_sum) & (P2_W - 1)'(product_q5.quadratic_carry)) |
        ((P2_W - 1)'(product_q5.quadratic_sum) & quadratic_correction[P2_W-2:0]) |
        ((P2_W - 1)'(product_q5.quadratic_carry) & quadratic_correction[P2_W-2:0]),
    product_q5.quadratic_negative
  };

  czn_vpu_adder #(
      .WIDTH  (P2_W),
      .SEGMENT(8)
  ) u_quadratic_adder (
      .augend(quadratic_first_sum),
      .addend(quadratic_first_carry),
      .sum   (quadratic_total)
  );

  assign quadratic = C2_W'(signed'(quadratic_total) >>> SQUARE_W);

  assign c0_row = TOTAL_W'(product_q5.c0) << STEP_W;
  assign linear_sum_row = TOTAL_W'(product_q5.linear_sum);
  assign linear_carry_row = TOTAL_W'(product_q5.linear_carry);
  assign linear_correction = product_q5.linear_negative ?
      ~(TOTAL_W'(product_q5.step) << (C1_W - 1)) : '0;
  assign quadratic_row = TOTAL_W'(quadratic) << STEP_W;

  // Three levels of 3:2 compression, the first two beside the P2 adder
  assign first_sum = c0_row ^ linear_sum_row ^ linear_carry_row;
  assign first_carry = {
    ((c0_row[TOTAL_W-2:0] & linear_sum_row[TOTAL_W-2:0]) |
        (c0_row[TOTAL_W-2:0] & linear_carry_row[TOTAL_W-2:0]) |
        (linear_sum_row[TOTAL_W-2:0] & linear_carry_row[TOTAL_W-2:0])),
    product_q5.linear_negative
  };
  assign second_sum = first_sum ^ first_carry ^ linear_correction;
  assign second_carry = {
    ((first_sum[TOTAL_W-2:0] & first_carry[TOTAL_W-2:0]) |
        (first_sum[TOTAL_W-2:0] & linear_correction[TOTAL_W-2:0]) |
        (first_carry[TOTAL_W-2:0] & linear_correction[TOTAL_W-2:0])),
    1'b0
  };

  always_comb begin
    rows_d.sum_row = second_sum ^ second_carry ^ quadratic_row;
    rows_d.carry_row = {
      ((second_sum[TOTAL_W-2:0] & second_carry[TOTAL_W-2:0]) |
          (second_sum[TOTAL_W-2:0] & quadratic_row[TOTAL_W-2:0]) |
          (second_carry[TOTAL_W-2:0] & quadratic_row[TOTAL_W-2:0])),
      1'b0
    };
    rows_d.scale = product_q5.scale;
    rows_d.sign = product_q5.sign;
    rows_d.special = product_q5.special;
    rows_d.special_value = product_q5.special_value;
  end

  always_ff @(posedge clk) begin
    if (stage_enable[5]) begin
      rows_q6 <= rows_d;
    end
  end

  // Stage 7: the carry-propagate add. The bits below 2^-30 and the sign bit, which is known
  // to be clear, are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TOTAL_W-1:0] total;
  /* verilator lint_on UNUSEDSIGNAL */

  czn_vpu_adder #(
      .WIDTH  (TOTAL_W),
      .SEGMENT(8)
  ) u_total_adder (
      .augend(rows_q6.sum_row),
      .addend(rows_q6.carry_row),
      .sum   (total)
  );

  always_comb begin
    sum_d.poly = total[STEP_W+:POLY_W];
    sum_d.scale = rows_q6.scale;
    sum_d.sign = rows_q6.sign;
    sum_d.special = rows_q6.special;
    sum_d.special_value = rows_q6.special_value;
  end

  always_ff @(posedge clk) begin
    if (stage_enable[6]) begin
      sum_q7 <= sum_d;
    end
  end

  // Stage 8
  logic [1:0] lead_shift;
  func_exp_t result_exponent;
  func_exp_t denormal_amount;

  // The sum always lies in [2^28, 2^32)
  always_comb begin
    if (sum_q7.poly[31]) begin
      lead_shift = 2'd0;
    end else if (sum_q7.poly[30]) begin
      lead_shift = 2'd1;
    end else if (sum_q7.poly[29]) begin
      lead_shift = 2'd2;
    end else begin
      lead_shift = 2'd3;
    end
  end

  assign result_exponent = sum_q7.scale + func_exp_t'(1) - func_exp_t'(lead_shift);
  assign denormal_amount = -func_exp_t'(126) - result_exponent;

  always_comb begin
    align_d.poly = sum_q7.poly << lead_shift;
    align_d.exponent = result_exponent;
    align_d.normal = result_exponent >= -func_exp_t'(126);
    if (align_d.normal) begin
      align_d.denormal_shift = 5'd0;
    end else if (denormal_amount > func_exp_t'(31)) begin
      align_d.denormal_shift = 5'd31;
    end else begin
      align_d.denormal_shift = denormal_amount[4:0];
    end
    align_d.sign = sum_q7.sign;
    align_d.special = sum_q7.special;
    align_d.special_value = sum_q7.special_value;
  end

  always_ff @(posedge clk) begin
    if (stage_enable[7]) begin
      align_q8 <= align_d;
    end
  end

  // Stage 9
  logic [POLY_W-1:0] denormal_poly;
  logic [POLY_W-1:0] denormal_lost_mask;

  assign denormal_poly = align_q8.poly >> align_q8.denormal_shift;
  assign denormal_lost_mask = ~({POLY_W{1'b1}} << align_q8.denormal_shift);

  always_comb begin
    shift_d.significand = denormal_poly[31:8];
    shift_d.round_bit = denormal_poly[7];
    shift_d.sticky = (|denormal_poly[6:0]) || (|(align_q8.poly & denormal_lost_mask));
    shift_d.exponent = align_q8.exponent;
    shift_d.normal = align_q8.normal;
    shift_d.sign = align_q8.sign;
    shift_d.special = align_q8.special;
    shift_d.special_value = align_q8.special_value;
  end

  always_ff @(posedge clk) begin
    if (stage_enable[8]) begin
      shift_q9 <= shift_d;
    end
  end

  // Stage 10: round to nearest even and pack. The rounding carry runs from the significand
  // into the exponent field, which also turns the largest subnormal into the smallest normal.
  logic round_up;
  logic [7:0] biased_exponent;
  logic [30:0] packed_magnitude;
  logic overflow;

  assign round_up = shift_q9.round_bit && (shift_q9.sticky || shift_q9.significand[0]);
  assign biased_exponent = shift_q9.normal ? 8'(shift_q9.exponent + func_exp_t'(126)) : 8'd0;
  assign packed_magnitude = {biased_exponent, 23'h0} + 31'(shift_q9.significand) + 31'(round_up);
  assign overflow = shift_q9.normal &&
      ((shift_q9.exponent > func_exp_t'(127)) || (packed_magnitude >= FP32_POS_INF[30:0]));

  always_comb begin
    if (shift_q9.special) begin
      result_d = shift_q9.special_value;
    end else if (overflow) begin
      result_d = {shift_q9.sign, FP32_POS_INF[30:0]};
    end else begin
      result_d = {shift_q9.sign, packed_magnitude};
    end
  end

  always_ff @(posedge clk) begin
    if (stage_enable[9]) begin
      result_q10 <= result_d;
    end
  end

  assign lane_result = result_q10;

endmodule
