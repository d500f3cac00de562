// Element decode to sign, magnitude and place
module czn_dpe_decode (
    input  czn_pkg::elem_fmt_e       fmt,
    input  logic               [7:0] code,
    output logic                     sign,
    output logic               [7:0] magnitude,
    output logic               [4:0] shift,
    output logic                     zero,
    output logic                     nan,
    output logic                     infinite
);
  import czn_pkg::*;

  logic [4:0] exponent;
  logic [2:0] mantissa;
  logic       normal;

  always_comb begin
    sign = 1'b0;
    exponent = '0;
    mantissa = '0;
    nan = 1'b0;
    infinite = 1'b0;
    magnitude = '0;

    // Field split
    unique case (fmt)
      FMT_E4M3: begin
        sign = code[7];
        exponent = {1'b0, code[6:3]};
        mantissa = code[2:0];
        nan = (code[6:0] == 7'h7F);
      end
      FMT_E5M2: begin
        sign = code[7];
        exponent = code[6:2];
        mantissa = {1'b0, code[1:0]};
        nan = (code[6:2] == 5'h1F) && (code[1:0] != 2'b00);
        infinite = (code[6:2] == 5'h1F) && (code[1:0] == 2'b00);
      end
      FMT_E2M3: begin
        sign = code[5];
        exponent = {3'b000, code[4:3]};
        mantissa = code[2:0];
      end
      FMT_E3M2: begin
        sign = code[5];
        exponent = {2'b00, code[4:2]};
        mantissa = {1'b0, code[1:0]};
      end
      FMT_E2M1: begin
        sign = code[3];
        exponent = {3'b000, code[2:1]};
        mantissa = {2'b00, code[0]};
      end
      FMT_INT8: begin
        sign = code[7];
      end
      default: begin
      end
    endcase

    // Significand with hidden bit
    normal = (exponent != '0);
    unique case (fmt)
      FMT_E4M3, FMT_E2M3: magnitude = {4'h0, normal, mantissa[2:0]};
      FMT_E5M2, FMT_E3M2: magnitude = {5'h00, normal, mantissa[1:0]};
      FMT_E2M1: magnitude = {6'h00, normal, mantissa[0]};
      FMT_INT8: magnitude = code[7] ? 8'(-code) : code;
      default: magnitude = '0;
    endcase

    // Special codes carry no value
    if (nan || infinite) begin
      magnitude = '0;
    end

    shift = normal ? exponent - 5'd1 : 5'd0;
    zero  = (magnitude == '0) && !nan && !infinite;
  end

endmodule
