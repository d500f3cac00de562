// Store engine: scratchpad to DRAM
//
// The scratchpad walk reads source rows, and the DRAM walk cuts the
// destination rows into write bursts. The data path realigns, packs or
// transposes between them, and the beat router attaches each beat to its
// burst. Once a job's slot has failed, its remaining bursts are synthetic and
// their beats are dropped here instead of going out on W.
module czn_dma_store
  import czn_pkg::*;
  import czn_dma_pkg::*;
#(
    parameter czn_build_e BUILD = CZN_BUILD_SMALL
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         job_valid,
    output logic                                         job_ready,
    input  job_t                                         job,
    output logic                                         done_valid,
    input  logic                                         done_ready,
    output job_done_t                                    done,
    output logic                                         aw_valid,
    input  logic                                         aw_ready,
    output logic      [                  DMA_ADDR_W-1:0] aw_addr,
    output logic      [                   AXI_LEN_W-1:0] aw_len,
    output logic                                         w_valid,
    input  logic                                         w_ready,
    output logic      [     build_axi_data_w(BUILD)-1:0] w_data,
    output logic      [   build_axi_data_w(BUILD)/8-1:0] w_strb,
    output logic                                         w_last,
    input  logic                                         b_valid,
    output logic                                         b_ready,
    input  axi_resp_e                                    b_resp,
    output logic                                         dma_rd_spm_req_valid,
    input  logic                                         spm_dma_rd_req_ready,
    output spm_cmd_t                                     dma_rd_spm_req,
    output logic      [build_wide_port_words(BUILD)-1:0] dma_rd_spm_req_word_en,
    input  logic                                         spm_dma_rd_rsp_valid,
    input  spm_word_t [build_wide_port_words(BUILD)-1:0] spm_dma_rd_rsp_rdata,
    output logic                                         busy
);

  localparam int unsigned DATA_W = build_axi_data_w(BUILD);
  localparam int unsigned BYTES = DATA_W / 8;
  localparam int unsigned WORDS = build_wide_port_words(BUILD);
  localparam int unsigned SLOTS = 1 << DMA_SLOT_W;
  localparam int unsigned JOB_DEPTH = 2;
  localparam int unsigned BURST_DEPTH = 16;
  localparam int unsigned SRC_ROW_DEPTH = 8;
  localparam int unsigned PENDING_W = 6;

  typedef struct packed {
    job_tag_t              tag;
    logic                  invalid;
    logic [DMA_SLOT_W-1:0] slot;
  } pending_t;

  // Job intake
  logic alive_q;
  logic job_valid_q;
  job_t job_q;
  logic job_invalid;
  dma_walk_t src_walk;
  dma_walk_t dst_walk;
  dma_xform_t xform;
  logic dispatch;
  logic dispatch_ready;
  logic [DMA_SLOT_W-1:0] next_slot_q;

  logic src_job_push_ready;
  logic src_job_valid;
  logic src_job_ready;
  dma_walk_t src_job;
  logic [DMA_SLOT_W-1:0] src_job_slot;
  logic dst_job_push_ready;
  logic dst_job_valid;
  logic dst_job_ready;
  dma_walk_t dst_job;
  logic [DMA_SLOT_W-1:0] dst_job_slot;
  logic pack_push_ready;
  logic pack_valid;
  logic pack_ready;
  dma_xform_t pack_xform;
  logic xpose_push_ready;
  logic xpose_valid;
  logic xpose_ready;
  dma_xform_t xpose_xform;
  logic pending_push_ready;
  logic pending_valid;
  logic pending_ready;
  pending_t pending;
  pending_t pending_push;

  // Slot state
  axi_resp_e error_q[SLOTS];
  logic [SLOTS-1:0] sent_q;
  logic [PENDING_W-1:0] outstanding_q[SLOTS];
  logic [SLOTS-1:0] slot_failed;

  // Source side
  logic src_row_valid;
  logic src_row_ready;
  dma_row_t src_row;
  logic src_fwd_valid;
  logic src_fwd_ready;
  dma_row_t src_fwd;
  logic in_head_valid;
  logic in_head_ready;
  dma_queued_row_t in_head;
  dma_queued_row_t in_row_queued;
  logic in_row_valid;
  logic in_row_ready;
  dma_row_t in_row;
  logic read_valid;
  logic read_ready;
  logic [DATA_W-1:0] read_data;
  logic aligned_valid;
  logic aligned_ready;
  logic [DATA_W-1:0] aligned_data;
  dma_chunk_tag_t aligned_tag;
  logic packed_valid;
  logic packed_ready;
  logic [DATA_W-1:0] packed_data;
  dma_chunk_tag_t packed_tag;
  logic xposed_valid;
  logic xposed_ready;
  logic [DATA_W-1:0] xposed_data;
  dma_chunk_tag_t xposed_tag;

  // DRAM side
  logic dst_row_valid;
  logic dst_row_ready;
  dma_row_t dst_row;
  logic dst_fwd_valid;
  logic dst_fwd_ready;
  dma_row_t dst_fwd;
  logic out_row_valid;
  logic out_row_ready;
  dma_row_t out_row;
  dma_queued_row_t out_row_queued;
  logic info_push_valid;
  logic info_push_ready;
  dma_burst_t info_push;
  logic info_valid;
  logic info_ready;
  dma_burst_t info;
  logic bslot_valid;
  logic bslot_ready;
  logic [DMA_SLOT_W-1:0] bslot;
  logic bslot_push_ready;
  logic aw_fire;
  logic word_valid;
  logic word_ready;
  logic [DMA_ADDR_W-1:0] word_addr;
  logic [DATA_W-1:0] word_data;
  logic [BYTES-1:0] word_mask;
  logic word_job_last;
  logic word_poison;
  logic [DMA_SLOT_W-1:0] word_slot;
  logic unused_word;
  logic [AXI_LEN_W-1:0] beat_count_q;
  logic beat_last;
  logic beat_take;
  logic b_fire;
  logic request_valid;
  logic request_ready;
  logic [DMA_ADDR_W-1:0] request_addr;
  dma_burst_t request;
  logic request_leave;
  logic info_queue_valid;
  logic [DMA_SLOT_W-1:0] aw_slot;

  // Intake register and decode
  // alive_q keeps job_ready low in reset and in the cycle reset is released
  assign job_ready = alive_q && (!job_valid_q || dispatch);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
      job_valid_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
      if (job_ready) begin
        job_valid_q <= job_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_valid && job_ready) begin
      job_q <= job;
    end
  end

  czn_dma_decode #(
      .BYTES(BYTES),
      .STORE(1'b1)
  ) u_decode (
      .body    (dma_body_t'(job_q.desc.body)),
      .invalid (job_invalid),
      .src_walk(src_walk),
      .dst_walk(dst_walk),
      .xform   (xform)
  );

  assign dispatch_ready = pending_push_ready && (job_invalid ||
      (src_job_push_ready && dst_job_push_ready && pack_push_ready && xpose_push_ready));
  assign dispatch = job_valid_q && dispatch_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_slot_q <= '0;
    end else if (dispatch && !job_invalid) begin
      next_slot_q <= next_slot_q + 1'b1;
    end
  end

  // Per-job queues
  assign pending_push.tag = job_q.tag;
  assign pending_push.invalid = job_invalid;
  assign pending_push.slot = next_slot_q;

  czn_fifo #(
      .WIDTH($bits(dma_walk_t) + DMA_SLOT_W),
      .DEPTH(JOB_DEPTH)
  ) u_src_job_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(dispatch && !job_invalid),
      .push_ready(src_job_push_ready),
      .push_data ({src_walk, next_slot_q}),
      .pop_valid (src_job_valid),
      .pop_ready (src_job_ready),
      .pop_data  ({src_job, src_job_slot}),
      .level     ()
  );

  czn_fifo #(
      .WIDTH($bits(dma_walk_t) + DMA_SLOT_W),
      .DEPTH(JOB_DEPTH)
  ) u_dst_job_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(dispatch && !job_invalid),
      .push_ready(dst_job_push_ready),
      .push_data ({dst_walk, next_slot_q}),
      .pop_valid (dst_job_valid),
      .pop_ready (dst_job_ready),
      .pop_data  ({dst_job, dst_job_slot}),
      .level     ()
  );

  // The packer and the transposer take their settings from flops, because each decodes
  // them into a wide select in the cycle they are used. A skid holds two jobs like the
  // other job queues and adds no latency.
  czn_skid #(
      .WIDTH($bits(dma_xform_t))
  ) u_pack_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dispatch && !job_invalid),
      .in_ready (pack_push_ready),
      .in_data  (xform),
      .out_valid(pack_valid),
      .out_ready(pack_ready),
      .out_data (pack_xform)
  );

  czn_skid #(
      .WIDTH($bits(dma_xform_t))
  ) u_xpose_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dispatch && !job_invalid),
      .in_ready (xpose_push_ready),
      .in_data  (xform),
      .out_valid(xpose_valid),
      .out_ready(xpose_ready),
      .out_data (xpose_xform)
  );

  czn_fifo #(
      .WIDTH($bits(pending_t)),
      .DEPTH(JOB_DEPTH)
  ) u_pending_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(dispatch),
      .push_ready(pending_push_ready),
      .push_data (pending_push),
      .pop_valid (pending_valid),
      .pop_ready (pending_ready),
      .pop_data  (pending),
      .level     ()
  );

  // Scratchpad reads
  czn_dma_walk #(
      .BYTES(BYTES)
  ) u_src_walk (
      .clk      (clk),
      .rst_n    (rst_n),
      .job_valid(src_job_valid),
      .job_ready(src_job_ready),
      .job      (src_job),
      .job_slot (src_job_slot),
      .row_valid(src_row_valid),
      .row_ready(src_row_ready),
      .row      (src_row)
  );

  czn_dma_spm_rd #(
      .WORDS(WORDS)
  ) u_spm_rd (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .slot_failed           (slot_failed),
      .row_in_valid          (src_row_valid),
      .row_in_ready          (src_row_ready),
      .row_in                (src_row),
      .row_out_valid         (src_fwd_valid),
      .row_out_ready         (src_fwd_ready),
      .row_out               (src_fwd),
      .dma_rd_spm_req_valid  (dma_rd_spm_req_valid),
      .spm_dma_rd_req_ready  (spm_dma_rd_req_ready),
      .dma_rd_spm_req        (dma_rd_spm_req),
      .dma_rd_spm_req_word_en(dma_rd_spm_req_word_en),
      .spm_dma_rd_rsp_valid  (spm_dma_rd_rsp_valid),
      .spm_dma_rd_rsp_rdata  (spm_dma_rd_rsp_rdata),
      .word_valid            (read_valid),
      .word_ready            (read_ready),
      .word_data             (read_data)
  );

  czn_fifo #(
      .WIDTH($bits(dma_queued_row_t)),
      .DEPTH(SRC_ROW_DEPTH)
  ) u_src_row_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(src_fwd_valid),
      .push_ready(src_fwd_ready),
      .push_data (row_queued(src_fwd)),
      .pop_valid (in_head_valid),
      .pop_ready (in_head_ready),
      .pop_data  (in_head),
      .level     ()
  );

  // Registered row head, so the realigner's shift amount comes from a flop
  czn_skid #(
      .WIDTH($bits(dma_queued_row_t))
  ) u_in_row_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_head_valid),
      .in_ready (in_head_ready),
      .in_data  (in_head),
      .out_valid(in_row_valid),
      .out_ready(in_row_ready),
      .out_data (in_row_queued)
  );

  assign in_row = row_dequeued(in_row_queued);

  // Data path
  czn_dma_align_in #(
      .BYTES(BYTES)
  ) u_align_in (
      .clk        (clk),
      .rst_n      (rst_n),
      .row_valid  (in_row_valid),
      .row_ready  (in_row_ready),
      .row        (in_row),
      .word_valid (read_valid),
      .word_ready (read_ready),
      .word_data  (read_data),
      .word_poison(1'b0),
      .chunk_valid(aligned_valid),
      .chunk_ready(aligned_ready),
      .chunk_data (aligned_data),
      .chunk_tag  (aligned_tag)
  );

  czn_dma_pack #(
      .BYTES(BYTES)
  ) u_pack (
      .clk        (clk),
      .rst_n      (rst_n),
      .xform_valid(pack_valid),
      .xform_ready(pack_ready),
      .xform      (pack_xform),
      .in_valid   (aligned_valid),
      .in_ready   (aligned_ready),
      .in_data    (aligned_data),
      .in_tag     (aligned_tag),
      .out_valid  (packed_valid),
      .out_ready  (packed_ready),
      .out_data   (packed_data),
      .out_tag    (packed_tag)
  );

  // The transposer's ready follows its settings and the packer turns its own ready into
  // the select of every buffer bit, so a ready slice between them gives the packer a
  // ready from flops. Valid and data pass through it with no added latency.
  logic xpose_in_valid;
  logic xpose_in_ready;
  logic [DATA_W-1:0] xpose_in_data;
  dma_chunk_tag_t xpose_in_tag;

  czn_ready_slice #(
      .WIDTH(DATA_W + $bits(dma_chunk_tag_t))
  ) u_packed_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (packed_valid),
      .in_ready (packed_ready),
      .in_data  ({packed_data, packed_tag}),
      .out_valid(xpose_in_valid),
      .out_ready(xpose_in_ready),
      .out_data ({xpose_in_data, xpose_in_tag})
  );

  czn_dma_xpose #(
      .BYTES(BYTES),
      .STORE(1'b1)
  ) u_xpose (
      .clk        (clk),
      .rst_n      (rst_n),
      .xform_valid(xpose_valid),
      .xform_ready(xpose_ready),
      .xform      (xpose_xform),
      .in_valid   (xpose_in_valid),
      .in_ready   (xpose_in_ready),
      .in_data    (xpose_in_data),
      .in_tag     (xpose_in_tag),
      .out_valid  (xposed_valid),
      .out_ready  (xposed_ready),
      .out_data   (xposed_data),
      .out_tag    (xposed_tag)
  );

  // DRAM walk and write bursts
  czn_dma_walk #(
      .BYTES(BYTES)
  ) u_dst_walk (
      .clk      (clk),
      .rst_n    (rst_n),
      .job_valid(dst_job_valid),
      .job_ready(dst_job_ready),
      .job      (dst_job),
      .job_slot (dst_job_slot),
      .row_valid(dst_row_valid),
      .row_ready(dst_row_ready),
      .row      (dst_row)
  );

  // Failed flags now and after this edge
  axi_resp_e error_next[SLOTS];
  logic [SLOTS-1:0] slot_failed_next;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      error_next[slot] = error_q[slot];
      if (dispatch && !job_invalid && (next_slot_q == DMA_SLOT_W'(slot))) begin
        error_next[slot] = AXI_RESP_OKAY;
      end else if (b_fire && (bslot == DMA_SLOT_W'(slot)) &&
                   (error_q[slot] == AXI_RESP_OKAY) &&
                   ((b_resp == AXI_RESP_SLVERR) || (b_resp == AXI_RESP_DECERR))) begin
        error_next[slot] = b_resp;
      end
      slot_failed[slot] = (error_q[slot] != AXI_RESP_OKAY);
      slot_failed_next[slot] = (error_next[slot] != AXI_RESP_OKAY);
    end
  end

  czn_dma_burst #(
      .BYTES(BYTES)
  ) u_burst (
      .clk             (clk),
      .rst_n           (rst_n),
      .slot_failed     (slot_failed),
      .slot_failed_next(slot_failed_next),
      .row_in_valid    (dst_row_valid),
      .row_in_ready    (dst_row_ready),
      .row_in          (dst_row),
      .row_out_valid   (dst_fwd_valid),
      .row_out_ready   (dst_fwd_ready),
      .row_out         (dst_fwd),
      .request_valid   (request_valid),
      .request_ready   (request_ready),
      .request_addr    (request_addr),
      .request         (request)
  );

  // Burst requests
  // A real request leaves on AW, with room to track its B, and a synthetic one goes
  // straight to the beat router. Its burst entry is pushed as it leaves, so a request
  // that turned synthetic while it waited for AW never sends W beats.
  assign aw_valid = request_valid && !request.synthetic && bslot_push_ready && info_push_ready;
  assign aw_addr = request_addr;
  assign aw_len = request.len;
  assign aw_slot = request.slot;
  assign aw_fire = aw_valid && aw_ready;
  assign request_leave = request.synthetic || (aw_ready && bslot_push_ready);
  assign request_ready = info_push_ready && request_leave;
  assign info_push_valid = request_valid && request_leave;
  assign info_push = request;

  // Registered ready in front of the burst queue, so its fill level does not reach the
  // AW arbitration
  logic info_queue_ready;
  dma_burst_t info_queue;

  czn_skid #(
      .WIDTH($bits(dma_burst_t))
  ) u_info_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (info_push_valid),
      .in_ready (info_push_ready),
      .in_data  (info_push),
      .out_valid(info_queue_valid),
      .out_ready(info_queue_ready),
      .out_data (info_queue)
  );

  czn_fifo #(
      .WIDTH($bits(dma_burst_t)),
      .DEPTH(BURST_DEPTH)
  ) u_burst_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(info_queue_valid),
      .push_ready(info_queue_ready),
      .push_data (info_queue),
      .pop_valid (info_valid),
      .pop_ready (info_ready),
      .pop_data  (info),
      .level     ()
  );

  logic out_head_valid;
  logic out_head_ready;
  dma_queued_row_t out_head;

  czn_fifo #(
      .WIDTH($bits(dma_queued_row_t)),
      .DEPTH(BURST_DEPTH)
  ) u_dst_row_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(dst_fwd_valid),
      .push_ready(dst_fwd_ready),
      .push_data (row_queued(dst_fwd)),
      .pop_valid (out_head_valid),
      .pop_ready (out_head_ready),
      .pop_data  (out_head),
      .level     ()
  );

  // Registered row head, so the realigner's masks come from a flop
  czn_skid #(
      .WIDTH($bits(dma_queued_row_t))
  ) u_out_row_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_head_valid),
      .in_ready (out_head_ready),
      .in_data  (out_head),
      .out_valid(out_row_valid),
      .out_ready(out_row_ready),
      .out_data (out_row_queued)
  );

  czn_fifo #(
      .WIDTH(DMA_SLOT_W),
      .DEPTH(AXI_MAX_OUTSTANDING)
  ) u_bslot_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_fire),
      .push_ready(bslot_push_ready),
      .push_data (aw_slot),
      .pop_valid (bslot_valid),
      .pop_ready (bslot_ready),
      .pop_data  (bslot),
      .level     ()
  );

  assign out_row = row_dequeued(out_row_queued);

  czn_dma_align_out #(
      .BYTES(BYTES)
  ) u_align_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .row_valid    (out_row_valid),
      .row_ready    (out_row_ready),
      .row          (out_row),
      .chunk_valid  (xposed_valid),
      .chunk_ready  (xposed_ready),
      .chunk_data   (xposed_data),
      .chunk_tag    (xposed_tag),
      .word_valid   (word_valid),
      .word_ready   (word_ready),
      .word_addr    (word_addr),
      .word_data    (word_data),
      .word_mask    (word_mask),
      .word_job_last(word_job_last),
      .word_poison  (word_poison),
      .word_slot    (word_slot)
  );

  // Beat router
  // Beats carry their address and slot in burst order, so only the data is used here
  assign unused_word = ^{word_addr, word_poison, word_slot};
  assign beat_last = (beat_count_q == info.len);
  assign w_valid = info_valid && !info.synthetic && word_valid;
  assign w_data = word_data;
  assign w_strb = word_mask;
  assign w_last = beat_last;
  assign word_ready = info_valid && (info.synthetic || w_ready);
  assign beat_take = word_valid && word_ready;
  assign info_ready = beat_take && beat_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q <= '0;
    end else if (beat_take) begin
      beat_count_q <= beat_last ? '0 : beat_count_q + 1'b1;
    end
  end

  // Write responses
  assign b_ready = bslot_valid;
  assign b_fire = b_valid && b_ready;
  assign bslot_ready = b_fire;

  // Slot state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        error_q[slot] <= AXI_RESP_OKAY;
        outstanding_q[slot] <= '0;
      end
      sent_q <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        error_q[slot] <= error_next[slot];
        if (dispatch && !job_invalid && (next_slot_q == DMA_SLOT_W'(slot))) begin
          sent_q[slot] <= 1'b0;
        end else if (beat_take && word_job_last && (info.slot == DMA_SLOT_W'(slot))) begin
          sent_q[slot] <= 1'b1;
        end
        outstanding_q[slot] <= outstanding_q[slot] +
            PENDING_W'(aw_fire && (aw_slot == DMA_SLOT_W'(slot))) -
            PENDING_W'(b_fire && (bslot == DMA_SLOT_W'(slot)));
      end
    end
  end

  // Completion in job order
  assign pending_ready = pending_valid && (!done_valid || done_ready) &&
      (pending.invalid || (sent_q[pending.slot] && (outstanding_q[pending.slot] == '0)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
    end else if (!done_valid || done_ready) begin
      done_valid <= pending_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (pending_ready) begin
      done.tag <= pending.tag;
      if (pending.invalid) begin
        done.status <= STATUS_INVALID;
      end else if (error_q[pending.slot] == AXI_RESP_SLVERR) begin
        done.status <= STATUS_SLVERR;
      end else if (error_q[pending.slot] == AXI_RESP_DECERR) begin
        done.status <= STATUS_DECERR;
      end else begin
        done.status <= STATUS_OK;
      end
    end
  end

  // Busy until the done has been taken, so a gated clock never strands it
  assign busy = job_valid_q || pending_valid || done_valid;

endmodule
