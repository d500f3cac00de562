// Checker binding of the power controller
`ifndef SYNTHESIS
bind czn_pwr czn_pwr_chk #(
    .HOLD_CYCLES(HOLD_CYCLES)
) u_pwr_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .qreq_n_sync       (qreq_n_sync),
    .state_q           (state_q),
    .qaccept_n         (qaccept_n),
    .qdeny             (qdeny),
    .qactive           (qactive),
    .pwr_cmd_axil_close(pwr_cmd_axil_close),
    .pwr_cmd_stop      (pwr_cmd_stop),
    .pwr_cmd_status    (pwr_cmd_status),
    .cmd_pwr_axil_busy (cmd_pwr_axil_busy),
    .cmd_pwr_idle      (cmd_pwr_idle),
    .s_axil_request    (s_axil_request),
    .unit_busy         (unit_busy),
    .unit_pending      (unit_pending),
    .clock_enable      (clock_enable)
);
`endif
