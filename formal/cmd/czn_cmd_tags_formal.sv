// Formal harness of job tag allocation and release in the completion unit
module czn_cmd_tags_formal
  import czn_pkg::*;
  import czn_cmd_pkg::*;
#(
    parameter int unsigned TAG_COUNT = 4
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          dispatch_cpl_alloc_valid,
    input job_entry_t                    dispatch_cpl_alloc_entry,
    input logic       [ENGINES-1:0]      alloc_engine,
    input logic                          dispatch_cpl_imm_valid,
    input cpl_entry_t                    dispatch_cpl_imm_entry,
    input logic       [ENGINES-1:0]      engine_cmd_done_valid,
    input job_done_t  [ENGINES-1:0]      engine_cmd_done,
    input logic                          sem_cpl_overflow,
    input ring_size_t [  RINGS-1:0]      regs_ring_size,
    input logic                          cmd_dma_wr_req_ready,
    input logic                          dma_cmd_wr_rsp_valid,
    input cmd_wr_rsp_t                   dma_cmd_wr_rsp
);

  localparam int unsigned FREE_PTR_W = $clog2(TAG_COUNT);

  logic cmd_live_q;
  logic started_q;
  logic cpl_dispatch_tag_valid;
  job_tag_t cpl_dispatch_tag;
  logic [ENGINES-1:0] cmd_engine_done_ready;
  logic [ENGINES-1:0][TAG_COUNT-1:0] held_tags_q;
  logic [ENGINES-1:0] done_held_q;
  job_done_t [ENGINES-1:0] done_q;

  /* verilator lint_off UNUSEDSIGNAL */
  logic cpl_dispatch_imm_ready;
  logic cpl_sem_load;
  sem_op_t cpl_sem_next_signal0;
  sem_op_t cpl_sem_next_signal1;
  logic cpl_sem_valid;
  sem_op_t cpl_sem_signal0;
  sem_op_t cpl_sem_signal1;
  ring_ptr_t [RINGS-1:0] cpl_ring_issued;
  ring_ptr_t [RINGS-1:0] cpl_ring_cq_tail;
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
  logic cmd_dma_wr_req_valid;
  cmd_wr_req_t cmd_dma_wr_req;
  logic dma_cmd_wr_rsp_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_live_q <= 1'b0;
    end else begin
      cmd_live_q <= 1'b1;
    end
  end

  czn_cmd_cpl #(
      .TAG_COUNT(TAG_COUNT)
  ) u_cpl (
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
  // A dispatched job goes straight to the engine named by alloc_engine. Each engine reports only
  // a tag it holds and holds a report until it is taken.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_tags_q <= '0;
      done_held_q <= '0;
    end else begin
      for (int e = 0; e < ENGINES; e++) begin
        for (int t = 0; t < TAG_COUNT; t++) begin
          if (dispatch_cpl_alloc_valid && alloc_engine[e] && (cpl_dispatch_tag == JOB_TAG_W'(t))) begin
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

  // Assumptions
  // Dispatch allocates only while a tag is offered, and hands the job to exactly one engine.
  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (dispatch_cpl_alloc_valid) begin
      assume (cpl_dispatch_tag_valid && (alloc_engine != '0) &&
              ((alloc_engine & (alloc_engine - 1'b1)) == '0));
    end
    for (int e = 0; e < ENGINES; e++) begin
      if (rst_n && engine_cmd_done_valid[e]) begin
        assume ((engine_cmd_done[e].tag < JOB_TAG_W'(TAG_COUNT)) &&
                held_tags_q[e][FREE_PTR_W'(engine_cmd_done[e].tag)]);
      end
      if (rst_n && done_held_q[e]) begin
        assume (engine_cmd_done_valid[e] && (engine_cmd_done[e] == done_q[e]));
      end
    end
  end

  // Induction lemmas
  // Each free tag remembers where it was written in the free list, so that distinct entries
  // follow from two linear lemmas rather than a pairwise compare.
  logic [TAGS-1:0] in_flight;
  logic [TAG_COUNT-1:0] free_tags_q;
  logic [FREE_PTR_W-1:0] free_where_q[TAG_COUNT];
  logic [TAG_COUNT-1:0] held_any;
  logic free_list_consistent;
  logic tags_partitioned;
  logic held_tags_distinct;

  assign in_flight = u_cpl.u_cpl_chk.in_flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_tags_q <= '0;
    end else begin
      if (u_cpl.free_pop_ready && u_cpl.free_pop_valid) begin
        free_tags_q[FREE_PTR_W'(u_cpl.free_pop_data)] <= 1'b0;
      end
      if (u_cpl.free_push_valid && u_cpl.u_free_tags.push_ready) begin
        free_tags_q[FREE_PTR_W'(u_cpl.free_push_data)] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (u_cpl.free_push_valid && u_cpl.u_free_tags.push_ready) begin
      free_where_q[FREE_PTR_W'(u_cpl.free_push_data)] <= u_cpl.u_free_tags.write_ptr_q;
    end
  end

  always_comb begin
    logic [FREE_PTR_W-1:0] free_read;
    logic [JOB_TAG_W:0] free_level;
    logic [JOB_TAG_W:0] free_count;
    free_read = u_cpl.u_free_tags.read_ptr_q;
    free_level = u_cpl.u_free_tags.level;
    free_list_consistent = (free_level <= TAG_COUNT) &&
        (u_cpl.u_free_tags.write_ptr_q == FREE_PTR_W'(free_read + free_level)) &&
        (u_cpl.u_free_tags.accept_q == cmd_live_q);
    free_count = '0;
    for (int t = 0; t < TAG_COUNT; t++) begin
      free_count = free_count + free_tags_q[t];
      if (free_tags_q[t] && !((u_cpl.u_free_tags.storage_q[free_where_q[t]] == JOB_TAG_W'(t)) &&
                              ((JOB_TAG_W + 1)'(FREE_PTR_W'(free_where_q[t] - free_read)) <
                               free_level))) begin
        free_list_consistent = 1'b0;
      end
    end
    if (free_count != free_level) free_list_consistent = 1'b0;
    for (int i = 0; i < TAG_COUNT; i++) begin
      job_tag_t entry;
      entry = u_cpl.u_free_tags.storage_q[i];
      if (((JOB_TAG_W + 1)'(FREE_PTR_W'(FREE_PTR_W'(i) - free_read)) < free_level) &&
          !((entry < JOB_TAG_W'(TAG_COUNT)) && free_tags_q[FREE_PTR_W'(entry)] &&
            (free_where_q[FREE_PTR_W'(entry)] == FREE_PTR_W'(i)))) begin
        free_list_consistent = 1'b0;
      end
    end
  end

  // Every tag is exactly one of fresh, free or in flight, and tags past the count stay unused
  always_comb begin
    tags_partitioned = (u_cpl.fresh_tags_q <= TAG_COUNT) && (u_cpl.last_source_q < CPL_SOURCES);
    for (int t = 0; t < TAG_COUNT; t++) begin
      logic fresh;
      fresh = (JOB_TAG_W + 1)'(t) >= u_cpl.fresh_tags_q;
      if ((int'(fresh) + int'(free_tags_q[t]) + int'(in_flight[t])) != 1) begin
        tags_partitioned = 1'b0;
      end
    end
    if ((in_flight >> TAG_COUNT) != '0) begin
      tags_partitioned = 1'b0;
    end
  end

  // The tags in flight are exactly those the engines hold, each by one engine
  always_comb begin
    held_tags_distinct = 1'b1;
    held_any = '0;
    for (int e = 0; e < ENGINES; e++) begin
      held_any = held_any | held_tags_q[e];
      for (int f = e + 1; f < ENGINES; f++) begin
        if ((held_tags_q[e] & held_tags_q[f]) != '0) held_tags_distinct = 1'b0;
      end
    end
    if (TAGS'(held_any) != in_flight) held_tags_distinct = 1'b0;
  end

  // Reachability of a tag taken from the free list and completed a second time
  logic [JOB_TAG_W+1:0] completions_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      completions_q <= '0;
    end else if ((engine_cmd_done_valid & cmd_engine_done_ready) != '0) begin
      completions_q <= completions_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      tag_completed_twice :
      cover (completions_q > (JOB_TAG_W + 2)'(TAG_COUNT));
    end
  end

  always_comb begin
    if (rst_n) begin
      lemma_free_list :
      assert (free_list_consistent);
      lemma_tags_partitioned :
      assert (tags_partitioned);
      lemma_held_tags :
      assert (held_tags_distinct);
      tag_offered_while_free :
      assert (cpl_dispatch_tag_valid || (in_flight[TAG_COUNT-1:0] == '1));
    end
  end

endmodule
