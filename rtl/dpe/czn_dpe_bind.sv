// Checker binds for the dot-product engines
`ifndef SYNTHESIS
bind czn_dpe_engine czn_dpe_engine_chk #(
    .LATENCY(DPE_LATENCY),
    .SLICE_W(SLICE_W)
) u_engine_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .opf_dpe_ctrl  (opf_dpe_ctrl),
    .dpe_acc_result(dpe_acc_result),
    .dpe_busy      (dpe_busy),
    .tree_valid    (valid_s1),
    .tree_slices   (ctrl_s1.slices),
    .tree_sum      (tree_sum),
    .tree_carry    (tree_carry),
    .final_valid   (valid_s2),
    .final_slices  (ctrl_s2.slices),
    .final_total   (total)
);
`endif
