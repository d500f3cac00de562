// Assertions at the DMA ports: AXI bursts, handshakes and the outstanding limit
module czn_dma_chk
  import czn_pkg::*;
#(
    parameter czn_build_e BUILD = CZN_BUILD_SMALL
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic        [  AXI_ID_W-1:0] m_axi_awid,
    input logic        [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic        [ AXI_LEN_W-1:0] m_axi_awlen,
    input logic                         m_axi_awvalid,
    input logic                         m_axi_awready,
    input logic                         m_axi_wlast,
    input logic                         m_axi_wvalid,
    input logic                         m_axi_wready,
    input logic        [  AXI_ID_W-1:0] m_axi_bid,
    input logic                         m_axi_bvalid,
    input logic                         m_axi_bready,
    input logic        [  AXI_ID_W-1:0] m_axi_arid,
    input logic        [AXI_ADDR_W-1:0] m_axi_araddr,
    input logic        [ AXI_LEN_W-1:0] m_axi_arlen,
    input logic                         m_axi_arvalid,
    input logic                         m_axi_arready,
    input logic        [  AXI_ID_W-1:0] m_axi_rid,
    input logic                         m_axi_rlast,
    input logic                         m_axi_rvalid,
    input logic                         m_axi_rready,
    input logic                         cmd_dma_rd_req_ready,
    input logic                         dma_cmd_rd_rsp_valid,
    input logic                         cmd_dma_rd_rsp_ready,
    input cmd_rd_rsp_t                  dma_cmd_rd_rsp,
    input logic                         cmd_dma_wr_req_ready,
    input logic                         dma_cmd_wr_rsp_valid,
    input logic                         cmd_dma_wr_rsp_ready,
    input cmd_wr_rsp_t                  dma_cmd_wr_rsp,
    input logic                         cmd_load_job_valid,
    input logic                         load_cmd_job_ready,
    input logic                         load_cmd_done_valid,
    input logic                         cmd_load_done_ready,
    input job_done_t                    load_cmd_done,
    input logic                         cmd_store_job_valid,
    input logic                         store_cmd_job_ready,
    input logic                         store_cmd_done_valid,
    input logic                         cmd_store_done_ready,
    input job_done_t                    store_cmd_done,
    input logic                         dma_wr_spm_req_valid,
    input logic                         spm_dma_wr_req_ready,
    input spm_cmd_t                     dma_wr_spm_req,
    input logic                         dma_rd_spm_req_valid,
    input logic                         spm_dma_rd_req_ready,
    input spm_cmd_t                     dma_rd_spm_req,
    input logic        [           1:0] dma_busy,
    input logic                         dma_pwr_outstanding
);

  localparam int unsigned BYTES = build_axi_data_w(BUILD) / 8;
  localparam int unsigned BEAT_SHIFT = $clog2(BYTES);
  localparam int unsigned COUNT_W = 6;
  localparam logic [COUNT_W-1:0] LIMIT = COUNT_W'(AXI_MAX_OUTSTANDING);
  localparam int unsigned TOTAL_W = 16;
  localparam int unsigned JOBS = 8;
  localparam int unsigned JOB_PTR_W = $clog2(JOBS);
  localparam int unsigned LEN_PTR_W = $clog2(AXI_MAX_OUTSTANDING);

  logic settled_q;
  logic checks_off;
  logic [COUNT_W-1:0] reads_job_q;
  logic [COUNT_W-1:0] reads_cmd_q;
  logic [COUNT_W-1:0] writes_job_q;
  logic [COUNT_W-1:0] writes_cmd_q;
  logic [COUNT_W-1:0] w_bursts_ahead_q;
  logic [COUNT_W-1:0] reads;
  logic [COUNT_W-1:0] writes;
  logic ar_fire;
  logic r_last_fire;
  logic aw_fire;
  logic w_last_fire;
  logic b_fire;
  logic r_matched;
  logic b_matched;
  logic w_matched;
  logic ar_in_page;
  logic aw_in_page;

  // Job bursts and the jobs they belong to
  logic ar_job_fire;
  logic r_job_last_fire;
  logic aw_job_fire;
  logic b_job_fire;
  logic load_accept;
  logic store_accept;
  logic load_done_fire;
  logic store_done_fire;
  logic [TOTAL_W-1:0] load_issued_q;
  logic [TOTAL_W-1:0] load_answered_q;
  logic [TOTAL_W-1:0] store_issued_q;
  logic [TOTAL_W-1:0] store_answered_q;
  logic [TOTAL_W-1:0] load_mark_q[JOBS];
  logic [TOTAL_W-1:0] store_mark_q[JOBS];
  logic [JOB_PTR_W:0] load_jobs_q;
  logic [JOB_PTR_W:0] store_jobs_q;
  logic [TOTAL_W-1:0] load_bound;
  logic [TOTAL_W-1:0] store_bound;
  logic load_jobs_safe;
  logic store_jobs_safe;
  logic load_reads_answered;
  logic store_writes_answered;

  // W beats of each burst
  logic [AXI_LEN_W-1:0] aw_len_q[AXI_MAX_OUTSTANDING];
  logic [LEN_PTR_W-1:0] aw_len_write_q;
  logic [LEN_PTR_W-1:0] aw_len_read_q;
  logic [AXI_LEN_W-1:0] w_beat_q;
  logic [AXI_LEN_W-1:0] w_len;
  logic w_beats_match;

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_last_fire = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_last_fire = m_axi_wvalid && m_axi_wready && m_axi_wlast;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign reads = reads_job_q + reads_cmd_q;
  assign writes = writes_job_q + writes_cmd_q;

  // Multi-cycle properties also end at the first edge after a reset, because a gated
  // clock can stop for the whole reset and Verilator tests disable iff at edges only
  assign checks_off = !rst_n || !settled_q;

  // A response must belong to a burst of its ID still waiting for one
  assign r_matched = (m_axi_rid == AXI_ID_JOB) ? (reads_job_q != '0) :
      (m_axi_rid == AXI_ID_CMD) && (reads_cmd_q != '0);
  assign b_matched = (m_axi_bid == AXI_ID_JOB) ? (writes_job_q != '0) :
      (m_axi_bid == AXI_ID_CMD) && (writes_cmd_q != '0);
  assign w_matched = (w_bursts_ahead_q != '0) || aw_fire;

  // A job is done only once every job burst issued before the next job arrived is answered.
  // Bursts issue in job order and each ID answers in order, so a burst count taken when a
  // job is accepted separates the bursts of earlier jobs from later ones.
  assign ar_job_fire = ar_fire && (m_axi_arid == AXI_ID_JOB);
  assign r_job_last_fire = r_last_fire && (m_axi_rid == AXI_ID_JOB);
  assign aw_job_fire = aw_fire && (m_axi_awid == AXI_ID_JOB);
  assign b_job_fire = b_fire && (m_axi_bid == AXI_ID_JOB);
  assign load_accept = cmd_load_job_valid && load_cmd_job_ready;
  assign store_accept = cmd_store_job_valid && store_cmd_job_ready;
  assign load_done_fire = load_cmd_done_valid && cmd_load_done_ready;
  assign store_done_fire = store_cmd_done_valid && cmd_store_done_ready;
  assign load_bound = (load_jobs_q > 1) ? load_mark_q[1] : load_issued_q;
  assign store_bound = (store_jobs_q > 1) ? store_mark_q[1] : store_issued_q;
  assign load_reads_answered = !load_cmd_done_valid ||
      ((load_issued_q - load_answered_q) <= (load_issued_q - load_bound));
  assign store_writes_answered = !store_cmd_done_valid ||
      ((store_issued_q - store_answered_q) <= (store_issued_q - store_bound));
  assign load_jobs_safe = (load_jobs_q < (JOB_PTR_W + 1)'(JOBS)) &&
      (!load_cmd_done_valid || (load_jobs_q != '0));
  assign store_jobs_safe = (store_jobs_q < (JOB_PTR_W + 1)'(JOBS)) &&
      (!store_cmd_done_valid || (store_jobs_q != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_issued_q <= '0;
      load_answered_q <= '0;
      store_issued_q <= '0;
      store_answered_q <= '0;
      load_jobs_q <= '0;
      store_jobs_q <= '0;
    end else begin
      load_issued_q <= load_issued_q + TOTAL_W'(ar_job_fire);
      load_answered_q <= load_answered_q + TOTAL_W'(r_job_last_fire);
      store_issued_q <= store_issued_q + TOTAL_W'(aw_job_fire);
      store_answered_q <= store_answered_q + TOTAL_W'(b_job_fire);
      load_jobs_q <= load_jobs_q + (JOB_PTR_W + 1)'(load_accept) -
          (JOB_PTR_W + 1)'(load_done_fire);
      store_jobs_q <= store_jobs_q + (JOB_PTR_W + 1)'(store_accept) -
          (JOB_PTR_W + 1)'(store_done_fire);
    end
  end

  // Marks of the jobs accepted and not yet done, oldest first. A burst accepted in the cycle
  // of the job belongs to an earlier job, so it counts before the mark.
  always_ff @(posedge clk) begin
    for (int i = 0; i < JOBS; i++) begin
      if (load_done_fire) begin
        if (load_accept && ((i + 1) == int'(load_jobs_q))) begin
          load_mark_q[i] <= load_issued_q + TOTAL_W'(ar_job_fire);
        end else if (i < JOBS - 1) begin
          load_mark_q[i] <= load_mark_q[i+1];
        end
      end else if (load_accept && (i == int'(load_jobs_q))) begin
        load_mark_q[i] <= load_issued_q + TOTAL_W'(ar_job_fire);
      end
      if (store_done_fire) begin
        if (store_accept && ((i + 1) == int'(store_jobs_q))) begin
          store_mark_q[i] <= store_issued_q + TOTAL_W'(aw_job_fire);
        end else if (i < JOBS - 1) begin
          store_mark_q[i] <= store_mark_q[i+1];
        end
      end else if (store_accept && (i == int'(store_jobs_q))) begin
        store_mark_q[i] <= store_issued_q + TOTAL_W'(aw_job_fire);
      end
    end
  end

  // A W burst ends on beat AWLEN + 1 of the oldest burst still owed data
  assign w_len = (w_bursts_ahead_q != '0) ? aw_len_q[aw_len_read_q] : m_axi_awlen;
  assign w_beats_match = !(m_axi_wvalid && m_axi_wready) || (((w_bursts_ahead_q != '0) ||
      aw_fire) && (m_axi_wlast == (w_beat_q == w_len)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_len_write_q <= '0;
      aw_len_read_q <= '0;
      w_beat_q <= '0;
    end else begin
      if (aw_fire) begin
        aw_len_write_q <= aw_len_write_q + 1'b1;
      end
      if (w_last_fire) begin
        aw_len_read_q <= aw_len_read_q + 1'b1;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        w_beat_q <= m_axi_wlast ? '0 : w_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      aw_len_q[aw_len_write_q] <= m_axi_awlen;
    end
  end

  // Burst end within its 4 KiB page
  assign ar_in_page = (13'(m_axi_araddr[11:BEAT_SHIFT]) + 13'(m_axi_arlen) + 13'd1) <=
      13'(4096 / BYTES);
  assign aw_in_page = (13'(m_axi_awaddr[11:BEAT_SHIFT]) + 13'(m_axi_awlen) + 13'd1) <=
      13'(4096 / BYTES);

  // Burst bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= 1'b0;
      reads_job_q <= '0;
      reads_cmd_q <= '0;
      writes_job_q <= '0;
      writes_cmd_q <= '0;
      w_bursts_ahead_q <= '0;
    end else begin
      settled_q <= 1'b1;
      reads_job_q <= reads_job_q + COUNT_W'(ar_fire && (m_axi_arid == AXI_ID_JOB)) -
          COUNT_W'(r_last_fire && (m_axi_rid == AXI_ID_JOB));
      reads_cmd_q <= reads_cmd_q + COUNT_W'(ar_fire && (m_axi_arid == AXI_ID_CMD)) -
          COUNT_W'(r_last_fire && (m_axi_rid == AXI_ID_CMD));
      writes_job_q <= writes_job_q + COUNT_W'(aw_fire && (m_axi_awid == AXI_ID_JOB)) -
          COUNT_W'(b_fire && (m_axi_bid == AXI_ID_JOB));
      writes_cmd_q <= writes_cmd_q + COUNT_W'(aw_fire && (m_axi_awid == AXI_ID_CMD)) -
          COUNT_W'(b_fire && (m_axi_bid == AXI_ID_CMD));
      w_bursts_ahead_q <= w_bursts_ahead_q + COUNT_W'(aw_fire) - COUNT_W'(w_last_fire);
    end
  end

`ifdef FORMAL
  formal_reads_limit :
  assert property (@(posedge clk) !rst_n || (reads <= LIMIT));

  formal_writes_limit :
  assert property (@(posedge clk) !rst_n || (writes <= LIMIT));

  formal_r_balanced :
  assert property (@(posedge clk) !rst_n || !r_last_fire || r_matched);

  formal_b_balanced :
  assert property (@(posedge clk) !rst_n || !b_fire || b_matched);

  formal_w_after_aw :
  assert property (@(posedge clk) !rst_n || !w_last_fire || w_matched);

  formal_w_beats_match_awlen :
  assert property (@(posedge clk) !rst_n || w_beats_match);

  formal_load_done_after_reads :
  assert property (@(posedge clk) !rst_n || load_reads_answered);

  formal_store_done_after_writes :
  assert property (@(posedge clk) !rst_n || store_writes_answered);

  formal_jobs_tracked :
  assert property (@(posedge clk) !rst_n || (load_jobs_safe && store_jobs_safe));

  formal_ar_in_page :
  assert property (@(posedge clk) !rst_n || !m_axi_arvalid ||
      ((m_axi_arlen < AXI_LEN_W'(AXI_MAX_BEATS)) && ar_in_page));

  formal_aw_in_page :
  assert property (@(posedge clk) !rst_n || !m_axi_awvalid ||
      ((m_axi_awlen < AXI_LEN_W'(AXI_MAX_BEATS)) && aw_in_page));

  formal_busy_until_done_taken :
  assert property (@(posedge clk) !rst_n || ((!load_cmd_done_valid || dma_busy[0]) &&
      (!store_cmd_done_valid || dma_busy[1])));

  formal_outstanding_until_delivered :
  assert property (@(posedge clk) !rst_n || dma_pwr_outstanding ||
      !(dma_cmd_rd_rsp_valid || dma_cmd_wr_rsp_valid));

  formal_idle_means_idle :
  assert property (@(posedge clk) !rst_n || dma_pwr_outstanding ||
      ((reads == '0) && (writes == '0)));
`else
  // Reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !settled_q |-> !(m_axi_awvalid || m_axi_wvalid ||
      m_axi_bready || m_axi_arvalid || m_axi_rready || cmd_dma_rd_req_ready ||
      dma_cmd_rd_rsp_valid || cmd_dma_wr_req_ready || dma_cmd_wr_rsp_valid ||
      load_cmd_job_ready || load_cmd_done_valid || store_cmd_job_ready ||
      store_cmd_done_valid || dma_wr_spm_req_valid || dma_rd_spm_req_valid))
  else $error("czn_dma: a valid or ready is high in reset or in the cycle it is released");

  // Outstanding bursts
  a_reads_limit :
  assert property (@(posedge clk) disable iff (!rst_n) reads <= LIMIT)
  else $error("czn_dma: %0d read bursts outstanding", reads);

  a_writes_limit :
  assert property (@(posedge clk) disable iff (!rst_n) writes <= LIMIT)
  else $error("czn_dma: %0d write bursts outstanding", writes);

  a_r_balanced :
  assert property (@(posedge clk) disable iff (!rst_n) r_last_fire |-> r_matched)
  else $error("czn_dma: last R beat of ID %0d with no read burst waiting", m_axi_rid);

  a_b_balanced :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> b_matched)
  else $error("czn_dma: B of ID %0d with no write burst waiting", m_axi_bid);

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) w_last_fire |-> w_matched)
  else $error("czn_dma: a W burst ended before its AW");

  a_w_beats_match_awlen :
  assert property (@(posedge clk) disable iff (!rst_n) w_beats_match)
  else $error("czn_dma: W beat %0d with WLAST %0b against AWLEN %0d", w_beat_q, m_axi_wlast, w_len);

  a_load_done_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n) load_reads_answered)
  else $error("czn_dma: load done with %0d of its read bursts unanswered",
              load_bound - load_answered_q);

  a_store_done_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) store_writes_answered)
  else $error("czn_dma: store done with %0d of its write bursts unanswered",
              store_bound - store_answered_q);

  a_jobs_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) load_jobs_safe && store_jobs_safe)
  else $error("czn_dma: %0d load and %0d store jobs between accept and done", load_jobs_q,
              store_jobs_q);

  a_load_busy_until_done_taken :
  assert property (@(posedge clk) disable iff (!rst_n) load_cmd_done_valid |-> dma_busy[0])
  else $error("czn_dma: a load done is pending while the load engine reports idle");

  a_store_busy_until_done_taken :
  assert property (@(posedge clk) disable iff (!rst_n) store_cmd_done_valid |-> dma_busy[1])
  else $error("czn_dma: a store done is pending while the store engine reports idle");

  a_outstanding_until_delivered :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_cmd_rd_rsp_valid || dma_cmd_wr_rsp_valid |-> dma_pwr_outstanding)
  else $error("czn_dma: a command response is pending while nothing is outstanding");

  a_idle_means_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !dma_pwr_outstanding |-> (reads == '0) && (writes == '0))
  else $error("czn_dma: outstanding flag low with %0d reads and %0d writes", reads, writes);

  // Burst shape
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> (m_axi_arlen < AXI_LEN_W'(AXI_MAX_BEATS)) && ar_in_page &&
      (m_axi_araddr[BEAT_SHIFT-1:0] == '0))
  else $error("czn_dma: read burst at %h len %0d", m_axi_araddr, m_axi_arlen);

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> (m_axi_awlen < AXI_LEN_W'(AXI_MAX_BEATS)) && aw_in_page &&
      (m_axi_awaddr[BEAT_SHIFT-1:0] == '0))
  else $error("czn_dma: write burst at %h len %0d", m_axi_awaddr, m_axi_awlen);

  // Handshakes hold until taken
  a_done_load_held :
  assert property (@(posedge clk) disable iff (checks_off)
      load_cmd_done_valid && !cmd_load_done_ready |=> load_cmd_done_valid &&
      $stable(
      load_cmd_done
  ))
  else $error("czn_dma: load done withdrawn or changed");

  a_done_store_held :
  assert property (@(posedge clk) disable iff (checks_off)
      store_cmd_done_valid && !cmd_store_done_ready |=> store_cmd_done_valid &&
      $stable(
      store_cmd_done
  ))
  else $error("czn_dma: store done withdrawn or changed");

  a_rd_rsp_held :
  assert property (@(posedge clk) disable iff (checks_off)
      dma_cmd_rd_rsp_valid && !cmd_dma_rd_rsp_ready |=> dma_cmd_rd_rsp_valid &&
      $stable(
      dma_cmd_rd_rsp
  ))
  else $error("czn_dma: descriptor response withdrawn or changed");

  a_wr_rsp_held :
  assert property (@(posedge clk) disable iff (checks_off)
      dma_cmd_wr_rsp_valid && !cmd_dma_wr_rsp_ready |=> dma_cmd_wr_rsp_valid &&
      $stable(
      dma_cmd_wr_rsp
  ))
  else $error("czn_dma: completion write response withdrawn or changed");

  a_spm_wr_held :
  assert property (@(posedge clk) disable iff (checks_off)
      dma_wr_spm_req_valid && !spm_dma_wr_req_ready |=> dma_wr_spm_req_valid &&
      $stable(
      dma_wr_spm_req
  ))
  else $error("czn_dma: scratchpad write request withdrawn or changed");

  a_spm_rd_held :
  assert property (@(posedge clk) disable iff (checks_off)
      dma_rd_spm_req_valid && !spm_dma_rd_req_ready |=> dma_rd_spm_req_valid &&
      $stable(
      dma_rd_spm_req
  ))
  else $error("czn_dma: scratchpad read request withdrawn or changed");

  a_spm_wr_is_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_wr_spm_req_valid |-> dma_wr_spm_req.write)
  else $error("czn_dma: write port request without write");

  a_spm_rd_is_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_rd_spm_req_valid |-> !dma_rd_spm_req.write)
  else $error("czn_dma: read port request with write");
`endif

endmodule
