// Completion serializer and record writer.
// Engine done reports and the completions that dispatch produces directly (SYNC, FENCE, head
// failures, aborts) are granted round-robin, one per cycle, into a granted stage and then an
// issue stage. In the issue stage the signals are applied through the semaphore unit, the record
// gets its queue slot and goes out on the command port. The B response advances CQ_TAIL and raises the done interrupt. Job tags come
// from a free list that starts as a counter, so nothing needs to be preloaded.
module czn_cmd_cpl
  import czn_pkg::*;
  import czn_cmd_pkg::*;
#(
    parameter int unsigned TAG_COUNT = TAGS
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      cmd_live,
    input  logic                                      dispatch_cpl_alloc_valid,
    input  job_entry_t                                dispatch_cpl_alloc_entry,
    output logic                                      cpl_dispatch_tag_valid,
    output job_tag_t                                  cpl_dispatch_tag,
    input  logic                                      dispatch_cpl_imm_valid,
    input  cpl_entry_t                                dispatch_cpl_imm_entry,
    output logic                                      cpl_dispatch_imm_ready,
    input  logic        [ENGINES-1:0]                 engine_cmd_done_valid,
    output logic        [ENGINES-1:0]                 cmd_engine_done_ready,
    input  job_done_t   [ENGINES-1:0]                 engine_cmd_done,
    output logic                                      cpl_sem_load,
    output sem_op_t                                   cpl_sem_next_signal0,
    output sem_op_t                                   cpl_sem_next_signal1,
    output logic                                      cpl_sem_valid,
    output sem_op_t                                   cpl_sem_signal0,
    output sem_op_t                                   cpl_sem_signal1,
    input  logic                                      sem_cpl_overflow,
    input  logic        [  RINGS-1:0][AXI_ADDR_W-1:0] regs_ring_cq_base,
    input  ring_size_t  [  RINGS-1:0]                 regs_ring_size,
    output ring_ptr_t   [  RINGS-1:0]                 cpl_ring_issued,
    output ring_ptr_t   [  RINGS-1:0]                 cpl_ring_cq_tail,
    output logic                                      cpl_regs_error_valid,
    output ring_idx_t                                 cpl_regs_error_ring,
    output ring_ptr_t                                 cpl_regs_error_index,
    output status_e                                   cpl_regs_error_status,
    output logic                                      cpl_regs_cq_error_valid,
    output ring_idx_t                                 cpl_regs_cq_error_ring,
    output ring_ptr_t                                 cpl_regs_cq_error_index,
    output status_e                                   cpl_regs_cq_error_status,
    output logic                                      cpl_regs_done_valid,
    output ring_idx_t                                 cpl_regs_done_ring,
    output logic                                      cmd_dma_wr_req_valid,
    input  logic                                      cmd_dma_wr_req_ready,
    output cmd_wr_req_t                               cmd_dma_wr_req,
    input  logic                                      dma_cmd_wr_rsp_valid,
    output logic                                      dma_cmd_wr_rsp_ready,
    input  cmd_wr_rsp_t                               dma_cmd_wr_rsp
);

  localparam int unsigned IMM_SOURCE = ENGINES;

  // Tags
  logic [JOB_TAG_W:0] fresh_tags_q;
  logic fresh_left;
  logic free_push_valid;
  job_tag_t free_push_data;
  logic free_pop_valid;
  logic free_pop_ready;
  job_tag_t free_pop_data;
  job_entry_t table_entry[TAG_COUNT];
  logic [TAG_COUNT-1:0] entry_write;
  logic [TAG_COUNT-1:0] entry_clk;
  logic alloc_valid_q;
  job_tag_t alloc_tag_q;
  job_entry_t alloc_entry_q;

  // Queue clocks
  logic free_tags_clock_enable;
  logic free_tags_clk;
  logic imm_clock_enable;
  logic imm_clk;
  logic records_clock_enable;
  logic records_clk;
  logic waiting_clock_enable;
  logic waiting_clk;

  // Arbitration
  logic imm_pop_valid;
  logic imm_pop_ready;
  cpl_entry_t imm_pop_data;
  logic [2**CPL_SOURCE_W-1:0] request;
  job_done_t [2**CPL_SOURCE_W-1:0] done_of;
  job_done_t granted_done;
  logic [CPL_SOURCE_W-1:0] last_source_q;
  logic [CPL_SOURCE_W-1:0] grant;
  logic grant_valid;
  logic issue_free;
  cpl_entry_t granted;

  // Granted stage
  logic granted_valid_q;
  cpl_entry_t granted_q;
  logic granted_free;
  logic issue_load;

  // Issue stage
  logic issue_valid_q;
  cpl_entry_t issue_q;
  logic issue_fire;
  status_e issue_status;
  ring_ptr_t [RINGS-1:0] issued_q;
  record_t record_push_data;
  logic record_push_ready;
  logic record_pop_valid;
  logic record_pop_ready;
  record_t record_pop_data;

  // Record address, with the slot offset in bits OFFSET_TOP-1 to RECORD_LSB
  localparam int unsigned RECORD_LSB = 3;
  localparam int unsigned OFFSET_TOP = RECORD_LSB + RING_PTR_W;

  logic [RINGS-1:0][AXI_ADDR_W-1:OFFSET_TOP] cq_base_upper_next;

  // Responses
  logic wait_push_ready;
  logic wait_pop_valid;
  record_wait_t wait_push_data;
  record_wait_t wait_pop_data;
  logic response_fire;
  ring_ptr_t [RINGS-1:0] cq_tail_q;

  // Tag allocation
  assign fresh_left = (fresh_tags_q < (JOB_TAG_W + 1)'(TAG_COUNT));
  assign cpl_dispatch_tag_valid = fresh_left || free_pop_valid;
  assign cpl_dispatch_tag = fresh_left ? fresh_tags_q[JOB_TAG_W-1:0] : free_pop_data;
  assign free_pop_ready = dispatch_cpl_alloc_valid && !fresh_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_tags_q <= '0;
    end else if (dispatch_cpl_alloc_valid && fresh_left) begin
      fresh_tags_q <= fresh_tags_q + 1'b1;
    end
  end

  // Each queue here is clocked only in the cycles that may change it: a push, a pop, and the
  // first cycle after reset, in which the FIFO opens its input. Its flops keep their own enables.
  assign free_tags_clock_enable = !cmd_live || free_push_valid ||
      (free_pop_valid && free_pop_ready);

  czn_clock_gate u_free_tags_clock_gate (
      .clk        (clk),
      .enable     (free_tags_clock_enable),
      .test_enable(1'b0),
      .gated_clk  (free_tags_clk)
  );

  // The pop is the dispatch decision, the latest signal of the unit, so the list takes its fill
  // state from pointers and lap flags rather than an up-down counter behind the pop.
  czn_lap_fifo #(
      .WIDTH(JOB_TAG_W),
      .DEPTH(TAG_COUNT)
  ) u_free_tags (
      .clk(free_tags_clk),
      .rst_n(rst_n),
      .push_valid(free_push_valid),
      .push_ready(),
      .push_data(free_push_data),
      .pop_valid(free_pop_valid),
      .pop_ready(free_pop_ready),
      .pop_data(free_pop_data),
      .level()
  );

  // Allocation register
  // The dispatch decision settles late, and a write from it would reach every bit of the table,
  // so the entry is written one cycle later from this register. A completion of the same tag in
  // that cycle reads the register instead of the table.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_valid_q <= 1'b0;
    end else begin
      alloc_valid_q <= dispatch_cpl_alloc_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (dispatch_cpl_alloc_valid) begin
      alloc_tag_q   <= cpl_dispatch_tag;
      alloc_entry_q <= dispatch_cpl_alloc_entry;
    end
  end

  // Table entries
  // Each entry has its own clock gate, opened by the write of its tag.
  for (genvar t = 0; t < TAG_COUNT; t++) begin : g_entry
    assign entry_write[t] = alloc_valid_q && (alloc_tag_q == job_tag_t'(t));

    czn_clock_gate u_entry_clock_gate (
        .clk        (clk),
        .enable     (entry_write[t]),
        .test_enable(1'b0),
        .gated_clk  (entry_clk[t])
    );

    job_entry_t entry_q;

    always_ff @(posedge entry_clk[t]) begin
      if (entry_write[t]) begin
        entry_q <= alloc_entry_q;
      end
    end

    assign table_entry[t] = entry_q;
  end

  // Direct completions from dispatch
  assign imm_clock_enable = !cmd_live || dispatch_cpl_imm_valid || (imm_pop_valid && imm_pop_ready);

  czn_clock_gate u_imm_clock_gate (
      .clk        (clk),
      .enable     (imm_clock_enable),
      .test_enable(1'b0),
      .gated_clk  (imm_clk)
  );

  czn_fifo #(
      .WIDTH($bits(cpl_entry_t)),
      .DEPTH(2)
  ) u_imm (
      .clk(imm_clk),
      .rst_n(rst_n),
      .push_valid(dispatch_cpl_imm_valid),
      .push_ready(cpl_dispatch_imm_ready),
      .push_data(dispatch_cpl_imm_entry),
      .pop_valid(imm_pop_valid),
      .pop_ready(imm_pop_ready),
      .pop_data(imm_pop_data),
      .level()
  );

  // Round-robin grant over the engines and the direct path
  assign request = $bits(request)'({imm_pop_valid, engine_cmd_done_valid & {ENGINES{cmd_live}}});
  assign done_of = $bits(done_of)'(engine_cmd_done);
  assign granted_done = done_of[grant];
  assign issue_free = !issue_valid_q || issue_fire;
  assign granted_free = !granted_valid_q || issue_free;
  assign issue_load = granted_valid_q && issue_free;

  always_comb begin
    grant = last_source_q;
    for (int step = CPL_SOURCES; step >= 1; step--) begin
      logic [CPL_SOURCE_W:0] candidate;
      candidate = {1'b0, last_source_q} + (CPL_SOURCE_W + 1)'(step);
      if (candidate >= (CPL_SOURCE_W + 1)'(CPL_SOURCES)) begin
        candidate = candidate - (CPL_SOURCE_W + 1)'(CPL_SOURCES);
      end
      if (request[candidate[CPL_SOURCE_W-1:0]]) begin
        grant = candidate[CPL_SOURCE_W-1:0];
      end
    end
  end

  assign grant_valid = (|request) && granted_free;

  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      cmd_engine_done_ready[e] = grant_valid && (grant == CPL_SOURCE_W'(e));
    end
  end

  assign imm_pop_ready   = grant_valid && (grant == CPL_SOURCE_W'(IMM_SOURCE));
  assign free_push_valid = grant_valid && (grant != CPL_SOURCE_W'(IMM_SOURCE));
  assign free_push_data  = granted_done.tag;

  always_comb begin
    if (grant == CPL_SOURCE_W'(IMM_SOURCE)) begin
      granted = imm_pop_data;
    end else begin
      granted.job = (alloc_valid_q && (alloc_tag_q == granted_done.tag)) ? alloc_entry_q :
          table_entry[granted_done.tag];
      granted.status = granted_done.status;
      granted.counted = 1'b0;
    end
  end

  // The grant decision and the table read take most of the cycle, so the entry is registered
  // once more before the issue stage. That gives the semaphore unit a cycle to decode the
  // signals into per-semaphore increments, which it loads together with the issue register.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_source_q <= '0;
      granted_valid_q <= 1'b0;
      granted_q <= '0;
      issue_valid_q <= 1'b0;
      issue_q <= '0;
    end else begin
      if (grant_valid) begin
        last_source_q <= grant;
        granted_q <= granted;
      end
      if (granted_free) begin
        granted_valid_q <= grant_valid;
      end
      if (issue_load) begin
        issue_q <= granted_q;
      end
      if (issue_free) begin
        issue_valid_q <= granted_valid_q;
      end
    end
  end

  // Semaphore increments, staged with the issue register
  assign cpl_sem_load = issue_load;
  assign cpl_sem_next_signal0 = granted_q.job.signal0;
  assign cpl_sem_next_signal1 = granted_q.job.signal1;

  // Issue: signals, status and the record slot
  assign issue_fire = issue_valid_q && record_push_ready;
  assign cpl_sem_valid = issue_fire && (issue_q.status == STATUS_OK);
  assign cpl_sem_signal0 = issue_q.job.signal0;
  assign cpl_sem_signal1 = issue_q.job.signal1;
  assign issue_status = ((issue_q.status == STATUS_OK) && sem_cpl_overflow) ?
      STATUS_SEM_OVERFLOW : issue_q.status;

  // Record address
  // The queue base is only 8-byte aligned, so the slot offset is added to it. The carry out of
  // the offset's bits picks the upper base bits or their increment, which is worked out per ring
  // from the registers, so no 40-bit carry chain follows the ring select.
  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      cq_base_upper_next[r] = regs_ring_cq_base[r][AXI_ADDR_W-1:OFFSET_TOP] + 1'b1;
    end
  end

  always_comb begin
    ring_idx_t ring;
    logic [RING_PTR_W:0] offset_sum;
    ring = issue_q.job.ring;
    offset_sum = {1'b0, regs_ring_cq_base[ring][OFFSET_TOP-1:RECORD_LSB]} +
        {1'b0, issued_q[ring] & ring_mask(regs_ring_size[ring])};
    record_push_data.irq = issue_q.job.irq;
    record_push_data.req.ring = ring;
    record_push_data.req.addr = {
      offset_sum[RING_PTR_W] ? cq_base_upper_next[ring] :
          regs_ring_cq_base[ring][AXI_ADDR_W-1:OFFSET_TOP],
      offset_sum[RING_PTR_W-1:0],
      regs_ring_cq_base[ring][RECORD_LSB-1:0]
    };
    record_push_data.req.record.seq = issue_q.job.seq;
    record_push_data.req.record.reserved = '0;
    record_push_data.req.record.ring = ring;
    record_push_data.req.record.status = issue_status;
    record_push_data.req.record.index = issue_q.job.seq[RING_PTR_W-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
    end else if (issue_fire) begin
      issued_q[issue_q.job.ring] <= issued_q[issue_q.job.ring] + 1'b1;
    end
  end

  assign cpl_ring_issued = issued_q;
  assign cpl_regs_error_valid = issue_fire && !issue_q.counted && (issue_status != STATUS_OK) &&
      (issue_status != STATUS_ABORTED);
  assign cpl_regs_error_ring = issue_q.job.ring;
  assign cpl_regs_error_index = issue_q.job.seq[RING_PTR_W-1:0];
  assign cpl_regs_error_status = issue_status;

  assign records_clock_enable = !cmd_live || issue_fire || (record_pop_valid && record_pop_ready);

  czn_clock_gate u_records_clock_gate (
      .clk        (clk),
      .enable     (records_clock_enable),
      .test_enable(1'b0),
      .gated_clk  (records_clk)
  );

  czn_fifo #(
      .WIDTH($bits(record_t)),
      .DEPTH(2)
  ) u_records (
      .clk(records_clk),
      .rst_n(rst_n),
      .push_valid(issue_fire),
      .push_ready(record_push_ready),
      .push_data(record_push_data),
      .pop_valid(record_pop_valid),
      .pop_ready(record_pop_ready),
      .pop_data(record_pop_data),
      .level()
  );

  // Record writes and their responses
  assign cmd_dma_wr_req_valid = record_pop_valid && wait_push_ready;
  assign cmd_dma_wr_req = record_pop_data.req;
  assign record_pop_ready = cmd_dma_wr_req_ready && wait_push_ready;
  assign wait_push_data.ring = record_pop_data.req.ring;
  assign wait_push_data.index = record_pop_data.req.record.index;
  assign wait_push_data.irq = record_pop_data.irq;

  assign waiting_clock_enable = !cmd_live || (cmd_dma_wr_req_valid && cmd_dma_wr_req_ready) ||
      response_fire;

  czn_clock_gate u_waiting_clock_gate (
      .clk        (clk),
      .enable     (waiting_clock_enable),
      .test_enable(1'b0),
      .gated_clk  (waiting_clk)
  );

  czn_fifo #(
      .WIDTH($bits(record_wait_t)),
      .DEPTH(RECORD_OUTSTANDING)
  ) u_waiting (
      .clk(waiting_clk),
      .rst_n(rst_n),
      .push_valid(cmd_dma_wr_req_valid && cmd_dma_wr_req_ready),
      .push_ready(wait_push_ready),
      .push_data(wait_push_data),
      .pop_valid(wait_pop_valid),
      .pop_ready(response_fire),
      .pop_data(wait_pop_data),
      .level()
  );

  assign dma_cmd_wr_rsp_ready = cmd_live && wait_pop_valid;
  assign response_fire = dma_cmd_wr_rsp_valid && dma_cmd_wr_rsp_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_tail_q <= '0;
    end else if (response_fire) begin
      cq_tail_q[wait_pop_data.ring] <= cq_tail_q[wait_pop_data.ring] + 1'b1;
    end
  end

  assign cpl_ring_cq_tail = cq_tail_q;

  // The slot is consumed whatever the response, but only an OKAY record raises done
  assign cpl_regs_done_valid = response_fire && wait_pop_data.irq && !dma_cmd_wr_rsp.resp[1];
  assign cpl_regs_done_ring = wait_pop_data.ring;
  assign cpl_regs_cq_error_valid = response_fire && dma_cmd_wr_rsp.resp[1];
  assign cpl_regs_cq_error_ring = wait_pop_data.ring;
  assign cpl_regs_cq_error_index = wait_pop_data.index;
  assign cpl_regs_cq_error_status = (dma_cmd_wr_rsp.resp == AXI_RESP_DECERR) ?
      STATUS_CQ_DECERR : STATUS_CQ_SLVERR;

endmodule
