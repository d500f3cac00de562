// Checker binds for the function and reduction units
`ifndef SYNTHESIS
bind czn_vpu_func czn_vpu_func_chk u_func_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .issue_func_valid(issue_func_valid),
    .func_issue_ready(func_issue_ready),
    .issue_func_rd   (issue_func_rd),
    .func_write_valid(func_write_valid),
    .func_write_rd   (func_write_rd),
    .func_busy       (func_busy)
);

bind czn_vpu_reduce czn_vpu_reduce_chk u_reduce_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .issue_reduce_valid   (issue_reduce_valid),
    .reduce_issue_ready   (reduce_issue_ready),
    .issue_reduce_rd      (issue_reduce_rd),
    .reduce_write_valid   (reduce_write_valid),
    .reduce_write_rd      (reduce_write_rd),
    .reduce_busy          (reduce_busy),
    .level1_slots         (slot_valid_q[7:0]),
    .level2_slots         (slot_valid_q[18:11]),
    .level4_valid         (level4_valid),
    .level5_valid         (level5_valid),
    .last_unit_out_valid  (unit_out_valid[4]),
    .last_unit_result_last(unit_out_tag[4].last)
);
`endif
