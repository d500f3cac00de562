// Checker bind for the quantizer
`ifndef SYNTHESIS
bind czn_qnt czn_qnt_chk u_qnt_chk (
    .clk(clk),
    .rst_n(rst_n),
    .quant_cmd_job_ready(quant_cmd_job_ready),
    .quant_cmd_done_valid(quant_cmd_done_valid),
    .cmd_quant_done_ready(cmd_quant_done_ready),
    .quant_cmd_done(quant_cmd_done),
    .qnt_rd_spm_req_valid(qnt_rd_spm_req_valid),
    .spm_qnt_rd_req_ready(spm_qnt_rd_req_ready),
    .spm_qnt_rd_grant(spm_qnt_rd_grant),
    .qnt_rd_spm_req(qnt_rd_spm_req),
    .qnt_rd_spm_req_word_en(qnt_rd_spm_req_word_en),
    .spm_qnt_rd_rsp_valid(spm_qnt_rd_rsp_valid),
    .qnt_row_wr_spm_req_valid(qnt_row_wr_spm_req_valid),
    .spm_qnt_row_wr_req_ready(spm_qnt_row_wr_req_ready),
    .spm_qnt_row_wr_grant(spm_qnt_row_wr_grant),
    .qnt_row_wr_spm_req(qnt_row_wr_spm_req),
    .qnt_row_wr_spm_req_wdata(qnt_row_wr_spm_req_wdata[0]),
    .qnt_row_wr_spm_req_wmask(qnt_row_wr_spm_req_wmask[0]),
    .qnt_col_wr_spm_req_valid(qnt_col_wr_spm_req_valid),
    .spm_qnt_col_wr_req_ready(spm_qnt_col_wr_req_ready),
    .spm_qnt_col_wr_grant(spm_qnt_col_wr_grant),
    .qnt_col_wr_spm_req(qnt_col_wr_spm_req),
    .qnt_col_wr_spm_req_wdata(qnt_col_wr_spm_req_wdata[0]),
    .qnt_col_wr_spm_req_wmask(qnt_col_wr_spm_req_wmask[0]),
    .qnt_busy(qnt_busy),
    .running(head_valid),
    .jobs(jobs),
    .row_ends(row_ends_q),
    .col_ends(col_ends_q),
    .response_expected(u_reader.flight_valid_q[czn_pkg::SPM_RD_LATENCY-2]),
    .response_room(u_reader.rsp_push_ready),
    .outstanding(u_reader.outstanding),
    .tag_valid(u_reader.tag_valid),
    .read_active(u_reader.active_q),
    .next_pair_held(u_reader.next_pair_q == u_reader.next_pair),
    .after_pair_held(u_reader.after_pair_q == u_reader.after_pair),
    .read_start(start),
    .read_issue(u_reader.issue),
    .row_blocks_of_read_job(((u_row_queue.u_wqueue_chk.slot_job ~^
        {czn_qnt_pkg::ROW_QUEUE_DEPTH{u_reader.job_q}}) & u_row_queue.slot_valid_q) != '0),
    .tag_room_held           ((!u_reader.tag_room_q || u_reader.tag_push_ready) &&
        (u_reader.stream_q == (u_reader.active_q && u_reader.tag_room_q))),
    .pair_valid(u_reader.pair_valid),
    .rows_level(rows_level),
    .rows_inflight(u_rows.inflight_q),
    .rows_scale_level(rows_scale_level),
    .rows_scale_inflight(u_rows.scale_inflight_q),
    .cols_level(cols_level),
    .cols_inflight(u_xpose.inflight_q),
    .cols_scale_level(cols_scale_level),
    .cols_scale_inflight(u_xpose.scale_inflight_q),
    .buffer_fill(u_xpose.lanes_fire),
    .buffer_fill_full(u_xpose.full_q[u_xpose.load_sel_q]),
    .buffer_read(u_xpose.read_issue),
    .buffer_read_full(u_xpose.full_q[u_xpose.read_sel_q])
);

bind czn_qnt_wqueue czn_qnt_wqueue_chk #(
    .DEPTH(DEPTH),
    .BANKS(BANKS),
    .PAIR_SEL_W(PAIR_SEL_W),
    .LEAD(LEAD)
) u_wqueue_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .push_valid            (push_valid),
    .fill                  (fill),
    .slot_valid            (slot_valid_q),
    .older                 (older_q),
    .slots                 (slot_q),
    .slot_banks            (slot_banks_q),
    .pick                  (pick),
    .pick_fire             (pick_fire),
    .pick_ready            (pick_ready),
    .offer_valid           (offer_valid),
    .offer_ready           (offer_ready),
    .offer_block           (offer_data.block),
    .offer_scale_waddr     (offer_data.scale.waddr),
    .stage_banks           (stage_banks),
    .read_pair_valid       (read_stream),
    .read_pair             (read_pair),
    .read_job              (read_job),
    .other_banks           (other_banks),
    .level                 (level_q),
    .push_has_scale        (push_block.has_scale),
    .scale_push_ready      (scale_push_ready),
    .scale_valid           (scale_valid),
    .scale_pop             (scale_pop_q),
    .scale_level           (scale_level),
    .request_valid         (request_valid_q),
    .request_has_scale     (request_q.block.has_scale),
    .request_job_end       (request_q.block.job_end),
    .wr_spm_req_scale_en   (wr_spm_req_scale_en),
    .wr_spm_req_scale_addr (wr_spm_req_scale_addr),
    .wr_spm_req_scale_wdata(wr_spm_req_scale_wdata),
    .spm_wr_req_ready      (spm_wr_req_ready),
    .spm_wr_grant          (spm_wr_grant),
    .request_push          (request_push),
    .job_end               (job_end)
);

bind czn_qnt_rows czn_qnt_rows_chk #(
    .OWED_W    (OWED_W),
    .WORD_SEL_W(WORD_SEL_W)
) u_rows_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .block_valid   (block_valid),
    .block_prune   (block_meta.prune),
    .block_tile_end(block_meta.tile_end),
    .block_row     (block_meta.row),
    .meta_push     (meta_push),
    .owed          (owed_q),
    .words_left    (words_left_q),
    .word          (word_q)
);

bind czn_qnt_block czn_qnt_block_chk #(
    .ROUND_W($bits(a_elem[0]))
) u_block_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .stage_valid(s_valid_q),
    .stage_fmt  (s_fmt_q),
    .stage_scale(s_scale_q),
    .stage_elem (s_elem_q),
    .lane_round (a_elem)
);
`endif
