// Checker bindings of the command unit
`ifndef SYNTHESIS
bind czn_cmd_sem czn_cmd_sem_chk u_sem_chk (
    .clk(clk),
    .rst_n(rst_n),
    .dispatch_sem_take(dispatch_sem_take),
    .fetch_ring_wait0(fetch_ring_wait0),
    .fetch_ring_wait1(fetch_ring_wait1),
    .sem_regs_write_accept(sem_regs_write_accept),
    .count_q(count_q),
    .hardware(hardware),
    .host_total(host_total)
);

bind czn_cmd_dispatch czn_cmd_dispatch_chk u_dispatch_chk (
    .clk(clk),
    .rst_n(rst_n),
    .take(take),
    .take_valid(take_valid),
    .winner(winner),
    .regs_ring_halted(regs_ring_halted),
    .abort(abort),
    .queue_push_valid(queue_push_valid),
    .queue_push_ready(queue_push_ready),
    .cmd_engine_job_valid(cmd_engine_job_valid),
    .engine_cmd_job_ready(engine_cmd_job_ready),
    .cmd_engine_job(cmd_engine_job),
    .queue_live_q(queue_live_q),
    .queue_clock_enable(queue_clock_enable),
    .queue_level(queue_level)
);

bind czn_cmd_cpl czn_cmd_cpl_chk u_cpl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .dispatch_cpl_alloc_valid(dispatch_cpl_alloc_valid),
    .cpl_dispatch_tag(cpl_dispatch_tag),
    .engine_cmd_done_valid(engine_cmd_done_valid),
    .cmd_engine_done_ready(cmd_engine_done_ready),
    .engine_cmd_done(engine_cmd_done),
    .imm_pop_valid(imm_pop_valid),
    .imm_pop_ready(imm_pop_ready),
    .issue_fire(issue_fire),
    .record_push_ready(record_push_ready),
    .cmd_dma_wr_req_valid(cmd_dma_wr_req_valid),
    .cmd_dma_wr_req_ready(cmd_dma_wr_req_ready),
    .cmd_dma_wr_req(cmd_dma_wr_req),
    .dma_cmd_wr_rsp_valid(dma_cmd_wr_rsp_valid),
    .dma_cmd_wr_rsp_ready(dma_cmd_wr_rsp_ready),
    .wr_rsp_ring(dma_cmd_wr_rsp.ring),
    .waiting_ring(wait_pop_data.ring),
    .cmd_live(cmd_live),
    .dispatch_cpl_alloc_entry(dispatch_cpl_alloc_entry),
    .free_push_valid(free_push_valid),
    .free_push_data(free_push_data),
    .free_pop_valid(free_pop_valid),
    .free_pop_ready(free_pop_ready),
    .granted_job(granted.job),
    .dispatch_cpl_imm_valid(dispatch_cpl_imm_valid),
    .record_pop_valid(record_pop_valid),
    .record_pop_ready(record_pop_ready),
    .free_tags_clock_enable(free_tags_clock_enable),
    .imm_clock_enable(imm_clock_enable),
    .records_clock_enable(records_clock_enable),
    .waiting_clock_enable(waiting_clock_enable)
);

bind czn_cmd_fetch czn_cmd_fetch_chk u_fetch_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ahead_q(ahead_q),
    .fetch_count_q(fetch_count_q),
    .dispatch_ring_head(dispatch_ring_head),
    .regs_ring_tail(regs_ring_tail),
    .head_slot_q(head_slot_q),
    .slot_valid_q(slot_valid_q),
    .response_fire(response_fire),
    .rd_rsp_ring(dma_cmd_rd_rsp.ring),
    .rd_rsp_slot(dma_cmd_rd_rsp.slot),
    .cmd_dma_rd_req_valid(cmd_dma_rd_req_valid),
    .cmd_dma_rd_req_ready(cmd_dma_rd_req_ready),
    .cmd_dma_rd_req(cmd_dma_rd_req),
    .slot_fill(slot_fill),
    .slot_desc(slot_desc),
    .rd_rsp_desc(dma_cmd_rd_rsp.desc),
    .head_wait0_q(head_wait0_q),
    .head_wait1_q(head_wait1_q),
    .head_wait0_select_q(head_wait0_select_q),
    .head_wait1_select_q(head_wait1_select_q)
);

bind czn_cmd_regs czn_cmd_regs_chk u_regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_live(cmd_live),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready(s_axil_wready),
    .s_axil_arready(s_axil_arready),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .aw_held_q(aw_held_q),
    .aw_addr_q(aw_addr_q),
    .aw_sem_q(aw_sem_q),
    .aw_sem_select_q(aw_sem_select_q),
    .aw_ring_q(aw_ring_q)
);
`endif
