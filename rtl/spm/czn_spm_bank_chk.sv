// Assertions for one scratchpad bank
module czn_spm_bank_chk (
    input logic clk,
    input logic rst_n,
    input logic access_s2,
    input logic rmw_s3
);

  // Merge cycle
  a_merge_cycle_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(access_s2 && rmw_s3))
  else $error("czn_spm_bank: access collides with the write of a read-modify-write");

endmodule
