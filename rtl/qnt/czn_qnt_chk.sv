// Assertions for czn_qnt: handshakes, read credits, queue credits, tile buffers and jobs
module czn_qnt_chk
  import czn_pkg::*;
  import czn_qnt_pkg::*;
#(
    parameter int unsigned BANKS = 20,
    parameter int unsigned PAIR_SEL_W = 3
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             quant_cmd_job_ready,
    input logic                             quant_cmd_done_valid,
    input logic                             cmd_quant_done_ready,
    input job_done_t                        quant_cmd_done,
    input logic                             qnt_rd_spm_req_valid,
    input logic                             spm_qnt_rd_req_ready,
    input logic                             spm_qnt_rd_grant,
    input spm_cmd_t                         qnt_rd_spm_req,
    input logic      [    QNT_RD_WORDS-1:0] qnt_rd_spm_req_word_en,
    input logic                             spm_qnt_rd_rsp_valid,
    input logic                             qnt_row_wr_spm_req_valid,
    input logic                             spm_qnt_row_wr_req_ready,
    input logic                             spm_qnt_row_wr_grant,
    input spm_cmd_t                         qnt_row_wr_spm_req,
    input spm_word_t                        qnt_row_wr_spm_req_wdata,
    input spm_mask_t                        qnt_row_wr_spm_req_wmask,
    input logic                             qnt_col_wr_spm_req_valid,
    input logic                             spm_qnt_col_wr_req_ready,
    input logic                             spm_qnt_col_wr_grant,
    input spm_cmd_t                         qnt_col_wr_spm_req,
    input spm_word_t                        qnt_col_wr_spm_req_wdata,
    input spm_mask_t                        qnt_col_wr_spm_req_wmask,
    input logic                             qnt_busy,
    // Internal state
    input logic                             running,
    input logic      [                 1:0] jobs,
    input logic      [                 1:0] row_ends,
    input logic      [                 1:0] col_ends,
    input logic                             response_expected,
    input logic                             response_room,
    input logic      [                 3:0] outstanding,
    input logic                             tag_valid,
    input logic                             read_active,
    input logic                             tag_room_held,
    input logic                             read_tag_room,
    // Bank pairs of the walk's next read and the read after it
    input logic      [      PAIR_SEL_W-1:0] read_next_pair,
    input logic      [      PAIR_SEL_W-1:0] read_after_pair,
    // Reader state a cycle ahead, and the banks the write queues keep off
    input logic                             ahead_busy,
    input logic                             ahead_stream,
    input logic      [      PAIR_SEL_W-1:0] ahead_next_pair,
    input logic      [      PAIR_SEL_W-1:0] ahead_after_pair,
    input logic                             ahead_row_wait,
    input logic      [           BANKS-1:0] row_read_banks,
    input logic      [           BANKS-1:0] col_read_banks,
    input logic                             read_start,
    input logic                             read_load,
    input logic                             read_issue,
    input logic                             row_blocks_of_read_job,
    input logic                             pair_valid,
    input logic      [     ROW_LEVEL_W-1:0] rows_level,
    input logic      [     ROW_LEVEL_W-1:0] rows_inflight,
    input logic      [   SCALE_LEVEL_W-1:0] rows_scale_level,
    input logic      [   SCALE_LEVEL_W-1:0] rows_scale_inflight,
    input logic      [     COL_LEVEL_W-1:0] cols_level,
    input logic      [     COL_LEVEL_W-1:0] cols_inflight,
    input logic      [   SCALE_LEVEL_W-1:0] cols_scale_level,
    input logic      [   SCALE_LEVEL_W-1:0] cols_scale_inflight,
    input logic                             buffer_fill,
    input logic                             buffer_fill_full,
    input logic                             buffer_read,
    input logic                             buffer_read_full,
    // Metadata walk, low bits within a 256-byte window
    input logic                             meta_active,
    input logic      [META_WINDOW_BITS-1:0] meta_group_addr,
    input logic      [META_WINDOW_BITS-1:0] meta_tile_addr,
    input logic      [META_WINDOW_BITS-1:0] meta_stride,
    input logic                             meta_tile_odd
);

  logic settled_q;
  logic read_started_q;
  logic checks_off;

  // Reset as seen at this clock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

  // A start seen a cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_started_q <= 1'b0;
    end else begin
      read_started_q <= read_start;
    end
  end

  // Multi-cycle properties also end at the first edge after a reset, because a gated
  // clock can stop for the whole reset and Verilator tests disable iff at edges only
  assign checks_off = !rst_n || !settled_q;

  // Requests hold until granted
  property hold_request(logic valid, logic ready, logic [$bits(
spm_cmd_t
)-1:0] request);
    @(posedge clk) disable iff (checks_off) valid && !ready |=> valid && $stable(
        request
    );
  endproperty

  assert_rd_hold :
  assert property (hold_request(qnt_rd_spm_req_valid, spm_qnt_rd_req_ready, qnt_rd_spm_req));
  assert_row_hold :
  assert property (hold_request(
      qnt_row_wr_spm_req_valid, spm_qnt_row_wr_req_ready, qnt_row_wr_spm_req
  ));
  assert_col_hold :
  assert property (hold_request(
      qnt_col_wr_spm_req_valid, spm_qnt_col_wr_req_ready, qnt_col_wr_spm_req
  ));

  assert_row_data_hold :
  assert property (@(posedge clk) disable iff (checks_off)
      qnt_row_wr_spm_req_valid && !spm_qnt_row_wr_req_ready |=>
      $stable(
      qnt_row_wr_spm_req_wdata
  ) && $stable(
      qnt_row_wr_spm_req_wmask
  ));
  assert_col_data_hold :
  assert property (@(posedge clk) disable iff (checks_off)
      qnt_col_wr_spm_req_valid && !spm_qnt_col_wr_req_ready |=>
      $stable(
      qnt_col_wr_spm_req_wdata
  ) && $stable(
      qnt_col_wr_spm_req_wmask
  ));

  // Reads are aligned pairs in the element store, writes are never empty
  assert_rd_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      qnt_rd_spm_req_valid |-> !qnt_rd_spm_req.write && (qnt_rd_spm_req_word_en == '1) &&
      !qnt_rd_spm_req.addr[0]);
  assert_row_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      qnt_row_wr_spm_req_valid |-> qnt_row_wr_spm_req.write && (qnt_row_wr_spm_req_wmask != '0));
  assert_col_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      qnt_col_wr_spm_req_valid |-> qnt_col_wr_spm_req.write && (qnt_col_wr_spm_req_wmask != '0));

  // Read data arrives exactly when a read of ours is due, and always finds room
  assert_response_due :
  assert property (@(posedge clk) disable iff (!rst_n) spm_qnt_rd_rsp_valid == response_expected);
  assert_response_room :
  assert property (@(posedge clk) disable iff (!rst_n) spm_qnt_rd_rsp_valid |-> response_room);
  assert_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= 4'(RSP_DEPTH));
  // Every start loads the job registers
  assert_start_loads :
  assert property (@(posedge clk) disable iff (!rst_n) read_start |-> read_load);

  // The reader's guesses as the write queues hold them, taken here from the same state a cycle
  // ahead, and checked against the walk
  logic seen_busy_q;
  logic seen_stream_q;
  logic seen_row_wait_q;
  logic [PAIR_SEL_W-1:0] seen_next_pair_q;
  logic [PAIR_SEL_W-1:0] seen_after_pair_q;
  logic [BANKS-1:0] row_banks_expected;
  logic [BANKS-1:0] col_banks_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_busy_q <= 1'b0;
      seen_stream_q <= 1'b0;
      seen_row_wait_q <= 1'b0;
      seen_next_pair_q <= '0;
      seen_after_pair_q <= '0;
    end else begin
      seen_busy_q <= ahead_busy;
      seen_stream_q <= ahead_stream;
      seen_row_wait_q <= ahead_row_wait;
      seen_next_pair_q <= ahead_next_pair;
      seen_after_pair_q <= ahead_after_pair;
    end
  end

  // The row queue keeps off the read after next while the reader streams, and the next read
  // while it is held, unless a row waits for room in the row queue
  always_comb begin
    logic row_stream;
    logic [PAIR_SEL_W-1:0] row_pair;
    row_stream = seen_stream_q || (seen_busy_q && !seen_row_wait_q);
    row_pair   = seen_stream_q ? seen_after_pair_q : seen_next_pair_q;
    for (int bank = 0; bank < BANKS; bank++) begin
      row_banks_expected[bank] = row_stream && (bank < (BANKS - SCALE_BANKS)) &&
          ((bank >> 1) == int'(row_pair));
      col_banks_expected[bank] = seen_stream_q && (bank < (BANKS - SCALE_BANKS)) &&
          ((bank >> 1) == int'(seen_next_pair_q));
    end
  end

  assert_tag_room :
  assert property (@(posedge clk) disable iff (!rst_n) tag_room_held &&
      (seen_busy_q == read_active) && (seen_stream_q == (read_active && read_tag_room)));
  assert_next_pair :
  assert property (@(posedge clk) disable iff (!rst_n) read_active |->
      (seen_next_pair_q == read_next_pair));
  // The pair after next is a cycle late after a start
  assert_after_pair :
  assert property (@(posedge clk) disable iff (!rst_n) read_active && !read_started_q |->
      (seen_after_pair_q == read_after_pair));
  assert_read_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      (row_read_banks == row_banks_expected) && (col_read_banks == col_banks_expected));
  // That stale cycle is safe only while no row block of the reader's job is queued
  assert_after_pair_unused :
  assert property (@(posedge clk) disable iff (!rst_n) read_active && read_started_q |->
      !row_blocks_of_read_job);
  assert_tag_with_data :
  assert property (@(posedge clk) disable iff (!rst_n) pair_valid |-> tag_valid);

  // Reads at the scratchpad, counted at the port. A read enters the request register only
  // when the one there is pushed, so tags are queued in push order, and data comes exactly
  // three cycles after each grant pulse, so every response pairs with the oldest tag.
  localparam int unsigned PULSE_TO_DATA = SPM_RD_LATENCY - 1;

  logic rd_push;
  logic row_push;
  logic col_push;
  logic [7:0] rd_issues_q;
  logic [7:0] rd_pushes_q;
  logic [7:0] rd_pulses_q;
  logic [7:0] rd_responses_q;
  logic [7:0] row_ungranted_q;
  logic [7:0] col_ungranted_q;
  logic [PULSE_TO_DATA-1:0] rd_pulse_q;

  assign rd_push  = qnt_rd_spm_req_valid && spm_qnt_rd_req_ready;
  assign row_push = qnt_row_wr_spm_req_valid && spm_qnt_row_wr_req_ready;
  assign col_push = qnt_col_wr_spm_req_valid && spm_qnt_col_wr_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_issues_q <= '0;
      rd_pushes_q <= '0;
      rd_pulses_q <= '0;
      rd_responses_q <= '0;
      row_ungranted_q <= '0;
      col_ungranted_q <= '0;
      rd_pulse_q <= '0;
    end else begin
      rd_issues_q <= rd_issues_q + 8'(read_issue);
      rd_pushes_q <= rd_pushes_q + 8'(rd_push);
      rd_pulses_q <= rd_pulses_q + 8'(spm_qnt_rd_grant);
      rd_responses_q <= rd_responses_q + 8'(spm_qnt_rd_rsp_valid);
      row_ungranted_q <= row_ungranted_q + 8'(row_push) - 8'(spm_qnt_row_wr_grant);
      col_ungranted_q <= col_ungranted_q + 8'(col_push) - 8'(spm_qnt_col_wr_grant);
      rd_pulse_q <= {rd_pulse_q[PULSE_TO_DATA-2:0], spm_qnt_rd_grant};
    end
  end

  assert_rd_issue_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_issue |-> !qnt_rd_spm_req_valid || spm_qnt_rd_req_ready);
  assert_rd_push_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_issues_q - rd_pushes_q) == 8'(qnt_rd_spm_req_valid));
  assert_rd_grant_has_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      spm_qnt_rd_grant |-> (rd_pushes_q != rd_pulses_q));
  assert_rd_data_after_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      spm_qnt_rd_rsp_valid == rd_pulse_q[PULSE_TO_DATA-1]);
  // Two in the request queue and four between grant and data
  assert_rd_at_spm :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_pushes_q - rd_responses_q) <= 8'(2 + SPM_RD_LATENCY));
  assert_row_grant_has_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      spm_qnt_row_wr_grant |-> (row_ungranted_q != '0));
  assert_col_grant_has_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      spm_qnt_col_wr_grant |-> (col_ungranted_q != '0));

  // Credits: the blocks and scale words in the pipelines always have room in their queues
  assert_rows_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (8'(rows_level) + 8'(rows_inflight)) <= 8'(ROW_QUEUE_DEPTH));
  assert_cols_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (8'(cols_level) + 8'(cols_inflight)) <= 8'(COL_QUEUE_DEPTH));
  assert_rows_scale_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (8'(rows_scale_level) + 8'(rows_scale_inflight)) <= 8'(SCALE_QUEUE_DEPTH));
  assert_cols_scale_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (8'(cols_scale_level) + 8'(cols_scale_inflight)) <= 8'(SCALE_QUEUE_DEPTH));

  // A tile buffer is filled only when free and read only when full
  assert_fill_free :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_fill |-> !buffer_fill_full);
  assert_read_full :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_read |-> buffer_read_full);

  // Jobs and completion
  assert_done_hold :
  assert property (@(posedge clk) disable iff (checks_off)
      quant_cmd_done_valid && !cmd_quant_done_ready |=>
      quant_cmd_done_valid && $stable(
      quant_cmd_done
  ));
  assert_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n) quant_cmd_job_ready |-> (jobs < 2'd2));
  assert_busy :
  assert property (@(posedge clk) disable iff (!rst_n) qnt_busy == (jobs != '0));
  assert_requests_in_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      (qnt_rd_spm_req_valid || qnt_row_wr_spm_req_valid || qnt_col_wr_spm_req_valid) |-> running);
  assert_done_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      quant_cmd_done_valid && (jobs == 2'd1) |-> !qnt_rd_spm_req_valid &&
      !qnt_row_wr_spm_req_valid && !qnt_col_wr_spm_req_valid);
  // With one job left, done waits for the grant pulse of every write and the data of every read
  assert_done_after_grants :
  assert property (@(posedge clk) disable iff (!rst_n)
      quant_cmd_done_valid && (jobs == 2'd1) |-> (row_ungranted_q == '0) &&
      (col_ungranted_q == '0) && (rd_pushes_q == rd_responses_q));
  assert_job_ends :
  assert property (@(posedge clk) disable iff (!rst_n) (row_ends <= jobs) && (col_ends <= jobs));

  // Metadata windows of a pruned row job
  localparam int unsigned UNIT_BITS = $clog2(META_STRIDE_UNIT);

  assert_meta_group_window :
  assert property (@(posedge clk) disable iff (!rst_n) meta_active |->
      (meta_group_addr == '0) && (meta_stride == '0));
  // K blocks 2i and 2i + 1 of a group share one window
  assert_meta_tile_window :
  assert property (@(posedge clk) disable iff (!rst_n) meta_active |->
      (meta_tile_addr == {meta_tile_odd, UNIT_BITS'(0)}));
  assert_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        quant_cmd_job_ready,
        quant_cmd_done_valid,
        qnt_rd_spm_req_valid,
        qnt_row_wr_spm_req_valid,
        qnt_col_wr_spm_req_valid,
        qnt_busy
      }
  ));

endmodule
