// Final add of a carry-save pair in sliced form
module czn_dpe_adder
  import czn_dpe_pkg::*;
#(
    parameter int unsigned WIDTH = czn_pkg::DPE_SUM_W,
    parameter int unsigned SEGMENT_W = 8
) (
    input  logic        [WIDTH-1:0] sum_row,
    input  logic        [WIDTH-1:0] carry_row,
    input  slice_mask_t             slices,
    output logic        [WIDTH-1:0] total
);

  // Carry-select adder of short segments, because synthesis built the plain sum as one ripple
  // chain. A carry crosses into the next slice only while that slice is active, so inactive
  // slices stay at zero.
  localparam int unsigned SEGMENTS = (WIDTH + SEGMENT_W - 1) / SEGMENT_W;

  logic [SEGMENTS:0] segment_carry;

  assign segment_carry[0] = 1'b0;

  for (genvar s = 0; s < SEGMENTS; s++) begin : g_segment
    localparam int unsigned LOW = s * SEGMENT_W;
    localparam int unsigned SIZE = (WIDTH - LOW < SEGMENT_W) ? WIDTH - LOW : SEGMENT_W;

    logic          carry_in;
    logic [SIZE:0] sum_without_carry;
    logic [SIZE:0] sum_with_carry;

    if (LOW % SLICE_W == 0) begin : g_slice_start
      assign carry_in = segment_carry[s] && slices[LOW/SLICE_W];
    end else begin : g_slice_inner
      assign carry_in = segment_carry[s];
    end

    assign sum_without_carry = {1'b0, sum_row[LOW+:SIZE]} + {1'b0, carry_row[LOW+:SIZE]};
    assign sum_with_carry = {1'b0, sum_row[LOW+:SIZE]} + {1'b0, carry_row[LOW+:SIZE]}
        + (SIZE + 1)'(1);
    assign total[LOW+:SIZE] = carry_in ? sum_with_carry[SIZE-1:0] : sum_without_carry[SIZE-1:0];
    assign segment_carry[s+1] = carry_in ? sum_with_carry[SIZE] : sum_without_carry[SIZE];
  end

  // The carry out of the top slice is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_top_carry;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_top_carry = segment_carry[SEGMENTS];

endmodule
