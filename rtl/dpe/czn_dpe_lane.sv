// One multiplier lane: 4x4 bits built from four 2x2 multipliers
module czn_dpe_lane #(
    parameter int unsigned PROD_W = 9,
    parameter int unsigned DUAL_PROD_W = 5
) (
    input  logic [            3:0] a_nibble,
    input  logic [            3:0] b_nibble,
    input  logic                   negative,
    input  logic                   dual,
    input  logic                   dual_negative,
    output logic [     PROD_W-1:0] product,
    output logic [DUAL_PROD_W-1:0] dual_product
);

  logic [3:0] product_ll;
  logic [3:0] product_lh;
  logic [3:0] product_hl;
  logic [3:0] product_hh;
  logic [7:0] magnitude;

  // Partial products
  assign product_ll = a_nibble[1:0] * b_nibble[1:0];
  assign product_lh = a_nibble[1:0] * b_nibble[3:2];
  assign product_hl = a_nibble[3:2] * b_nibble[1:0];
  assign product_hh = a_nibble[3:2] * b_nibble[3:2];

  // In dual mode the two halves of A are separate rows against the low half of B
  always_comb begin
    if (dual) begin
      magnitude = {4'h0, product_ll};
    end else begin
      magnitude = {4'h0, product_ll} + {2'b00, product_lh, 2'b00} + {2'b00, product_hl, 2'b00}
          + {product_hh, 4'h0};
    end
  end

  // Signed results
  assign product = (negative && magnitude != '0) ? PROD_W'(-{1'b0, magnitude})
                                                 : PROD_W'({1'b0, magnitude});
  assign dual_product = (dual_negative && product_hl != '0) ? DUAL_PROD_W'(-{1'b0, product_hl})
                                                            : DUAL_PROD_W'({1'b0, product_hl});

endmodule
