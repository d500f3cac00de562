// Carry-select adder. Synthesis built the 74-bit loop adder as one ripple
// chain, so every segment here adds for both carries and the carries pick.
module czn_acc_adder #(
    parameter int unsigned WIDTH   = 74,
    parameter int unsigned SEGMENT = 10
) (
    input  logic [WIDTH-1:0] augend,
    input  logic [WIDTH-1:0] addend,
    input  logic             carry_in,
    output logic [WIDTH-1:0] sum,
    output logic             carry_out
);

  localparam int unsigned SEGMENTS = (WIDTH + SEGMENT - 1) / SEGMENT;

  logic [SEGMENTS:0] carry;

  assign carry[0] = carry_in;

  for (genvar segment = 0; segment < SEGMENTS; segment++) begin : g_segment
    localparam int unsigned LOW = segment * SEGMENT;
    localparam int unsigned SIZE = (WIDTH - LOW < SEGMENT) ? WIDTH - LOW : SEGMENT;

    logic [SIZE:0] sum_without_carry;
    logic [SIZE:0] sum_with_carry;

    if (segment == 0) begin : g_first
      assign sum_without_carry = {1'b0, augend[LOW+:SIZE]} + {1'b0, addend[LOW+:SIZE]}
          + (SIZE + 1)'(carry_in);
      assign sum_with_carry = sum_without_carry;
    end else begin : g_next
      assign sum_without_carry = {1'b0, augend[LOW+:SIZE]} + {1'b0, addend[LOW+:SIZE]};
      assign sum_with_carry = {1'b0, augend[LOW+:SIZE]} + {1'b0, addend[LOW+:SIZE]}
          + (SIZE + 1)'(1);
    end

    assign sum[LOW+:SIZE] = carry[segment] ? sum_with_carry[SIZE-1:0] : sum_without_carry[SIZE-1:0];
    assign carry[segment+1] = carry[segment] ? sum_with_carry[SIZE] : sum_without_carry[SIZE];
  end

  assign carry_out = carry[SEGMENTS];

endmodule
