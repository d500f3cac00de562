// Checker binds for the operand fetch unit
`ifndef SYNTHESIS
bind czn_opf czn_opf_chk #(
    .WORDS(WORDS)
) u_opf_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cmd_gemm_job_valid   (cmd_gemm_job_valid),
    .gemm_cmd_job_ready   (gemm_cmd_job_ready),
    .opf_cmd_done_valid   (opf_cmd_done_valid),
    .cmd_opf_done_ready   (cmd_opf_done_ready),
    .opf_cmd_done         (opf_cmd_done),
    .opf_a_spm_req_valid  (opf_a_spm_req_valid),
    .spm_opf_a_req_ready  (spm_opf_a_req_ready),
    .opf_a_spm_req        (opf_a_spm_req),
    .opf_a_spm_req_word_en(opf_a_spm_req_word_en),
    .spm_opf_a_rsp_valid  (spm_opf_a_rsp_valid),
    .opf_b_spm_req_valid  (opf_b_spm_req_valid),
    .spm_opf_b_req_ready  (spm_opf_b_req_ready),
    .opf_b_spm_req        (opf_b_spm_req),
    .opf_b_spm_req_word_en(opf_b_spm_req_word_en),
    .spm_opf_b_rsp_valid  (spm_opf_b_rsp_valid),
    .opf_dpe_ctrl         (opf_dpe_ctrl),
    .opf_acc_tile_valid   (opf_acc_tile_valid),
    .acc_opf_tile_ready   (acc_opf_tile_ready),
    .opf_acc_tile         (opf_acc_tile),
    .opf_acc_tile_bias    (opf_acc_tile_bias),
    .acc_opf_credit       (acc_opf_credit)
);

bind czn_opf_fetch czn_opf_fetch_chk #(
    .GROUP_W(GROUP_W)
) u_fetch_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .started_q       (started_q),
    .stream_row_q    (stream_row_q),
    .stream_done_q   (stream_done_q),
    .rows            (rows),
    .fetch_next_valid(fetch_next_valid),
    .fetch_next_group(fetch_next_group),
    .reload_group    (candidate_request[reload_stream].cmd.addr[WORD_LOG2+:GROUP_W])
);
`endif
