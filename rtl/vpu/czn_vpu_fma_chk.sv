// Assertions for czn_vpu_fma: the normal flag of the shift stage
module czn_vpu_fma_chk (
    input logic clk,
    input logic normalize_enable,
    input logic s7_normal,
    input logic shifted_top
);

  // The shift stage's registers start from any value and only hold an operation once it has
  // passed, so the flag is compared whenever the normalize stage takes them. The four-state
  // top-level runs also compute on vector registers never written, which leave the shifter's
  // top bit unknown, and we skip those cycles because the flag has nothing to match there.
  assert property (@(posedge clk) normalize_enable && !$isunknown(
      shifted_top
  ) |-> s7_normal == shifted_top);

endmodule
