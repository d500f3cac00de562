// Formal harness of dispatch, semaphores and completions, with free ring heads and registers
module czn_cmd_order_formal
  import czn_pkg::*;
  import czn_cmd_pkg::*;
#(
    parameter int unsigned RECORDS_OUT = 2
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic       [  RINGS-1:0]            fetch_dispatch_valid,
    input logic       [  RINGS-1:0]            fetch_dispatch_read_ok,
    input logic       [  RINGS-1:0]            fetch_ring_caught_up,
    input desc_sync_t [  RINGS-1:0]            fetch_dispatch_sync,
    input logic       [  RINGS-1:0]            fetch_dispatch_irq,
    input desc_info_t [  RINGS-1:0]            fetch_dispatch_info,
    input sem_op_t    [  RINGS-1:0]            fetch_ring_wait0,
    input sem_op_t    [  RINGS-1:0]            fetch_ring_wait1,
    input logic       [  RINGS-1:0]            regs_ring_halted,
    input logic       [  RINGS-1:0]            regs_ring_aborting,
    input ring_ptr_t  [  RINGS-1:0]            regs_ring_abort_end,
    input ring_ptr_t  [  RINGS-1:0]            regs_ring_tail,
    input ring_ptr_t  [  RINGS-1:0]            regs_ring_cq_head,
    input ring_size_t [  RINGS-1:0]            regs_ring_size,
    input logic                                regs_sem_write_valid,
    input logic       [  SEM_IDX_W-1:0]        regs_sem_write_index,
    input logic       [AXIL_DATA_W-1:0]        regs_sem_write_delta,
    input logic       [ENGINES-1:0]            engine_cmd_job_ready,
    input logic       [ENGINES-1:0]            engine_cmd_done_valid,
    input job_done_t  [ENGINES-1:0]            engine_cmd_done,
    input logic                                cmd_dma_wr_req_ready,
    input logic                                dma_cmd_wr_rsp_valid,
    input axi_resp_e                           dma_cmd_wr_rsp_resp
);

  logic cmd_live_q;
  sem_select_t [RINGS-1:0] fetch_ring_wait0_select;
  sem_select_t [RINGS-1:0] fetch_ring_wait1_select;

  // The free head waits come with the selects that fetch decodes for them
  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      fetch_ring_wait0_select[r] = sem_select(fetch_ring_wait0[r].enable, fetch_ring_wait0[r].sem);
      fetch_ring_wait1_select[r] = sem_select(fetch_ring_wait1[r].enable, fetch_ring_wait1[r].sem);
    end
  end
  desc_t [RINGS-1:0] fetch_dispatch_desc;
  logic dispatch_cpl_alloc_valid;
  job_entry_t dispatch_cpl_alloc_entry;
  logic dispatch_cpl_imm_valid;
  cpl_entry_t dispatch_cpl_imm_entry;
  logic [RINGS-1:0] dispatch_sem_take;
  logic dispatch_fetch_take_valid;
  ring_idx_t dispatch_fetch_take_ring;
  ring_ptr_t [RINGS-1:0] dispatch_ring_head;
  logic [RINGS-1:0] dispatch_regs_fail;
  status_e [RINGS-1:0] dispatch_regs_fail_status;
  logic dispatch_cmd_queues_empty;
  logic [ENGINES-1:0] cmd_engine_job_valid;
  job_t [ENGINES-1:0] cmd_engine_job;
  logic cpl_dispatch_tag_valid;
  job_tag_t cpl_dispatch_tag;
  logic cpl_dispatch_imm_ready;
  logic [ENGINES-1:0] cmd_engine_done_ready;
  logic cpl_sem_load;
  sem_op_t cpl_sem_next_signal0;
  sem_op_t cpl_sem_next_signal1;
  logic cpl_sem_valid;
  sem_op_t cpl_sem_signal0;
  sem_op_t cpl_sem_signal1;
  logic sem_cpl_overflow;
  ring_ptr_t [RINGS-1:0] cpl_ring_issued;
  ring_ptr_t [RINGS-1:0] cpl_ring_cq_tail;
  logic sem_regs_answer_ok;
  logic sem_cover_case_q;
  logic [SEMS-1:0][SEM_W-1:0] sem_ring_count;
  logic cmd_dma_wr_req_valid;
  cmd_wr_req_t cmd_dma_wr_req;
  logic dma_cmd_wr_rsp_ready;
  cmd_wr_rsp_t dma_cmd_wr_rsp;

  // Unused outputs of the completion unit
  /* verilator lint_off UNUSEDSIGNAL */
  logic cpl_regs_error_valid;
  ring_idx_t cpl_regs_error_ring;
  ring_ptr_t cpl_regs_error_index;
  status_e cpl_regs_error_status;
  logic cpl_regs_cq_error_valid;
  ring_idx_t cpl_regs_cq_error_ring;
  ring_ptr_t cpl_regs_cq_error_index;
  status_e cpl_regs_cq_error_status;
  logic cpl_regs_done_valid;
  ring_idx_t cpl_regs_done_ring;
  /* verilator lint_on UNUSEDSIGNAL */

  // Environment state
  logic started_q;
  logic [ENGINES-1:0][TAGS-1:0] held_tags_q;
  logic [ENGINES-1:0] done_held_q;
  job_done_t [ENGINES-1:0] done_q;
  logic [$clog2(RECORDS_OUT+1)-1:0] records_out_q;
  ring_idx_t records_ring_q[RECORDS_OUT];
  logic record_request_fire;
  logic record_response_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_live_q <= 1'b0;
    end else begin
      cmd_live_q <= 1'b1;
    end
  end

  // Ring heads carry only the fields that dispatch reads
  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      fetch_dispatch_desc[r] = '0;
      fetch_dispatch_desc[r].sync = fetch_dispatch_sync[r];
      fetch_dispatch_desc[r].ctrl.irq = fetch_dispatch_irq[r];
    end
  end

  czn_cmd_dispatch u_dispatch (
      .clk(clk),
      .rst_n(rst_n),
      .fetch_dispatch_valid(fetch_dispatch_valid),
      .fetch_dispatch_read_ok(fetch_dispatch_read_ok),
      .fetch_ring_caught_up(fetch_ring_caught_up),
      .fetch_dispatch_desc(fetch_dispatch_desc),
      .fetch_dispatch_info(fetch_dispatch_info),
      .fetch_ring_wait0(fetch_ring_wait0),
      .fetch_ring_wait1(fetch_ring_wait1),
      .fetch_ring_wait0_select(fetch_ring_wait0_select),
      .fetch_ring_wait1_select(fetch_ring_wait1_select),
      .regs_ring_halted(regs_ring_halted),
      .regs_ring_aborting(regs_ring_aborting),
      .regs_ring_abort_end(regs_ring_abort_end),
      .regs_ring_tail(regs_ring_tail),
      .regs_ring_cq_head(regs_ring_cq_head),
      .regs_ring_size(regs_ring_size),
      .cpl_ring_issued(cpl_ring_issued),
      .cpl_dispatch_tag_valid(cpl_dispatch_tag_valid),
      .cpl_dispatch_tag(cpl_dispatch_tag),
      .dispatch_cpl_alloc_valid(dispatch_cpl_alloc_valid),
      .dispatch_cpl_alloc_entry(dispatch_cpl_alloc_entry),
      .cpl_dispatch_imm_ready(cpl_dispatch_imm_ready),
      .dispatch_cpl_imm_valid(dispatch_cpl_imm_valid),
      .dispatch_cpl_imm_entry(dispatch_cpl_imm_entry),
      .sem_ring_count(sem_ring_count),
      .dispatch_sem_take(dispatch_sem_take),
      .dispatch_fetch_take_valid(dispatch_fetch_take_valid),
      .dispatch_fetch_take_ring(dispatch_fetch_take_ring),
      .dispatch_ring_head(dispatch_ring_head),
      .dispatch_regs_fail(dispatch_regs_fail),
      .dispatch_regs_fail_status(dispatch_regs_fail_status),
      .cmd_engine_job_valid(cmd_engine_job_valid),
      .engine_cmd_job_ready(engine_cmd_job_ready),
      .cmd_engine_job(cmd_engine_job),
      .dispatch_cmd_queues_empty(dispatch_cmd_queues_empty)
  );

  czn_cmd_sem u_sem (
      .clk(clk),
      .rst_n(rst_n),
      .dispatch_sem_take(dispatch_sem_take),
      .fetch_ring_wait0(fetch_ring_wait0),
      .fetch_ring_wait1(fetch_ring_wait1),
      .fetch_ring_wait0_select(fetch_ring_wait0_select),
      .fetch_ring_wait1_select(fetch_ring_wait1_select),
      .cpl_sem_load(cpl_sem_load),
      .cpl_sem_next_signal0(cpl_sem_next_signal0),
      .cpl_sem_next_signal1(cpl_sem_next_signal1),
      .cpl_sem_valid(cpl_sem_valid),
      .cpl_sem_signal0(cpl_sem_signal0),
      .cpl_sem_signal1(cpl_sem_signal1),
      .sem_cpl_overflow(sem_cpl_overflow),
      .regs_sem_write_valid(regs_sem_write_valid),
      .regs_sem_write_index(regs_sem_write_index),
      .regs_sem_write_select(SEMS'(1) << regs_sem_write_index),
      .regs_sem_write_delta(regs_sem_write_delta),
      .sem_regs_answer_ok(sem_regs_answer_ok),
      .sem_ring_count(sem_ring_count)
  );

  czn_cmd_cpl u_cpl (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_live(cmd_live_q),
      .dispatch_cpl_alloc_valid(dispatch_cpl_alloc_valid),
      .dispatch_cpl_alloc_entry(dispatch_cpl_alloc_entry),
      .cpl_dispatch_tag_valid(cpl_dispatch_tag_valid),
      .cpl_dispatch_tag(cpl_dispatch_tag),
      .dispatch_cpl_imm_valid(dispatch_cpl_imm_valid),
      .dispatch_cpl_imm_entry(dispatch_cpl_imm_entry),
      .cpl_dispatch_imm_ready(cpl_dispatch_imm_ready),
      .engine_cmd_done_valid(engine_cmd_done_valid),
      .cmd_engine_done_ready(cmd_engine_done_ready),
      .engine_cmd_done(engine_cmd_done),
      .cpl_sem_load(cpl_sem_load),
      .cpl_sem_next_signal0(cpl_sem_next_signal0),
      .cpl_sem_next_signal1(cpl_sem_next_signal1),
      .cpl_sem_valid(cpl_sem_valid),
      .cpl_sem_signal0(cpl_sem_signal0),
      .cpl_sem_signal1(cpl_sem_signal1),
      .sem_cpl_overflow(sem_cpl_overflow),
      .regs_ring_cq_base('0),
      .regs_ring_size(regs_ring_size),
      .cpl_ring_issued(cpl_ring_issued),
      .cpl_ring_cq_tail(cpl_ring_cq_tail),
      .cpl_regs_error_valid(cpl_regs_error_valid),
      .cpl_regs_error_ring(cpl_regs_error_ring),
      .cpl_regs_error_index(cpl_regs_error_index),
      .cpl_regs_error_status(cpl_regs_error_status),
      .cpl_regs_cq_error_valid(cpl_regs_cq_error_valid),
      .cpl_regs_cq_error_ring(cpl_regs_cq_error_ring),
      .cpl_regs_cq_error_index(cpl_regs_cq_error_index),
      .cpl_regs_cq_error_status(cpl_regs_cq_error_status),
      .cpl_regs_done_valid(cpl_regs_done_valid),
      .cpl_regs_done_ring(cpl_regs_done_ring),
      .cmd_dma_wr_req_valid(cmd_dma_wr_req_valid),
      .cmd_dma_wr_req_ready(cmd_dma_wr_req_ready),
      .cmd_dma_wr_req(cmd_dma_wr_req),
      .dma_cmd_wr_rsp_valid(dma_cmd_wr_rsp_valid),
      .dma_cmd_wr_rsp_ready(dma_cmd_wr_rsp_ready),
      .dma_cmd_wr_rsp(dma_cmd_wr_rsp)
  );

  // Engines
  // Each engine reports only a tag it has taken and not yet reported, and holds a report until
  // it is taken.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_tags_q <= '0;
      done_held_q <= '0;
    end else begin
      for (int e = 0; e < ENGINES; e++) begin
        for (int t = 0; t < TAGS; t++) begin
          if (cmd_engine_job_valid[e] && engine_cmd_job_ready[e] &&
              (cmd_engine_job[e].tag == JOB_TAG_W'(t))) begin
            held_tags_q[e][t] <= 1'b1;
          end else if (engine_cmd_done_valid[e] && cmd_engine_done_ready[e] &&
                       (engine_cmd_done[e].tag == JOB_TAG_W'(t))) begin
            held_tags_q[e][t] <= 1'b0;
          end
        end
      end
      done_held_q <= engine_cmd_done_valid & ~cmd_engine_done_ready;
    end
  end

  always_ff @(posedge clk) begin
    done_q <= engine_cmd_done;
  end

  // Record writes
  // The command port answers in order, and we let at most RECORDS_OUT writes wait at a time.
  assign dma_cmd_wr_rsp.ring = records_ring_q[0];
  assign dma_cmd_wr_rsp.resp = dma_cmd_wr_rsp_resp;
  assign record_request_fire = cmd_dma_wr_req_valid && cmd_dma_wr_req_ready;
  assign record_response_fire = dma_cmd_wr_rsp_valid && dma_cmd_wr_rsp_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_out_q <= '0;
      for (int i = 0; i < RECORDS_OUT; i++) begin
        records_ring_q[i] <= '0;
      end
    end else begin
      records_out_q <= records_out_q + record_request_fire - record_response_fire;
      for (int i = 0; i < RECORDS_OUT; i++) begin
        if (record_response_fire) begin
          if (record_request_fire && (i == int'(records_out_q) - 1)) begin
            records_ring_q[i] <= cmd_dma_wr_req.ring;
          end else if (i < RECORDS_OUT - 1) begin
            records_ring_q[i] <= records_ring_q[i+1];
          end
        end else if (record_request_fire && (i == int'(records_out_q))) begin
          records_ring_q[i] <= cmd_dma_wr_req.ring;
        end
      end
    end
  end

  // Assumptions
  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    for (int r = 0; r < RINGS; r++) begin
      if (fetch_dispatch_info[r].kind == KIND_ENGINE) begin
        assume (fetch_dispatch_info[r].engine < ENGINES);
      end
    end
    if (records_out_q == RECORDS_OUT) begin
      assume (!cmd_dma_wr_req_ready);
    end
    if (records_out_q == 0) begin
      assume (!dma_cmd_wr_rsp_valid);
    end
    for (int e = 0; e < ENGINES; e++) begin
      if (rst_n && engine_cmd_done_valid[e]) begin
        assume (held_tags_q[e][engine_cmd_done[e].tag]);
      end
      if (rst_n && done_held_q[e]) begin
        assume (engine_cmd_done_valid[e] && (engine_cmd_done[e] == done_q[e]));
      end
    end
  end

  // Reachability
  // A wait, a signal and a host delta meet on one semaphore, and a tag goes round to an engine
  // and back into a record write.
  logic [SEMS-1:0] sem_waited;
  logic [SEMS-1:0] sem_signalled;

  always_comb begin
    for (int s = 0; s < SEMS; s++) begin
      sem_waited[s] = 1'b0;
      for (int r = 0; r < RINGS; r++) begin
        if (dispatch_sem_take[r] && fetch_ring_wait0[r].enable &&
            (fetch_ring_wait0[r].sem == SEM_IDX_W'(s)) && (fetch_ring_wait0[r].count != '0)) begin
          sem_waited[s] = 1'b1;
        end
      end
      sem_signalled[s] = cpl_sem_valid && !sem_cpl_overflow && cpl_sem_signal0.enable &&
          (cpl_sem_signal0.sem == SEM_IDX_W'(s)) && (cpl_sem_signal0.count != '0);
    end
  end

  // A host write taken in the cycle in which a wait and a signal meet on its semaphore; its
  // answer shows in the next cycle.
  always_ff @(posedge clk) begin
    sem_cover_case_q <= rst_n && regs_sem_write_valid && sem_waited[regs_sem_write_index] &&
        sem_signalled[regs_sem_write_index];
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (sem_cover_case_q && sem_regs_answer_ok);
      cover (record_response_fire && (dma_cmd_wr_rsp.ring == RING_W'(3)));
    end
  end

  // Induction lemmas
  // FIFO pointers and job queue heads agree with the level, and the record queues agree with the
  // responses still owed. They are asserted like the properties, so none of them is assumed.
  localparam int unsigned WAIT_PTR_W = $clog2(RECORD_OUTSTANDING);

  logic records_consistent;

  for (genvar e = 0; e < ENGINES; e++) begin : g_queue_lemma
    always_comb begin
      logic [1:0] level;
      level = u_dispatch.g_queue[e].u_queue.level_q;
      if (rst_n) begin
        lemma_queue_head :
        assert ((level <= 2'd2) &&
                (u_dispatch.g_queue[e].u_queue.head_valid_q == (level != 2'd0)) &&
                (!u_dispatch.g_queue[e].u_queue.ready_q || (level != 2'd2)));
      end
    end
  end

  // Record queues against the write responses still owed
  always_comb begin
    logic [WAIT_PTR_W-1:0] wait_read;
    logic [WAIT_PTR_W:0] wait_level;
    wait_read = u_cpl.u_waiting.read_ptr_q;
    wait_level = u_cpl.u_waiting.level_q;
    records_consistent = (records_out_q <= RECORDS_OUT) && (wait_level == records_out_q) &&
        (u_cpl.u_waiting.write_ptr_q == WAIT_PTR_W'(wait_read + wait_level)) &&
        (u_cpl.u_records.level_q <= 2) &&
        (u_cpl.u_records.write_ptr_q == 1'(u_cpl.u_records.read_ptr_q + u_cpl.u_records.level_q)) &&
        (u_cpl.u_imm.level_q <= 2) &&
        (u_cpl.u_imm.write_ptr_q == 1'(u_cpl.u_imm.read_ptr_q + u_cpl.u_imm.level_q));
    for (int i = 0; i < RECORDS_OUT; i++) begin
      if ((i < int'(records_out_q)) &&
          (record_wait_t'(u_cpl.u_waiting.storage_q[WAIT_PTR_W'(wait_read + i)]).ring !=
           records_ring_q[i])) begin
        records_consistent = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      lemma_records :
      assert (records_consistent);
    end
  end

endmodule
