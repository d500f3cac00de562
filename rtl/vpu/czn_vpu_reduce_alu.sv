// FP32 add or maximum of the reduction unit, five stages, one op per cycle. The add rounds
// as VADD does (RNE, subnormals, overflow to infinity, canonical NaN, +0 for an exact zero of
// opposite signs), and the maximum follows VMAX. The maximum is decided in the first stage and
// carried along, so both ops have the same latency. Stage n registers when stage_enable[n-1].
module czn_vpu_reduce_alu
  import czn_vpu_pkg::*;
  import czn_vpu_func_pkg::*;
(
    input  logic                               clk,
    input  logic       [REDUCE_ALU_STAGES-1:0] stage_enable,
    input  reduce_op_e                         alu_op,
    input  logic       [                 31:0] alu_a,
    input  logic       [                 31:0] alu_b,
    output logic       [                 31:0] alu_result
);

  // Significands carry a guard, a round and a sticky bit below the 24 bits of the value
  localparam int unsigned SIG_W = 27;

  typedef struct packed {
    logic             sign;
    logic [7:0]       exponent;
    logic [SIG_W-1:0] larger;
    logic [SIG_W-1:0] smaller;
    logic [4:0]       distance;
    logic             beyond;
    logic             subtract;
    logic             zero_sign;
    logic             bypass;
    logic [31:0]      bypass_value;
  } swap_t;

  typedef struct packed {
    logic             sign;
    logic [7:0]       exponent;
    logic [SIG_W-1:0] larger;
    logic [SIG_W-1:0] smaller;
    logic             subtract;
    logic             zero_sign;
    logic             bypass;
    logic [31:0]      bypass_value;
  } align_t;

  typedef struct packed {
    logic           sign;
    logic [7:0]     exponent;
    logic [SIG_W:0] total;
    logic           zero_sign;
    logic           bypass;
    logic [31:0]    bypass_value;
  } add_t;

  typedef struct packed {
    logic             sign;
    logic [8:0]       exponent;
    logic [SIG_W-1:0] norm;
    logic             zero;
    logic             zero_sign;
    logic             bypass;
    logic [31:0]      bypass_value;
  } norm_t;

  swap_t swap_d, swap_q1;
  align_t align_d, align_q2;
  add_t add_d, add_q3;
  norm_t norm_d, norm_q4;
  logic [31:0] result_d, result_q5;

  // Stage 1: classes, maximum, operand order by magnitude
  logic a_nan;
  logic b_nan;
  logic a_inf;
  logic b_inf;
  logic [31:0] a_key;
  logic [31:0] b_key;
  logic [31:0] max_value;
  logic b_larger;
  logic [31:0] larger_value;
  logic [30:0] smaller_value;
  logic [7:0] a_exponent;
  logic [7:0] b_exponent;
  logic [7:0] a_over_b;
  logic [7:0] b_over_a;
  logic [4:0] exponent_gap;
  logic a_beyond_b;
  logic b_beyond_a;

  assign a_nan = fp32_is_nan(alu_a);
  assign b_nan = fp32_is_nan(alu_b);
  assign a_inf = fp32_is_inf(alu_a);
  assign b_inf = fp32_is_inf(alu_b);

  // Keys that order FP32 values as unsigned integers, -0 below +0
  assign a_key = alu_a[31] ? ~alu_a : {1'b1, alu_a[30:0]};
  assign b_key = alu_b[31] ? ~alu_b : {1'b1, alu_b[30:0]};
  assign max_value = (a_key >= b_key) ? alu_a : alu_b;

  assign b_larger = alu_b[30:0] > alu_a[30:0];
  assign larger_value = b_larger ? alu_b : alu_a;
  assign smaller_value = b_larger ? alu_a[30:0] : alu_b[30:0];

  // Both exponent differences are formed beside the magnitude compare, which then only picks
  // one, to keep the compare off the subtractor's path
  assign a_exponent = (alu_a[30:23] == '0) ? 8'd1 : alu_a[30:23];
  assign b_exponent = (alu_b[30:23] == '0) ? 8'd1 : alu_b[30:23];
  assign a_over_b = a_exponent - b_exponent;
  assign b_over_a = b_exponent - a_exponent;
  assign exponent_gap = b_larger ? b_over_a[4:0] : a_over_b[4:0];
  assign a_beyond_b = (a_exponent >= b_exponent) && (a_over_b > 8'd26);
  assign b_beyond_a = (b_exponent >= a_exponent) && (b_over_a > 8'd26);

  always_comb begin
    swap_d.sign = larger_value[31];
    swap_d.exponent = b_larger ? b_exponent : a_exponent;
    swap_d.larger = {larger_value[30:23] != '0, larger_value[22:0], 3'b000};
    swap_d.smaller = {smaller_value[30:23] != '0, smaller_value[22:0], 3'b000};
    swap_d.distance = exponent_gap;
    swap_d.beyond = b_larger ? b_beyond_a : a_beyond_b;
    swap_d.subtract = alu_a[31] ^ alu_b[31];
    swap_d.zero_sign = alu_a[31] && alu_b[31];

    swap_d.bypass = 1'b1;
    if (alu_op == REDUCE_MAX) begin
      swap_d.bypass_value = (a_nan || b_nan) ? FP32_CANONICAL_NAN : max_value;
    end else if (a_nan || b_nan || (a_inf && b_inf && swap_d.subtract)) begin
      swap_d.bypass_value = FP32_CANONICAL_NAN;
    end else if (a_inf) begin
      swap_d.bypass_value = alu_a;
    end else if (b_inf) begin
      swap_d.bypass_value = alu_b;
    end else begin
      swap_d.bypass = 1'b0;
      swap_d.bypass_value = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_enable[0]) begin
      swap_q1 <= swap_d;
    end
  end

  // Stage 2: alignment of the smaller operand, with the bits shifted out kept as a sticky bit
  logic [SIG_W-1:0] aligned;
  logic [SIG_W-1:0] lost_mask;
  logic lost;

  assign aligned = swap_q1.smaller >> swap_q1.distance;
  assign lost_mask = ~({SIG_W{1'b1}} << swap_q1.distance);
  assign lost = |(swap_q1.smaller & lost_mask);

  always_comb begin
    align_d.sign = swap_q1.sign;
    align_d.exponent = swap_q1.exponent;
    align_d.larger = swap_q1.larger;
    if (swap_q1.beyond) begin
      align_d.smaller = SIG_W'(swap_q1.smaller != '0);
    end else begin
      align_d.smaller = {aligned[SIG_W-1:1], aligned[0] | lost};
    end
    align_d.subtract = swap_q1.subtract;
    align_d.zero_sign = swap_q1.zero_sign;
    align_d.bypass = swap_q1.bypass;
    align_d.bypass_value = swap_q1.bypass_value;
  end

  always_ff @(posedge clk) begin
    if (stage_enable[1]) begin
      align_q2 <= align_d;
    end
  end

  // Stage 3: add or subtract
  always_comb begin
    add_d.sign = align_q2.sign;
    add_d.exponent = align_q2.exponent;
    if (align_q2.subtract) begin
      add_d.total = {1'b0, align_q2.larger} - {1'b0, align_q2.smaller};
    end else begin
      add_d.total = {1'b0, align_q2.larger} + {1'b0, align_q2.smaller};
    end
    add_d.zero_sign = align_q2.zero_sign;
    add_d.bypass = align_q2.bypass;
    add_d.bypass_value = align_q2.bypass_value;
  end

  always_ff @(posedge clk) begin
    if (stage_enable[2]) begin
      add_q3 <= add_d;
    end
  end

  // Stage 4: normalization. A left shift stops at exponent 1, which leaves a subnormal result
  // with its leading bit below the hidden position.
  logic [4:0] zeros;
  logic [4:0] left_shift;

  always_comb begin
    zeros = 5'd27;
    for (int i = 0; i < SIG_W; i++) begin
      if (add_q3.total[i]) begin
        zeros = 5'(SIG_W - 1 - i);
      end
    end
    if (9'(zeros) >= 9'(add_q3.exponent)) begin
      left_shift = 5'(add_q3.exponent - 8'd1);
    end else begin
      left_shift = zeros;
    end
  end

  always_comb begin
    norm_d.sign = add_q3.sign;
    if (add_q3.total[SIG_W]) begin
      norm_d.norm = {add_q3.total[SIG_W:2], add_q3.total[1] | add_q3.total[0]};
      norm_d.exponent = 9'(add_q3.exponent) + 9'd1;
    end else begin
      norm_d.norm = add_q3.total[SIG_W-1:0] << left_shift;
      norm_d.exponent = 9'(add_q3.exponent) - 9'(left_shift);
    end
    norm_d.zero = add_q3.total == '0;
    norm_d.zero_sign = add_q3.zero_sign;
    norm_d.bypass = add_q3.bypass;
    norm_d.bypass_value = add_q3.bypass_value;
  end

  always_ff @(posedge clk) begin
    if (stage_enable[3]) begin
      norm_q4 <= norm_d;
    end
  end

  // Stage 5: round to nearest even and pack. A subnormal has exponent field 0, and the
  // rounding carry runs on into the exponent field.
  logic [23:0] significand;
  logic round_up;
  logic [8:0] biased_exponent;
  logic [31:0] packed_magnitude;

  assign significand = norm_q4.norm[SIG_W-1:3];
  assign round_up = norm_q4.norm[2] && ((|norm_q4.norm[1:0]) || significand[0]);
  assign biased_exponent = significand[23] ? norm_q4.exponent - 9'd1 : 9'd0;
  assign packed_magnitude = {biased_exponent, 23'h0} + 32'(significand) + 32'(round_up);

  always_comb begin
    if (norm_q4.bypass) begin
      result_d = norm_q4.bypass_value;
    end else if (norm_q4.zero) begin
      result_d = {norm_q4.zero_sign, 31'h0};
    end else if (packed_magnitude[31:23] >= 9'd255) begin
      result_d = {norm_q4.sign, FP32_POS_INF[30:0]};
    end else begin
      result_d = {norm_q4.sign, packed_magnitude[30:0]};
    end
  end

  always_ff @(posedge clk) begin
    if (stage_enable[4]) begin
      result_q5 <= result_d;
    end
  end

  assign alu_result = result_q5;

endmodule
