// Assertions for czn_vpu_fma: the normal flag of the shift stage
module czn_vpu_fma_chk (
    input logic clk,
    input logic normalize_enable,
    input logic s7_normal,
    input logic shifted_top
);

  // The shift stage's registers start from any value and only hold an operation once it has
  // passed, so the flag is compared whenever the normalize stage takes them.
  assert property (@(posedge clk) normalize_enable |-> s7_normal == shifted_top);

endmodule
