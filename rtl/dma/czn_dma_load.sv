// Load engine: DRAM to scratchpad
//
// A job is decoded into a DRAM walk, which the burst splitter turns into read
// bursts, and a scratchpad walk, which places the returning bytes. The data
// path realigns, unpacks or transposes on the way. Two jobs can be in flight,
// so the next job's reads go out while the last one's data still returns.
module czn_dma_load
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
    output logic                                         ar_valid,
    input  logic                                         ar_ready,
    output logic      [                  DMA_ADDR_W-1:0] ar_addr,
    output logic      [                   AXI_LEN_W-1:0] ar_len,
    input  logic                                         r_valid,
    output logic                                         r_ready,
    input  logic      [     build_axi_data_w(BUILD)-1:0] r_data,
    input  axi_resp_e                                    r_resp,
    output logic                                         dma_wr_spm_req_valid,
    input  logic                                         spm_dma_wr_req_ready,
    input  logic                                         spm_dma_wr_grant,
    output spm_cmd_t                                     dma_wr_spm_req,
    output logic      [build_wide_port_words(BUILD)-1:0] dma_wr_spm_req_word_en,
    output spm_word_t [build_wide_port_words(BUILD)-1:0] dma_wr_spm_req_wdata,
    output spm_mask_t [build_wide_port_words(BUILD)-1:0] dma_wr_spm_req_wmask,
    output logic                                         busy
);

  localparam int unsigned DATA_W = build_axi_data_w(BUILD);
  localparam int unsigned BYTES = DATA_W / 8;
  localparam int unsigned WORDS = build_wide_port_words(BUILD);
  localparam int unsigned SLOTS = 1 << DMA_SLOT_W;
  localparam int unsigned JOB_DEPTH = 2;
  localparam int unsigned BURST_DEPTH = 16;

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
  logic unpack_push_ready;
  logic unpack_valid;
  logic unpack_ready;
  dma_xform_t unpack_xform;
  logic unpack_bypass;
  logic unpack_fp6;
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
  logic [SLOTS-1:0] finished_q;
  logic [SLOTS-1:0] slot_failed;

  // Address side
  logic src_row_valid;
  logic src_row_ready;
  dma_row_t src_row;
  logic fwd_row_valid;
  logic fwd_row_ready;
  dma_row_t fwd_row;
  logic request_valid;
  logic request_ready;
  logic [DMA_ADDR_W-1:0] request_addr;
  dma_burst_t request;
  logic request_leave;
  logic info_push_valid;
  logic info_push_ready;
  dma_burst_t info_push;
  logic row_head_valid;
  logic row_head_ready;
  dma_queued_row_t row_head;
  dma_queued_row_t row_queued_head;
  logic row_valid;
  logic row_ready;
  dma_row_t row;
  logic info_valid;
  logic info_ready;
  dma_burst_t info;

  // Data side
  logic [AXI_LEN_W-1:0] beat_count_q;
  logic beat_valid_q;
  logic [DATA_W-1:0] beat_data_q;
  logic beat_poison_q;
  logic beat_ready;
  logic beat_free;
  logic beat_take;
  logic beat_last;
  logic aligned_valid;
  logic aligned_ready;
  logic [DATA_W-1:0] aligned_data;
  dma_chunk_tag_t aligned_tag;
  logic unpacked_valid;
  logic unpacked_ready;
  logic [DATA_W-1:0] unpacked_data;
  dma_chunk_tag_t unpacked_tag;
  logic xposed_valid;
  logic xposed_ready;
  logic [DATA_W-1:0] xposed_data;
  dma_chunk_tag_t xposed_tag;
  logic dst_row_valid;
  logic dst_row_ready;
  dma_row_t dst_row;
  logic word_valid;
  logic word_ready;
  logic [DMA_ADDR_W-1:0] word_addr;
  logic [DATA_W-1:0] word_data;
  logic [BYTES-1:0] word_mask;
  logic word_job_last;
  logic word_poison;
  logic [DMA_SLOT_W-1:0] word_slot;
  logic spm_done_valid;
  logic [DMA_SLOT_W-1:0] spm_done_slot;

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
      .STORE(1'b0)
  ) u_decode (
      .body    (dma_body_t'(job_q.desc.body)),
      .invalid (job_invalid),
      .src_walk(src_walk),
      .dst_walk(dst_walk),
      .xform   (xform)
  );

  assign dispatch_ready = pending_push_ready && (job_invalid ||
      (src_job_push_ready && dst_job_push_ready && unpack_push_ready && xpose_push_ready));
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

  logic unpack_head_valid;
  logic unpack_head_ready;
  dma_xform_t unpack_head;

  czn_fifo #(
      .WIDTH($bits(dma_xform_t)),
      .DEPTH(JOB_DEPTH)
  ) u_unpack_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(dispatch && !job_invalid),
      .push_ready(unpack_push_ready),
      .push_data (xform),
      .pop_valid (unpack_head_valid),
      .pop_ready (unpack_head_ready),
      .pop_data  (unpack_head),
      .level     ()
  );

  // Registered settings, so the unpacker's shifts start from a flop rather than the queue's
  // read select. The packing mode is also decoded ahead of the slice, because its two
  // flags select the whole byte buffer and sit in front of its enables.
  czn_skid #(
      .WIDTH($bits(dma_xform_t) + 2)
  ) u_unpack_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (unpack_head_valid),
      .in_ready (unpack_head_ready),
      .in_data  ({unpack_head, (unpack_head.pack == PACK_NONE), (unpack_head.pack == PACK_FP6)}),
      .out_valid(unpack_valid),
      .out_ready(unpack_ready),
      .out_data ({unpack_xform, unpack_bypass, unpack_fp6})
  );

  czn_fifo #(
      .WIDTH($bits(dma_xform_t)),
      .DEPTH(JOB_DEPTH)
  ) u_xpose_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(dispatch && !job_invalid),
      .push_ready(xpose_push_ready),
      .push_data (xform),
      .pop_valid (xpose_valid),
      .pop_ready (xpose_ready),
      .pop_data  (xpose_xform),
      .level     ()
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

  // DRAM walk and read bursts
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

  // Failed flags now and after this edge
  axi_resp_e error_next[SLOTS];
  logic [SLOTS-1:0] slot_failed_next;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      error_next[slot] = error_q[slot];
      if (dispatch && !job_invalid && (next_slot_q == DMA_SLOT_W'(slot))) begin
        error_next[slot] = AXI_RESP_OKAY;
      end else if (beat_take && !info.synthetic && (info.slot == DMA_SLOT_W'(slot)) &&
                   (error_q[slot] == AXI_RESP_OKAY) &&
                   ((r_resp == AXI_RESP_SLVERR) || (r_resp == AXI_RESP_DECERR))) begin
        error_next[slot] = r_resp;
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
      .row_in_valid    (src_row_valid),
      .row_in_ready    (src_row_ready),
      .row_in          (src_row),
      .row_out_valid   (fwd_row_valid),
      .row_out_ready   (fwd_row_ready),
      .row_out         (fwd_row),
      .request_valid   (request_valid),
      .request_ready   (request_ready),
      .request_addr    (request_addr),
      .request         (request)
  );

  // Burst requests
  // A real request leaves on AR and a synthetic one goes straight to the beat source. Its
  // burst entry is pushed as it leaves, so a request that turned synthetic while it
  // waited for AR never waits for read data.
  assign ar_valid = request_valid && !request.synthetic && info_push_ready;
  assign ar_addr = request_addr;
  assign ar_len = request.len;
  assign request_leave = request.synthetic || ar_ready;
  assign request_ready = info_push_ready && request_leave;
  assign info_push_valid = request_valid && request_leave;
  assign info_push = request;

  czn_fifo #(
      .WIDTH($bits(dma_burst_t)),
      .DEPTH(BURST_DEPTH)
  ) u_burst_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(info_push_valid),
      .push_ready(info_push_ready),
      .push_data (info_push),
      .pop_valid (info_valid),
      .pop_ready (info_ready),
      .pop_data  (info),
      .level     ()
  );

  czn_fifo #(
      .WIDTH($bits(dma_queued_row_t)),
      .DEPTH(BURST_DEPTH)
  ) u_row_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fwd_row_valid),
      .push_ready(fwd_row_ready),
      .push_data (row_queued(fwd_row)),
      .pop_valid (row_head_valid),
      .pop_ready (row_head_ready),
      .pop_data  (row_head),
      .level     ()
  );

  // Registered row head, so the realigner's shift amount comes from a flop
  czn_skid #(
      .WIDTH($bits(dma_queued_row_t))
  ) u_row_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (row_head_valid),
      .in_ready (row_head_ready),
      .in_data  (row_head),
      .out_valid(row_valid),
      .out_ready(row_ready),
      .out_data (row_queued_head)
  );

  assign row = row_dequeued(row_queued_head);

  // Beat source: read data, or zero beats for bursts that never went out
  assign beat_free = !beat_valid_q || beat_ready;
  assign beat_last = (beat_count_q == info.len);
  assign r_ready = info_valid && !info.synthetic && beat_free;
  assign beat_take = info_valid && beat_free && (info.synthetic || r_valid);
  assign info_ready = beat_take && beat_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_count_q <= '0;
    end else begin
      if (beat_free) begin
        beat_valid_q <= beat_take;
      end
      if (beat_take) begin
        beat_count_q <= beat_last ? '0 : beat_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take) begin
      beat_data_q   <= info.synthetic ? '0 : r_data;
      beat_poison_q <= info.synthetic;
    end
  end

  // Slot state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        error_q[slot] <= AXI_RESP_OKAY;
      end
      finished_q <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        error_q[slot] <= error_next[slot];
        if (dispatch && !job_invalid && (next_slot_q == DMA_SLOT_W'(slot))) begin
          finished_q[slot] <= 1'b0;
        end else if (spm_done_valid && (spm_done_slot == DMA_SLOT_W'(slot))) begin
          finished_q[slot] <= 1'b1;
        end
      end
    end
  end

  // Data path
  czn_dma_align_in #(
      .BYTES(BYTES)
  ) u_align_in (
      .clk        (clk),
      .rst_n      (rst_n),
      .row_valid  (row_valid),
      .row_ready  (row_ready),
      .row        (row),
      .word_valid (beat_valid_q),
      .word_ready (beat_ready),
      .word_data  (beat_data_q),
      .word_poison(beat_poison_q),
      .chunk_valid(aligned_valid),
      .chunk_ready(aligned_ready),
      .chunk_data (aligned_data),
      .chunk_tag  (aligned_tag)
  );

  czn_dma_unpack #(
      .BYTES(BYTES)
  ) u_unpack (
      .clk         (clk),
      .rst_n       (rst_n),
      .xform_valid (unpack_valid),
      .xform_ready (unpack_ready),
      .xform       (unpack_xform),
      .xform_bypass(unpack_bypass),
      .xform_fp6   (unpack_fp6),
      .in_valid    (aligned_valid),
      .in_ready    (aligned_ready),
      .in_data     (aligned_data),
      .in_tag      (aligned_tag),
      .out_valid   (unpacked_valid),
      .out_ready   (unpacked_ready),
      .out_data    (unpacked_data),
      .out_tag     (unpacked_tag)
  );

  czn_dma_xpose #(
      .BYTES(BYTES),
      .STORE(1'b0)
  ) u_xpose (
      .clk        (clk),
      .rst_n      (rst_n),
      .xform_valid(xpose_valid),
      .xform_ready(xpose_ready),
      .xform      (xpose_xform),
      .in_valid   (unpacked_valid),
      .in_ready   (unpacked_ready),
      .in_data    (unpacked_data),
      .in_tag     (unpacked_tag),
      .out_valid  (xposed_valid),
      .out_ready  (xposed_ready),
      .out_data   (xposed_data),
      .out_tag    (xposed_tag)
  );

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

  czn_dma_align_out #(
      .BYTES(BYTES)
  ) u_align_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .row_valid    (dst_row_valid),
      .row_ready    (dst_row_ready),
      .row          (dst_row),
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

  czn_dma_spm_wr #(
      .WORDS(WORDS)
  ) u_spm_wr (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .word_valid            (word_valid),
      .word_ready            (word_ready),
      .word_addr             (word_addr),
      .word_data             (word_data),
      .word_mask             (word_mask),
      .word_job_last         (word_job_last),
      .word_poison           (word_poison),
      .word_slot             (word_slot),
      .dma_wr_spm_req_valid  (dma_wr_spm_req_valid),
      .spm_dma_wr_req_ready  (spm_dma_wr_req_ready),
      .spm_dma_wr_grant      (spm_dma_wr_grant),
      .dma_wr_spm_req        (dma_wr_spm_req),
      .dma_wr_spm_req_word_en(dma_wr_spm_req_word_en),
      .dma_wr_spm_req_wdata  (dma_wr_spm_req_wdata),
      .dma_wr_spm_req_wmask  (dma_wr_spm_req_wmask),
      .job_done_valid        (spm_done_valid),
      .job_done_slot         (spm_done_slot)
  );

  // Completion in job order
  assign pending_ready = pending_valid && (!done_valid || done_ready) &&
      (pending.invalid || finished_q[pending.slot]);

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
