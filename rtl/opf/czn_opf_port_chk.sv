// Assertions for one scratchpad read port of czn_opf (A, B or scales)
module czn_opf_port_chk #(
    parameter int unsigned URGENT_CYCLES = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic               req_valid,
    input logic               req_ready,
    input czn_pkg::spm_cmd_t  req,
    input logic               grant,
    input logic               rsp_valid,
    input logic               urgent,
    input logic               fact_push,
    input logic               fact_push_ready,
    input logic               fact_pop_valid,
    input czn_opf_pkg::fact_t push_meta,
    input logic               push_buffer,
    input logic               response_used,
    input czn_opf_pkg::fact_t response_meta,
    input logic               response_buffer,
    input logic               issue_running,
    input logic               issue_buffer,
    input logic               issue_fire,
    input logic               issue_chunk_end,
    input int unsigned        issues_left
);
  import czn_pkg::*;

  // Pushed requests at the scratchpad: the spm queue holds two and the grant-to-data pipeline
  // four, and the checker keeps two more to see an overflow
  localparam int unsigned SHADOW = 8;
  localparam int unsigned QUEUE_CYCLES = czn_opf_pkg::SPM_QUEUE_MIN + 1;

  czn_opf_pkg::fact_t                      shadow_meta_q   [SHADOW];
  logic               [        SHADOW-1:0] shadow_buffer_q;
  int unsigned                             pushes_q;
  int unsigned                             grants_q;
  int unsigned                             responses_q;
  int unsigned                             old_pushes_q;
  logic               [  QUEUE_CYCLES-1:0] push_age_q;
  logic               [SPM_RD_LATENCY-2:0] grant_age_q;
  logic                                    out_of_reset_q;
  logic                                    checks_off;
  logic                                    ungranted;
  logic                                    oldest_buffer;
  logic                                    want_urgent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushes_q <= 0;
      grants_q <= 0;
      responses_q <= 0;
      old_pushes_q <= 0;
      push_age_q <= '0;
      grant_age_q <= '0;
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
      push_age_q <= {push_age_q[QUEUE_CYCLES-2:0], req_valid && req_ready};
      grant_age_q <= {grant_age_q[SPM_RD_LATENCY-3:0], grant};
      old_pushes_q <= old_pushes_q + int'(push_age_q[QUEUE_CYCLES-1]);
      if (req_valid && req_ready) begin
        pushes_q <= pushes_q + 1;
        shadow_meta_q[pushes_q%SHADOW] <= push_meta;
        shadow_buffer_q[pushes_q%SHADOW] <= push_buffer;
      end
      if (grant) begin
        grants_q <= grants_q + 1;
      end
      if (rsp_valid) begin
        responses_q <= responses_q + 1;
      end
    end
  end

  assign checks_off = !rst_n || !out_of_reset_q;

  // Oldest request not yet granted, as the scratchpad sees it once the grant pulse is in
  assign ungranted = pushes_q != grants_q;
  assign oldest_buffer = shadow_buffer_q[grants_q%SHADOW];
  assign want_urgent = ungranted && oldest_buffer == (issue_running ? !issue_buffer : issue_buffer)
      && (!issue_running || issues_left < URGENT_CYCLES);

  // The request register holds its offer until the queue takes it
  a_request_held :
  assert property (@(posedge clk) disable iff (checks_off)
      req_valid && !req_ready |=> req_valid && $stable(
      req
  ));

  // Reads only, elements on A and B and scales on S
  a_read_only :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !req.write);

  // The facts FIFO takes exactly the pushes, never while full, and is never popped empty
  a_push_recorded :
  assert property (@(posedge clk) disable iff (!rst_n) fact_push == (req_valid && req_ready));

  a_fact_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) fact_push |-> fact_push_ready);

  a_fact_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> fact_pop_valid);

  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pushes_q - responses_q <= SHADOW - 2);

  // A grant pulse belongs to a request pushed at least QUEUE_CYCLES cycles before
  a_grant_after_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant |-> grants_q < old_pushes_q + int'(push_age_q[QUEUE_CYCLES-1]));

  // Read data follows its grant pulse after SPM_RD_LATENCY - 1 cycles and is always taken
  a_response_timing :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid == grant_age_q[SPM_RD_LATENCY-2]);

  a_response_used :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid == response_used);

  // Responses carry the facts of the outstanding requests in push order
  a_response_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      response_used |-> responses_q < grants_q && response_meta == shadow_meta_q[responses_q%SHADOW]);

  // Staging release: no response lands in a buffer that the issue stage still reads after this
  // cycle. RELEASE_AHEAD rests on the request path of at least REFILL_MIN cycles, so a shorter
  // path in the scratchpad or in the fetch stages fails here.
  a_release_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      response_used && response_buffer == issue_buffer && (issue_running || issue_fire)
      |-> issue_fire && issue_chunk_end);

  // Urgency is the registered level of its definition
  // Two implications, because a gated clock can have no edge in reset and $past would
  // then reach back before it
  a_urgency_rises :
  assert property (@(posedge clk) disable iff (checks_off) want_urgent |=> urgent);

  a_urgency_falls :
  assert property (@(posedge clk) disable iff (checks_off) !want_urgent |=> !urgent);

  a_urgency_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !out_of_reset_q |-> !urgent);

endmodule
