// One lane of the vector pipeline: the fused multiply-add and the simple operations, on one
// FP32 value or on two BF16 values
module czn_vpu_lane
  import czn_vpu_pkg::*;
(
    input  logic                   clk,
    input  logic  [FMA_STAGES-1:0] stage_enable,
    input  kind_e                  kind,
    input  logic                   bf16,
    input  logic  [          31:0] a,
    input  logic  [          31:0] b,
    input  logic  [          31:0] c,
    output logic  [          31:0] result
);

  localparam logic [15:0] BF16_QNAN = 16'h7FC0;

  // Total order key of a non-NaN value, -0 below +0
  function automatic logic [31:0] order_key(logic [31:0] value);
    return value[31] ? ~value : {1'b1, value[30:0]};
  endfunction

  function automatic logic [15:0] bf16_order_key(logic [15:0] value);
    return value[15] ? ~value : {1'b1, value[14:0]};
  endfunction

  function automatic logic bf16_is_nan(logic [14:0] magnitude);
    return (magnitude[14:7] == 8'hFF) && (magnitude[6:0] != '0);
  endfunction

  // FP32 to BF16, nearest even. A carry out of the fraction steps the exponent, which also
  // gives infinity past the largest value.
  function automatic logic [15:0] to_bf16(logic [31:0] value);
    logic round_up;
    round_up = value[15] && ((|value[14:0]) || value[16]);
    return fp32_is_nan(value) ? BF16_QNAN : (value[31:16] + 16'(round_up));
  endfunction

  // Outcome of min, max and the compares on one pair of values
  typedef struct packed {
    logic any_nan;
    logic both_zero;
    logic below;
    logic equal;
  } order_t;

  function automatic order_t fp32_order(logic [31:0] x, logic [31:0] y);
    order_t order;
    order.any_nan = fp32_is_nan(x) || fp32_is_nan(y);
    order.both_zero = fp32_is_zero(x) && fp32_is_zero(y);
    order.below = order_key(x) < order_key(y);
    order.equal = x == y;
    return order;
  endfunction

  function automatic order_t bf16_order(logic [15:0] x, logic [15:0] y);
    order_t order;
    order.any_nan = bf16_is_nan(x[14:0]) || bf16_is_nan(y[14:0]);
    order.both_zero = (x[14:0] == '0) && (y[14:0] == '0);
    order.below = bf16_order_key(x) < bf16_order_key(y);
    order.equal = x == y;
    return order;
  endfunction

  // Compare outcome of one pair, and whether min or max takes the second value
  function automatic logic compare_true(kind_e op, order_t order);
    case (op)
      KIND_CMPLT: return !order.any_nan && !order.both_zero && order.below;
      KIND_CMPLE: return !order.any_nan && (order.both_zero || order.below || order.equal);
      default: return !order.any_nan && (order.both_zero || order.equal);
    endcase
  endfunction

  function automatic logic take_second(kind_e op, logic below);
    return (op == KIND_MAX) ? below : !below;
  endfunction

  // Stage 1: compares and the other simple operations
  // Min, max and the compares keep only their outcome bits here and pick their result in
  // stage 2, so the compare does not drive 32 selects in the cycle it is made.
  order_t fp32_pair;
  order_t upper_pair;
  order_t lower_pair;
  order_t [1:0] half_pair;
  logic is_minmax;
  logic is_compare;
  logic [31:0] first_value;

  assign fp32_pair  = fp32_order(a, b);
  assign upper_pair = bf16_order(a[31:16], b[31:16]);
  assign lower_pair = bf16_order(a[15:0], b[15:0]);
  assign half_pair  = bf16 ? {upper_pair, lower_pair} : {fp32_pair, fp32_pair};
  assign is_minmax  = kind inside {KIND_MIN, KIND_MAX};
  assign is_compare = kind inside {KIND_CMPLT, KIND_CMPLE, KIND_CMPEQ};

  always_comb begin
    case (kind)
      KIND_SEL: first_value = (c & a) | (~c & b);
      KIND_CANON: first_value = fp32_is_nan(a) ? czn_pkg::FP32_QNAN : a;
      KIND_CVTBF: first_value = {to_bf16(b), to_bf16(a)};
      default: first_value = a;
    endcase
  end

  logic s1_minmax;
  logic s1_compare;
  logic s1_bf16;
  logic [31:0] s1_first;
  logic [31:0] s1_second;
  logic [1:0] s1_any_nan;
  logic [1:0] s1_take_second;
  logic [1:0] s1_true;

  always_ff @(posedge clk) begin
    if (stage_enable[0]) begin
      s1_minmax <= is_minmax;
      s1_compare <= is_compare;
      s1_bf16 <= bf16;
      s1_first <= first_value;
      s1_second <= b;
      for (int h = 0; h < 2; h++) begin
        s1_any_nan[h] <= half_pair[h].any_nan;
        s1_take_second[h] <= take_second(kind, half_pair[h].below);
        s1_true[h] <= compare_true(kind, half_pair[h]);
      end
    end
  end

  // Stage 2: result of the simple operation, per 16-bit half. An FP32 NaN is 0x7FC00000, so
  // its lower half is zero, while a BF16 NaN is 0x7FC0 in either half.
  logic [31:0] simple_value;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      if (s1_compare) begin
        simple_value[16*h+:16] = {16{s1_true[h]}};
      end else if (s1_minmax && s1_any_nan[h]) begin
        simple_value[16*h+:16] = (h == 1 || s1_bf16) ? BF16_QNAN : 16'h0000;
      end else if (s1_minmax && s1_take_second[h]) begin
        simple_value[16*h+:16] = s1_second[16*h+:16];
      end else begin
        simple_value[16*h+:16] = s1_first[16*h+:16];
      end
    end
  end

  czn_vpu_fma u_fma (
      .clk         (clk),
      .stage_enable(stage_enable),
      .bf16        (bf16),
      .a           (a),
      .b           (b),
      .c           (c),
      .bypass      (kind != KIND_FMA),
      .bypass_value(simple_value),
      .result      (result)
  );

endmodule
