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
    .opf_a_spm_urgent     (opf_a_spm_urgent),
    .opf_b_spm_req_valid  (opf_b_spm_req_valid),
    .spm_opf_b_req_ready  (spm_opf_b_req_ready),
    .opf_b_spm_req        (opf_b_spm_req),
    .opf_b_spm_req_word_en(opf_b_spm_req_word_en),
    .opf_b_spm_urgent     (opf_b_spm_urgent),
    .opf_s_spm_req_valid  (opf_s_spm_req_valid),
    .opf_s_spm_req        (opf_s_spm_req),
    .opf_s_spm_urgent     (opf_s_spm_urgent),
    .opf_dpe_ctrl         (opf_dpe_ctrl),
    .opf_acc_tile_valid   (opf_acc_tile_valid),
    .acc_opf_tile_ready   (acc_opf_tile_ready),
    .opf_acc_tile         (opf_acc_tile),
    .opf_acc_tile_bias    (opf_acc_tile_bias),
    .acc_opf_credit       (acc_opf_credit)
);

bind czn_opf_fetch czn_opf_fetch_chk u_fetch_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .started_q    (started_q),
    .stream_row_q (stream_row_q),
    .stream_done_q(stream_done_q),
    .rows         (rows)
);

bind czn_opf czn_opf_port_chk #(
    .URGENT_CYCLES(URGENT_CYCLES)
) u_a_port_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .req_valid      (opf_a_spm_req_valid),
    .req_ready      (spm_opf_a_req_ready),
    .req            (opf_a_spm_req),
    .grant          (spm_opf_a_grant),
    .rsp_valid      (spm_opf_a_rsp_valid),
    .urgent         (opf_a_spm_urgent),
    .fact_push      (u_fetch_a.request_fire),
    .fact_push_ready(u_fetch_a.fact_push_ready),
    .fact_pop_valid (u_fetch_a.fact_valid),
    .push_meta      (czn_opf_pkg::fact_t'(u_fetch_a.request.meta)),
    .push_buffer    (u_fetch_a.request.meta.buffer),
    .response_used  (u_fetch_a.response_valid),
    .response_meta  (czn_opf_pkg::fact_t'(u_fetch_a.response)),
    .response_buffer(u_fetch_a.response.buffer),
    .issue_running  (u_issue.running_q),
    .issue_buffer   (u_issue.buffer_q),
    .issue_fire     (u_issue.issue),
    .issue_chunk_end(u_issue.chunk_ready),
    .issues_left    (32'(u_issue.issues_left))
);

bind czn_opf czn_opf_port_chk #(
    .URGENT_CYCLES(URGENT_CYCLES)
) u_b_port_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .req_valid      (opf_b_spm_req_valid),
    .req_ready      (spm_opf_b_req_ready),
    .req            (opf_b_spm_req),
    .grant          (spm_opf_b_grant),
    .rsp_valid      (spm_opf_b_rsp_valid),
    .urgent         (opf_b_spm_urgent),
    .fact_push      (u_fetch_b.request_fire),
    .fact_push_ready(u_fetch_b.fact_push_ready),
    .fact_pop_valid (u_fetch_b.fact_valid),
    .push_meta      (czn_opf_pkg::fact_t'(u_fetch_b.request.meta)),
    .push_buffer    (u_fetch_b.request.meta.buffer),
    .response_used  (u_fetch_b.response_valid),
    .response_meta  (czn_opf_pkg::fact_t'(u_fetch_b.response)),
    .response_buffer(u_fetch_b.response.buffer),
    .issue_running  (u_issue.running_q),
    .issue_buffer   (u_issue.buffer_q),
    .issue_fire     (u_issue.issue),
    .issue_chunk_end(u_issue.chunk_ready),
    .issues_left    (32'(u_issue.issues_left))
);

bind czn_opf czn_opf_port_chk #(
    .URGENT_CYCLES(URGENT_CYCLES)
) u_s_port_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .req_valid      (opf_s_spm_req_valid),
    .req_ready      (spm_opf_s_req_ready),
    .req            (opf_s_spm_req),
    .grant          (spm_opf_s_grant),
    .rsp_valid      (spm_opf_s_rsp_valid),
    .urgent         (opf_s_spm_urgent),
    .fact_push      (u_scale.request_fire),
    .fact_push_ready(u_scale.fact_push_ready),
    .fact_pop_valid (u_scale.fact_valid),
    .push_meta      (czn_opf_pkg::fact_t'(u_scale.request.meta)),
    .push_buffer    (u_scale.request.meta.buffer),
    .response_used  (u_scale.response_valid),
    .response_meta  (czn_opf_pkg::fact_t'(u_scale.response)),
    .response_buffer(u_scale.response.buffer),
    .issue_running  (u_issue.running_q),
    .issue_buffer   (u_issue.buffer_q),
    .issue_fire     (u_issue.issue),
    .issue_chunk_end(u_issue.chunk_ready),
    .issues_left    (32'(u_issue.issues_left))
);
`endif
