// Checker binds for the dot-product grid and its engines
`ifndef SYNTHESIS
bind czn_dpe_engine czn_dpe_engine_chk #(
    .LATENCY(czn_dpe_pkg::ENGINE_LATENCY),
    .SLICE_W(czn_dpe_pkg::SLICE_W)
) u_engine_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .row_engine_ctrl_d(row_engine_ctrl_d),
    .dpe_acc_result   (dpe_acc_result),
    .dpe_busy         (dpe_busy),
    .tree_valid       (valid_s1),
    .tree_slices      (ctrl_s1.slices),
    .tree_sum         (tree_sum),
    .tree_carry       (tree_carry),
    .final_valid      (valid_s2),
    .held_sum         (sum_s2),
    .held_carry       (carry_s2),
    .final_slices     (ctrl_s2.slices),
    .final_total      (total),
    .tree_sparse      (ctrl_s1.sparse),
    .high_tree_sum    (high_sum),
    .high_tree_carry  (high_carry),
    .final_sparse     (ctrl_s2.sparse),
    .high_held_sum    (high_sum_s2),
    .high_held_carry  (high_carry_s2),
    .high_final_total (high_total)
);

bind czn_dpe_grid czn_dpe_grid_chk #(
    .GRID(GRID)
) u_grid_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .opf_dpe_ctrl     (opf_dpe_ctrl),
    .opf_dpe_b_meta   (opf_dpe_b_meta),
    .row_engine_ctrl_d(row_engine_ctrl_d),
    .row_engine_a_d   (row_engine_a_d),
    .col_engine_b_d   (col_engine_b_d),
    .engine_ctrl_d    (engine_ctrl_d),
    .engine_a_d       (engine_a_d),
    .engine_b_d       (engine_b_d)
);
`endif
