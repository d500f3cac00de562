// Checker binds for the DMA
`ifndef SYNTHESIS
bind czn_dma czn_dma_chk #(
    .BUILD(BUILD)
) u_dma_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .m_axi_awid          (m_axi_awid),
    .m_axi_awaddr        (m_axi_awaddr),
    .m_axi_awlen         (m_axi_awlen),
    .m_axi_awvalid       (m_axi_awvalid),
    .m_axi_awready       (m_axi_awready),
    .m_axi_wlast         (m_axi_wlast),
    .m_axi_wvalid        (m_axi_wvalid),
    .m_axi_wready        (m_axi_wready),
    .m_axi_bid           (m_axi_bid),
    .m_axi_bvalid        (m_axi_bvalid),
    .m_axi_bready        (m_axi_bready),
    .m_axi_arid          (m_axi_arid),
    .m_axi_araddr        (m_axi_araddr),
    .m_axi_arlen         (m_axi_arlen),
    .m_axi_arvalid       (m_axi_arvalid),
    .m_axi_arready       (m_axi_arready),
    .m_axi_rid           (m_axi_rid),
    .m_axi_rlast         (m_axi_rlast),
    .m_axi_rvalid        (m_axi_rvalid),
    .m_axi_rready        (m_axi_rready),
    .cmd_dma_rd_req_ready(cmd_dma_rd_req_ready),
    .dma_cmd_rd_rsp_valid(dma_cmd_rd_rsp_valid),
    .cmd_dma_rd_rsp_ready(cmd_dma_rd_rsp_ready),
    .dma_cmd_rd_rsp      (dma_cmd_rd_rsp),
    .cmd_dma_wr_req_ready(cmd_dma_wr_req_ready),
    .dma_cmd_wr_rsp_valid(dma_cmd_wr_rsp_valid),
    .cmd_dma_wr_rsp_ready(cmd_dma_wr_rsp_ready),
    .dma_cmd_wr_rsp      (dma_cmd_wr_rsp),
    .cmd_load_job_valid  (cmd_load_job_valid),
    .load_cmd_job_ready  (load_cmd_job_ready),
    .load_cmd_done_valid (load_cmd_done_valid),
    .cmd_load_done_ready (cmd_load_done_ready),
    .load_cmd_done       (load_cmd_done),
    .cmd_store_job_valid (cmd_store_job_valid),
    .store_cmd_job_ready (store_cmd_job_ready),
    .store_cmd_done_valid(store_cmd_done_valid),
    .cmd_store_done_ready(cmd_store_done_ready),
    .store_cmd_done      (store_cmd_done),
    .dma_wr_spm_req_valid(dma_wr_spm_req_valid),
    .spm_dma_wr_req_ready(spm_dma_wr_req_ready),
    .dma_wr_spm_req      (dma_wr_spm_req),
    .dma_rd_spm_req_valid(dma_rd_spm_req_valid),
    .spm_dma_rd_req_ready(spm_dma_rd_req_ready),
    .dma_rd_spm_req      (dma_rd_spm_req),
    .dma_busy            (dma_busy),
    .dma_pwr_outstanding (dma_pwr_outstanding)
);

bind czn_dma_align_out czn_dma_path_chk u_path_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .row_valid (row_valid),
    .row       (row),
    .chunk_fire(chunk_fire),
    .chunk_tag (chunk_tag),
    .last_chunk(last_chunk)
);

bind czn_dma_spm_wr czn_dma_spm_wr_chk u_spm_wr_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .slice_push      (next_fire),
    .slice_push_slot (next_request.slot),
    .port_push       (push),
    .queue_push_ready(grant_push_ready),
    .grant_pulse     (spm_dma_wr_grant),
    .grant_waiting   (waiting_valid),
    .grant_slot      (waiting_slot),
    .grant_done      (grant_done),
    .drop_done       (drop_fire && word_job_last),
    .drop_slot       (word_slot)
);

bind czn_dma_spm_rd czn_dma_spm_rd_chk #(
    .RSP_DEPTH(RSP_DEPTH),
    .TAG_DEPTH(TAG_DEPTH)
) u_spm_rd_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .fifo_push           (fifo_push),
    .fifo_push_ready     (fifo_push_ready),
    .credits_q           (credits_q),
    .push                (push),
    .push_tag            ({request.split, request.upper}),
    .tag_push_ready      (tag_push_ready),
    .spm_dma_rd_rsp_valid(spm_dma_rd_rsp_valid),
    .rsp_expected        (tag_valid),
    .rsp_tag             (rsp_tag),
    .skip_issue          (skip_issue),
    .request_valid       (request_valid)
);

bind czn_dma_xpose czn_dma_xpose_chk #(
    .BYTES(BYTES)
) u_xpose_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .fill_write           (fill_write),
    .fill_buffer          (fill_buffer_q),
    .drain_read           (drain_read),
    .drain_buffer         (drain_buffer_q),
    .full                 (full_q),
    .queue_push           (queue_push),
    .queue_push_ready     (queue_push_ready),
    .turn_queue_push      (turn_queue_push),
    .turn_queue_push_ready(turn_queue_push_ready),
    .bypass_fire          (bypass_fire),
    .idle                 (idle),
    .turn_out_valid       (turn_out_valid),
    .turn_out_ready       (turn_out_ready),
    .turn_out_data        (turn_out_data)
);

bind czn_dma_unpack czn_dma_unpack_chk #(
    .LEVEL_W(LEVEL_W)
) u_unpack_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .xform_valid  (xform_valid),
    .step         (step),
    .need         (need),
    .level        (level_q),
    .level_shifted(level_shifted_q),
    .level_full   (level_full_q)
);
`endif
