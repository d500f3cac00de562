// Carry-select adder. Synthesis built the wide sums of the lane as ripple
// chains, so every segment here adds for both carries and the carries pick.
module czn_vpu_adder #(
    parameter int unsigned WIDTH   = 48,
    parameter int unsigned SEGMENT = 8
) (
    input  logic [WIDTH-1:0] augend,
    input  logic [WIDTH-1:0] addend,
    output logic [WIDTH-1:0] sum
);

  localparam int unsigned SEGMENTS = (WIDTH + SEGMENT - 1) / SEGMENT;

  logic [SEGMENTS-1:0] carry;

  assign carry[0] = 1'b0;

  for (genvar segment = 0; segment < SEGMENTS; segment++) begin : g_segment
    localparam int unsigned LOW = segment * SEGMENT;
    localparam int unsigned SIZE = (WIDTH - LOW < SEGMENT) ? WIDTH - LOW : SEGMENT;

    if (segment + 1 < SEGMENTS) begin : g_inner
      logic [SIZE:0] sum_without_carry;
      logic [SIZE:0] sum_with_carry;

      assign sum_without_carry = {1'b0, augend[LOW+:SIZE]} + {1'b0, addend[LOW+:SIZE]};
      assign sum_with_carry = {1'b0, augend[LOW+:SIZE]} + {1'b0, addend[LOW+:SIZE]}
          + (SIZE + 1)'(1);
      assign sum[LOW+:SIZE] = carry[segment] ? sum_with_carry[SIZE-1:0]
                                             : sum_without_carry[SIZE-1:0];
      assign carry[segment+1] = carry[segment] ? sum_with_carry[SIZE] : sum_without_carry[SIZE];
    end else begin : g_top
      // The carry out of the top segment is dropped
      logic [SIZE-1:0] sum_without_carry;
      logic [SIZE-1:0] sum_with_carry;

      assign sum_without_carry = augend[LOW+:SIZE] + addend[LOW+:SIZE];
      assign sum_with_carry = augend[LOW+:SIZE] + addend[LOW+:SIZE] + SIZE'(1);
      assign sum[LOW+:SIZE] = carry[segment] ? sum_with_carry : sum_without_carry;
    end
  end

endmodule
