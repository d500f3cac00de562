// One lane of the vector pipeline: the fused multiply-add and the simple operations
module czn_vpu_lane
  import czn_vpu_pkg::*;
(
    input  logic                    clk,
    input  logic   [FMA_STAGES-1:0] stage_enable,
    input  kind_e                   kind,
    input  logic                    bf16,
    input  logic   [          31:0] a,
    input  logic   [          31:0] b,
    input  logic   [          31:0] c,
    input  scale_t                  scale,
    output logic   [          31:0] result
);

  localparam logic [31:0] TRUE_MASK = '1;

  // Total order key of a non-NaN value, -0 below +0
  function automatic logic [31:0] order_key(logic [31:0] value);
    return value[31] ? ~value : {1'b1, value[30:0]};
  endfunction

  logic any_nan;
  logic both_zero;
  logic a_below_b;
  logic a_equal_b;
  logic [31:0] simple_value;

  assign any_nan   = fp32_is_nan(a) || fp32_is_nan(b);
  assign both_zero = fp32_is_zero(a) && fp32_is_zero(b);
  assign a_below_b = order_key(a) < order_key(b);
  assign a_equal_b = a == b;

  // Simple operations
  always_comb begin
    case (kind)
      KIND_MIN: simple_value = any_nan ? czn_pkg::FP32_QNAN : (a_below_b ? a : b);
      KIND_MAX: simple_value = any_nan ? czn_pkg::FP32_QNAN : (a_below_b ? b : a);
      KIND_CMPLT: simple_value = (!any_nan && !both_zero && a_below_b) ? TRUE_MASK : '0;
      KIND_CMPLE:
      simple_value = (!any_nan && (both_zero || a_below_b || a_equal_b)) ? TRUE_MASK : '0;
      KIND_CMPEQ: simple_value = (!any_nan && (both_zero || a_equal_b)) ? TRUE_MASK : '0;
      KIND_SEL: simple_value = (c & a) | (~c & b);
      KIND_CANON: simple_value = fp32_is_nan(a) ? czn_pkg::FP32_QNAN : a;
      default: simple_value = a;
    endcase
  end

  czn_vpu_fma u_fma (
      .clk         (clk),
      .stage_enable(stage_enable),
      .bf16        (bf16),
      .a           (a),
      .b           (b),
      .c           (c),
      .scale       (scale),
      .bypass      (kind != KIND_FMA),
      .bypass_value(simple_value),
      .result      (result)
  );

endmodule
