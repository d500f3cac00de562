// Checker bind for the accumulator
`ifndef SYNTHESIS
bind czn_acc czn_acc_chk #(
    .BUILD(BUILD)
) u_acc_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .dpe_acc_result         (dpe_acc_result),
    .opf_acc_tile_valid     (opf_acc_tile_valid),
    .acc_opf_tile_ready     (acc_opf_tile_ready),
    .opf_acc_tile           (opf_acc_tile),
    .opf_acc_tile_bias      (opf_acc_tile_bias),
    .acc_opf_credit         (acc_opf_credit),
    .acc_wr_spm_req_valid   (acc_wr_spm_req_valid),
    .spm_acc_wr_req_ready   (spm_acc_wr_req_ready),
    .spm_acc_wr_grant       (spm_acc_wr_grant),
    .acc_wr_spm_req         (acc_wr_spm_req),
    .acc_wr_spm_req_word_en (acc_wr_spm_req_word_en),
    .acc_wr_spm_req_wdata   (acc_wr_spm_req_wdata),
    .acc_wr_spm_req_wmask   (acc_wr_spm_req_wmask),
    .acc_cmd_done_valid     (acc_cmd_done_valid),
    .cmd_acc_done_ready     (cmd_acc_done_ready),
    .acc_cmd_done           (acc_cmd_done),
    .acc_busy               (acc_busy),
    .tile_state_q           (tile_state_q),
    .tile_desc_q            (tile_desc_q),
    .writeback_push         (u_writeback.request_push),
    .writeback_job_end      (u_writeback.request_job_end),
    .writeback_row_done     (u_writeback.request_row_done),
    .writeback_tile_last_row(u_writeback.request_q.info.last_row),
    .writeback_tile_tag     (u_writeback.request_q.info.tag)
);
`endif
