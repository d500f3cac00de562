// Checker bind for a lane's multiply-add
`ifndef SYNTHESIS
bind czn_vpu_fma czn_vpu_fma_chk u_fma_chk (
    .clk             (clk),
    .normalize_enable(stage_enable[7]),
    .s7_normal       (s7_normal),
    .shifted_top     (shifted[WINDOW_W-1])
);
`endif
