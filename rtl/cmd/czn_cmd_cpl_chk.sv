// Completion checks: one completion a cycle, known tags, a tag offered while one is free,
// ordered responses, stable records, clock gates open for every write
module czn_cmd_cpl_chk
  import czn_pkg::*;
  import czn_cmd_pkg::*;
#(
    parameter int unsigned TAG_COUNT = TAGS
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      dispatch_cpl_alloc_valid,
    input logic                      cpl_dispatch_tag_valid,
    input job_tag_t                  cpl_dispatch_tag,
    input logic        [ENGINES-1:0] engine_cmd_done_valid,
    input logic        [ENGINES-1:0] cmd_engine_done_ready,
    input job_done_t   [ENGINES-1:0] engine_cmd_done,
    input logic                      imm_pop_valid,
    input logic                      imm_pop_ready,
    input logic                      issue_fire,
    input logic                      record_push_ready,
    input logic                      cmd_dma_wr_req_valid,
    input logic                      cmd_dma_wr_req_ready,
    input cmd_wr_req_t               cmd_dma_wr_req,
    input logic                      dma_cmd_wr_rsp_valid,
    input logic                      dma_cmd_wr_rsp_ready,
    input ring_idx_t                 wr_rsp_ring,
    input ring_idx_t                 waiting_ring,
    input logic                      cmd_live,
    input job_entry_t                dispatch_cpl_alloc_entry,
    input logic                      free_push_valid,
    input job_tag_t                  free_push_data,
    input logic                      free_pop_valid,
    input logic                      free_pop_ready,
    input job_entry_t                granted_job,
    input logic                      dispatch_cpl_imm_valid,
    input logic                      record_pop_valid,
    input logic                      record_pop_ready,
    input logic                      free_tags_clock_enable,
    input logic                      imm_clock_enable,
    input logic                      records_clock_enable,
    input logic                      waiting_clock_enable
);

  logic [CPL_SOURCES-1:0] taken;
  logic one_completion;
  logic [TAGS-1:0] in_flight_q;
  logic [TAGS-1:0] freed;
  logic done_tags_known;
  logic tag_free;
  logic tag_offered;
  logic records_safe;
  logic response_ordered;
  logic record_held_q;
  cmd_wr_req_t record_q;
  // Read only by the formal properties, which have no $stable
  /* verilator lint_off UNUSEDSIGNAL */
  logic record_stable;
  /* verilator lint_on UNUSEDSIGNAL */
  logic queues_clocked;

  assign taken = {imm_pop_valid && imm_pop_ready, engine_cmd_done_valid & cmd_engine_done_ready};
  assign one_completion = ((taken & (taken - 1'b1)) == '0);
  assign tag_free = !dispatch_cpl_alloc_valid || !in_flight_q[cpl_dispatch_tag];
  assign tag_offered = cpl_dispatch_tag_valid || (in_flight_q[TAG_COUNT-1:0] == '1);
  assign records_safe = !issue_fire || record_push_ready;
  assign response_ordered = !(dma_cmd_wr_rsp_valid && dma_cmd_wr_rsp_ready) ||
      (wr_rsp_ring == waiting_ring);
  assign record_stable = !record_held_q || (cmd_dma_wr_req_valid && (cmd_dma_wr_req == record_q));

  // A queue's clock must be open in every cycle that pushes or pops it, and in the first cycle
  // after reset
  assign queues_clocked =
      (!(!cmd_live || free_push_valid || (free_pop_valid && free_pop_ready)) ||
       free_tags_clock_enable) &&
      (!(!cmd_live || dispatch_cpl_imm_valid || (imm_pop_valid && imm_pop_ready)) ||
       imm_clock_enable) &&
      (!(!cmd_live || issue_fire || (record_pop_valid && record_pop_ready)) ||
       records_clock_enable) &&
      (!(!cmd_live || (cmd_dma_wr_req_valid && cmd_dma_wr_req_ready) ||
         (dma_cmd_wr_rsp_valid && dma_cmd_wr_rsp_ready)) || waiting_clock_enable);

  // Shadow of the tags in flight
  always_comb begin
    freed = '0;
    for (int e = 0; e < ENGINES; e++) begin
      if (engine_cmd_done_valid[e] && cmd_engine_done_ready[e]) begin
        freed[engine_cmd_done[e].tag] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        if (dispatch_cpl_alloc_valid && (cpl_dispatch_tag == JOB_TAG_W'(t))) begin
          in_flight_q[t] <= 1'b1;
        end else if (freed[t]) begin
          in_flight_q[t] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    done_tags_known = 1'b1;
    for (int e = 0; e < ENGINES; e++) begin
      if (engine_cmd_done_valid[e] && !in_flight_q[engine_cmd_done[e].tag]) begin
        done_tags_known = 1'b0;
      end
    end
  end

  // A record offered and not taken must be offered again unchanged
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_held_q <= 1'b0;
    end else begin
      record_held_q <= cmd_dma_wr_req_valid && !cmd_dma_wr_req_ready;
    end
  end

  always_ff @(posedge clk) begin
    record_q <= cmd_dma_wr_req;
  end

`ifndef FORMAL
  // Shadow table on the free-running clock
  // Every entry read for a completion must equal what its tag was last given. The proofs step
  // every flop on one clock and ignore the gates, so this check runs in simulation only.
  job_entry_t shadow_table_q[TAGS];

  always_ff @(posedge clk) begin
    if (dispatch_cpl_alloc_valid) begin
      shadow_table_q[cpl_dispatch_tag] <= dispatch_cpl_alloc_entry;
    end
  end

  table_entry_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_push_valid |-> (granted_job == shadow_table_q[free_push_data]))
  else $error("table entry of tag %0d lost a write", free_push_data);

  // Completion in the cycle after its dispatch, which reads the allocation register
  logic alloc_last_q;
  job_tag_t alloc_tag_last_q;
  logic completion_meets_alloc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_last_q <= 1'b0;
    end else begin
      alloc_last_q <= dispatch_cpl_alloc_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (dispatch_cpl_alloc_valid) begin
      alloc_tag_last_q <= cpl_dispatch_tag;
    end
  end

  always_comb begin
    completion_meets_alloc = 1'b0;
    for (int e = 0; e < ENGINES; e++) begin
      if (alloc_last_q && engine_cmd_done_valid[e] && cmd_engine_done_ready[e] &&
          (engine_cmd_done[e].tag == alloc_tag_last_q)) begin
        completion_meets_alloc = 1'b1;
      end
    end
  end

  c_completion_after_alloc :
  cover property (@(posedge clk) disable iff (!rst_n) completion_meets_alloc);

  queues_clocked_a :
  assert property (@(posedge clk) disable iff (!rst_n) queues_clocked)
  else $error("a completion queue was written with its clock gate closed");

  one_completion_a_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) one_completion)
  else $error("more than one completion taken in a cycle");

  tag_free_at_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) tag_free)
  else $error("tag %0d allocated while in flight", cpl_dispatch_tag);

  // The free list runs on its own gated clock, so its checker never sees a full list that
  // nothing pushes or pops. This check runs on the unit clock instead.
  tag_offered_while_free :
  assert property (@(posedge clk) disable iff (!rst_n) tag_offered)
  else $error("no tag offered while a tag is free");

  done_tag_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) done_tags_known)
  else $error("an engine reports a tag that is not in flight");

  record_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) records_safe)
  else $error("record queue pushed while full");

  response_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) response_ordered)
  else $error("record response for ring %0d out of order", wr_rsp_ring);

  record_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_dma_wr_req_valid && !cmd_dma_wr_req_ready |=> cmd_dma_wr_req_valid && $stable(
      cmd_dma_wr_req
  ))
  else $error("record request changed before it was taken");

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    done_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      engine_cmd_done_valid[e] && !cmd_engine_done_ready[e] |=>
        engine_cmd_done_valid[e] && $stable(
        engine_cmd_done[e]
    ))
    else $error("engine %0d done report changed before it was taken", e);
  end
`else
  formal_queues_clocked :
  assert property (@(posedge clk) !rst_n || queues_clocked);

  formal_one_completion :
  assert property (@(posedge clk) !rst_n || one_completion);

  formal_tag_free_at_alloc :
  assert property (@(posedge clk) !rst_n || tag_free);

  formal_done_tag_in_flight :
  assert property (@(posedge clk) !rst_n || done_tags_known);

  formal_record_no_overflow :
  assert property (@(posedge clk) !rst_n || records_safe);

  formal_response_in_order :
  assert property (@(posedge clk) !rst_n || response_ordered);

  formal_record_stable :
  assert property (@(posedge clk) !rst_n || record_stable);
`endif

endmodule
