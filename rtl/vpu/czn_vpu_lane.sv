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

  function automatic logic [15:0] bf16_simple(kind_e op, logic [15:0] x, logic [15:0] y);
    order_t order;
    order.any_nan = bf16_is_nan(x[14:0]) || bf16_is_nan(y[14:0]);
    order.both_zero = (x[14:0] == '0) && (y[14:0] == '0);
    order.below = bf16_order_key(x) < bf16_order_key(y);
    order.equal = x == y;
    case (op)
      KIND_MIN: return order.any_nan ? BF16_QNAN : (order.below ? x : y);
      KIND_MAX: return order.any_nan ? BF16_QNAN : (order.below ? y : x);
      KIND_CMPLT: return {16{!order.any_nan && !order.both_zero && order.below}};
      KIND_CMPLE: return {16{!order.any_nan && (order.both_zero || order.below || order.equal)}};
      default: return {16{!order.any_nan && (order.both_zero || order.equal)}};
    endcase
  endfunction

  logic any_nan;
  logic both_zero;
  logic a_below_b;
  logic a_equal_b;
  logic [31:0] fp32_value;
  logic [31:0] simple_value;

  assign any_nan   = fp32_is_nan(a) || fp32_is_nan(b);
  assign both_zero = fp32_is_zero(a) && fp32_is_zero(b);
  assign a_below_b = order_key(a) < order_key(b);
  assign a_equal_b = a == b;

  // Simple operations
  always_comb begin
    case (kind)
      KIND_MIN: fp32_value = any_nan ? czn_pkg::FP32_QNAN : (a_below_b ? a : b);
      KIND_MAX: fp32_value = any_nan ? czn_pkg::FP32_QNAN : (a_below_b ? b : a);
      KIND_CMPLT: fp32_value = {32{!any_nan && !both_zero && a_below_b}};
      KIND_CMPLE: fp32_value = {32{!any_nan && (both_zero || a_below_b || a_equal_b)}};
      KIND_CMPEQ: fp32_value = {32{!any_nan && (both_zero || a_equal_b)}};
      KIND_SEL: fp32_value = (c & a) | (~c & b);
      KIND_CANON: fp32_value = fp32_is_nan(a) ? czn_pkg::FP32_QNAN : a;
      KIND_CVTBF: fp32_value = {to_bf16(b), to_bf16(a)};
      default: fp32_value = a;
    endcase
    simple_value = fp32_value;
    if (bf16 && (kind inside {KIND_MIN, KIND_MAX, KIND_CMPLT, KIND_CMPLE, KIND_CMPEQ})) begin
      simple_value = {bf16_simple(kind, a[31:16], b[31:16]), bf16_simple(kind, a[15:0], b[15:0])};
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
