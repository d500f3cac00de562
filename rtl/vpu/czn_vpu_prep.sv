// Argument reduction, seed lookup and special results of one lane's exp2, 1/x or 1/sqrt(x),
// from the input and its normalized form
module czn_vpu_prep
  import czn_vpu_pkg::*;
(
    input  seq_op_e        op,
    input  logic    [31:0] x,
    input  logic    [22:0] normal_fraction,
    input  scale_t         unbiased_exponent,
    output logic    [31:0] argument,
    output logic    [31:0] seed,
    output scale_t         scale,
    output logic           negate,
    output logic           special,
    output logic    [31:0] special_value
);

  logic odd_exponent;
  logic [7:0] recip_seed;
  logic [7:0] rsqrt_seed;

  assign odd_exponent = unbiased_exponent[0];

  czn_vpu_seed_rom u_seed_rom (
      .recip_index(normal_fraction[22:16]),
      .rsqrt_index({odd_exponent, normal_fraction[22:17]}),
      .recip_seed (recip_seed),
      .rsqrt_seed (rsqrt_seed)
  );

  always_comb begin
    argument = {1'b0, 8'd127, normal_fraction};
    seed = {1'b0, 8'd126, recip_seed, 15'b0};
    scale = -unbiased_exponent;
    negate = 1'b0;
    special = 1'b1;
    special_value = czn_pkg::FP32_QNAN;
    case (op)
      SEQ_RCP: begin
        negate = x[31];
        if (fp32_is_nan(x)) begin
          special_value = czn_pkg::FP32_QNAN;
        end else if (fp32_is_zero(x)) begin
          special_value = {x[31], FP32_POS_INF[30:0]};
        end else if (fp32_is_inf(x)) begin
          special_value = {x[31], 31'b0};
        end else begin
          special = 1'b0;
        end
      end
      SEQ_RSQRT: begin
        argument = {1'b0, 8'd127 + 8'(odd_exponent), normal_fraction};
        seed = {1'b0, 8'd126, rsqrt_seed, 15'b0};
        scale = (scale_t'(odd_exponent) - unbiased_exponent) >>> 1;
        if (fp32_is_nan(x)) begin
          special_value = czn_pkg::FP32_QNAN;
        end else if (fp32_is_zero(x)) begin
          special_value = {x[31], FP32_POS_INF[30:0]};
        end else if (x[31]) begin
          special_value = czn_pkg::FP32_QNAN;
        end else if (fp32_is_inf(x)) begin
          special_value = '0;
        end else begin
          special = 1'b0;
        end
      end
      SEQ_EXP2: begin
        argument = x;
        if (fp32_is_nan(x)) begin
          special_value = czn_pkg::FP32_QNAN;
        end else if (x[31] && (x[30:0] > EXP2_MIN_MAGNITUDE[30:0])) begin
          special_value = '0;
        end else if (!x[31] && (x[30:0] >= EXP2_MAX[30:0])) begin
          special_value = FP32_POS_INF;
        end else begin
          special = 1'b0;
        end
      end
      default: begin
        special = 1'b0;
      end
    endcase
  end

endmodule
