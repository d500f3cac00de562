// Checker binds for the scratchpad
`ifndef SYNTHESIS
bind czn_spm_arb czn_spm_arb_chk #(
    .PORTS       (PORTS),
    .BANKS       (BANKS),
    .WAIT_BOUND  (SPM_WAIT_BOUND),
    .URGENT_PORTS(URGENT_PORTS),
    .AGE_LIMIT   (AGE_LIMIT)
) u_arb_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .arb_enable   (arb_enable),
    .req_valid    (req_valid),
    .req_urgent   (req_urgent),
    .req_banks    (req_banks),
    .req_rmw_banks(req_rmw_banks),
    .req_grant    (req_grant),
    .top_port     (top_port),
    .held_banks   (held_banks),
    .rank_ahead   (ahead)
);

bind czn_spm_queue czn_spm_queue_chk #(
    .WIDTH    (WIDTH),
    .DEPTH    (DEPTH),
    .HEAD_WAIT(czn_pkg::SPM_HEAD_WAIT),
    .PUSH_WAIT(czn_pkg::SPM_PUSH_WAIT)
) u_queue_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .client_queue_valid(client_queue_valid),
    .queue_client_ready(queue_client_ready),
    .client_queue_data (client_queue_data),
    .queue_arb_valid   (queue_arb_valid),
    .queue_arb_data    (queue_arb_data),
    .arb_queue_pop     (arb_queue_pop),
    .entry_data        (entry_q),
    .read_pointer      (read_q),
    .write_pointer     (write_q),
    .entry_count       (count_q)
);

bind czn_spm czn_spm_chk #(
    .PORTS           (czn_pkg::SPM_PORTS),
    .MAX_WORDS       (MAX_WORDS),
    .BANKS           (BANKS),
    .WRITE_PORTS     (WRITE_PORTS),
    .SCALE_SIDE_PORTS(SCALE_SIDE_PORTS),
    .URGENT_PORTS    (URGENT_PORTS)
) u_spm_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .port_valid      (port_valid),
    .port_ready      (port_ready),
    .port_req        (port_req),
    .port_word_en    (port_word_en),
    .port_wdata      (port_wdata),
    .port_wmask      (port_wmask),
    .port_scale_en   (port_scale_en),
    .port_scale_req  (port_scale_req),
    .port_scale_wdata(port_scale_wdata),
    .port_elem_banks (port_elem_banks),
    .port_scale_banks(port_scale_banks),
    .port_urgent     (port_urgent),
    .head_valid      (head_valid),
    .arb_urgent      (urgent_q),
    .port_grant      (port_grant),
    .grant_pulse     (valid_s1),
    .rsp_valid       (rsp_valid_s4),
    .spm_busy        (spm_busy)
);

bind czn_spm_bank czn_spm_bank_chk u_bank_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .access_s2(access_s2),
    .rmw_s3   (rmw_s3)
);
`endif
