// Checker binds for the scratchpad
`ifndef SYNTHESIS
bind czn_spm_arb czn_spm_arb_chk #(
    .PORTS     (PORTS),
    .BANKS     (BANKS),
    .WAIT_BOUND(SPM_WAIT_BOUND),
    .HIGH_PORTS(HIGH_PORTS),
    .AGE_LIMIT (AGE_LIMIT)
) u_arb_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .arb_enable   (arb_enable),
    .req_valid    (req_valid),
    .req_banks    (req_banks),
    .req_rmw_banks(req_rmw_banks),
    .req_grant    (req_grant),
    .top_port     (top_port),
    .held_banks   (held_banks)
);

bind czn_spm czn_spm_chk #(
    .PORTS           (czn_pkg::SPM_PORTS),
    .MAX_WORDS       (MAX_WORDS),
    .BANKS           (BANKS),
    .WRITE_PORTS     (WRITE_PORTS),
    .SCALE_SIDE_PORTS(SCALE_SIDE_PORTS)
) u_spm_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .port_valid      (port_valid),
    .port_grant      (port_grant),
    .port_req        (port_req),
    .port_word_en    (port_word_en),
    .port_wdata      (port_wdata),
    .port_wmask      (port_wmask),
    .port_scale_en   (port_scale_en),
    .port_scale_req  (port_scale_req),
    .port_scale_wdata(port_scale_wdata),
    .port_elem_banks (port_elem_banks),
    .port_scale_banks(port_scale_banks),
    .rsp_valid       (rsp_valid_s4)
);

bind czn_spm_bank czn_spm_bank_chk u_bank_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .access_s2(access_s2),
    .rmw_s3   (rmw_s3)
);
`endif
