// MX quantizer. A job reads an M x N FP32 or BF16 matrix from the scratchpad
// in 32x32 tiles and writes it as MX blocks along rows, along columns, or both
// in one pass. Rows are quantized as they arrive, and columns come out of a
// double-buffered tile buffer while the next tile loads. The next job starts
// reading as soon as the last read of the previous one is issued, and jobs
// complete in order, each after the grant pulse of its last write. The build
// only sets the bank count that the write queues steer around.
module czn_qnt
  import czn_pkg::*;
  import czn_qnt_pkg::*;
#(
    parameter czn_pkg::czn_build_e BUILD = czn_pkg::CZN_BUILD_SMALL
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // Jobs
    input  logic                          cmd_quant_job_valid,
    output logic                          quant_cmd_job_ready,
    input  job_t                          cmd_quant_job,
    output logic                          quant_cmd_done_valid,
    input  logic                          cmd_quant_done_ready,
    output job_done_t                     quant_cmd_done,
    // Source reads
    output logic                          qnt_rd_spm_req_valid,
    input  logic                          spm_qnt_rd_req_ready,
    input  logic                          spm_qnt_rd_grant,
    output spm_cmd_t                      qnt_rd_spm_req,
    output logic       [QNT_RD_WORDS-1:0] qnt_rd_spm_req_word_en,
    input  logic                          spm_qnt_rd_rsp_valid,
    input  spm_word_t  [QNT_RD_WORDS-1:0] spm_qnt_rd_rsp_rdata,
    // Row output
    output logic                          qnt_row_wr_spm_req_valid,
    input  logic                          spm_qnt_row_wr_req_ready,
    input  logic                          spm_qnt_row_wr_grant,
    output spm_cmd_t                      qnt_row_wr_spm_req,
    output logic       [             0:0] qnt_row_wr_spm_req_word_en,
    output spm_word_t  [             0:0] qnt_row_wr_spm_req_wdata,
    output spm_mask_t  [             0:0] qnt_row_wr_spm_req_wmask,
    output logic                          qnt_row_wr_spm_req_scale_en,
    output spm_waddr_t                    qnt_row_wr_spm_req_scale_addr,
    output spm_word_t                     qnt_row_wr_spm_req_scale_wdata,
    // Column output
    output logic                          qnt_col_wr_spm_req_valid,
    input  logic                          spm_qnt_col_wr_req_ready,
    input  logic                          spm_qnt_col_wr_grant,
    output spm_cmd_t                      qnt_col_wr_spm_req,
    output logic       [             0:0] qnt_col_wr_spm_req_word_en,
    output spm_word_t  [             0:0] qnt_col_wr_spm_req_wdata,
    output spm_mask_t  [             0:0] qnt_col_wr_spm_req_wmask,
    output logic                          qnt_col_wr_spm_req_scale_en,
    output spm_waddr_t                    qnt_col_wr_spm_req_scale_addr,
    output spm_word_t                     qnt_col_wr_spm_req_scale_wdata,
    output logic                          qnt_busy
);

  // Source pairs start on two-word boundaries, output blocks and scale words on one-word ones
  localparam int unsigned SRC_ALIGN_BITS = $clog2(QNT_RD_WORDS * SPM_WORD_BYTES);
  localparam int unsigned OUT_ALIGN_BITS = WORD_SHIFT;
  localparam logic [2:0] FMT_LAST = 3'(FMT_INT8);

  typedef struct packed {
    job_done_t done;
    logic      row_wait;
    logic      col_wait;
  } job_entry_t;

  localparam int unsigned JOBS = 2;
  localparam int unsigned BANKS = bank_count(BUILD);
  localparam int unsigned ELEM_BANKS = build_elem_banks(BUILD);
  localparam int unsigned PAIR_SEL_W = $clog2(build_elem_banks(BUILD)) - 1;
  localparam int unsigned JOBS_W = $clog2(JOBS + 1);

  quant_body_t body;
  job_entry_t push_job;
  job_entry_t head_job;
  logic head_valid;
  logic [JOBS_W-1:0] jobs;
  logic jobs_push_ready;
  logic [JOBS_W-1:0] row_ends_q;
  logic [JOBS_W-1:0] col_ends_q;
  logic row_job_end;
  logic col_job_end;
  logic done_fire;

  logic job_fire;
  logic job_valid;
  logic job_empty;
  logic src_aligned;
  logic row_aligned;
  logic col_aligned;
  logic start;

  logic reader_busy;
  logic ahead_busy;
  logic ahead_stream;
  logic [PAIR_SEL_W-1:0] ahead_next_pair;
  logic [PAIR_SEL_W-1:0] ahead_after_pair;
  logic row_ahead_stream;
  logic [PAIR_SEL_W-1:0] row_ahead_pair;
  logic [BANKS-1:0] row_read_banks;
  logic [BANKS-1:0] col_read_banks;
  logic [BANKS-1:0] row_read_banks_q;
  logic [BANKS-1:0] col_read_banks_q;
  logic read_job;
  logic pair_valid;
  logic pair_ready;
  logic [PAIR_W-1:0] pair_data;
  qnt_tag_t pair_tag;
  logic pruned_valid;
  logic pruned_ready;
  logic [PAIR_W-1:0] pruned_data;
  qnt_tag_t pruned_tag;
  rank_t pruned_rank;

  logic lanes_valid;
  logic lanes_ready;
  logic lanes_fire;
  qnt_elem_t [LANES-1:0] lanes_elem;
  biased_t [LANES-1:0] lanes_biased;
  biased_t [GROUPS-1:0] lanes_group_max;
  qnt_tag_t lanes_tag;
  keep_t lanes_keep;

  logic rows_room;
  logic rows_queue_room;
  logic row_queue_wait;
  logic rows_push;
  qnt_block_t rows_block;
  qnt_scale_t rows_scale;
  logic [ROW_LEVEL_W-1:0] rows_level;
  logic [SCALE_LEVEL_W-1:0] rows_scale_level;
  logic [BANKS-1:0] rows_stage_banks;
  logic xpose_ready;
  logic cols_push;
  qnt_block_t cols_block;
  qnt_scale_t cols_scale;
  logic [COL_LEVEL_W-1:0] cols_level;
  logic [SCALE_LEVEL_W-1:0] cols_scale_level;
  // The column queue has no stage, so nothing steers around it
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BANKS-1:0] cols_stage_banks;
  /* verilator lint_on UNUSEDSIGNAL */

  // Job checks
  localparam int unsigned SCALE_FLAG_BIT = $clog2(SPM_SCALE_BASE);

  logic row_stores;
  logic col_stores;
  logic meta_valid;
  logic [META_STRIDE_W:0] meta_blocks;

  assign body = quant_body_t'(cmd_quant_job.desc.body);
  assign src_aligned = (body.src_addr[SRC_ALIGN_BITS-1:0] == '0) &&
      (body.src_stride[SRC_ALIGN_BITS-1:0] == '0);
  assign row_aligned = !body.row_en || ((body.row_addr[OUT_ALIGN_BITS-1:0] == '0) &&
      (body.row_stride[OUT_ALIGN_BITS-1:0] == '0) &&
      (body.row_scale_addr[OUT_ALIGN_BITS-1:0] == '0) &&
      (body.row_scale_stride[OUT_ALIGN_BITS-1:0] == '0));
  assign col_aligned = !body.col_en || ((body.col_addr[OUT_ALIGN_BITS-1:0] == '0) &&
      (body.col_stride[OUT_ALIGN_BITS-1:0] == '0) &&
      (body.col_scale_addr[OUT_ALIGN_BITS-1:0] == '0) &&
      (body.col_scale_stride[OUT_ALIGN_BITS-1:0] == '0));
  // The write ports keep each output in the store its start address names
  assign row_stores = !body.row_en || (!body.row_addr[SCALE_FLAG_BIT] &&
      body.row_scale_addr[SCALE_FLAG_BIT]);
  assign col_stores = !body.col_en || (!body.col_addr[SCALE_FLAG_BIT] &&
      body.col_scale_addr[SCALE_FLAG_BIT]);
  // Metadata of pruned rows: 256-byte windows of two K blocks in the element store
  assign meta_blocks = (META_STRIDE_W + 1)'(body.n >> INDEX_W) +
      (META_STRIDE_W + 1)'(body.n[INDEX_W-1:0] != '0);
  assign meta_valid = !body.prune || !body.row_en ||
      ((body.meta_addr[META_WINDOW_BITS-1:0] == '0) && !body.meta_addr[SCALE_FLAG_BIT] &&
      !body.meta_stride[0] && ({1'b0, body.meta_stride} >= meta_blocks));
  assign job_valid = (body.fmt <= FMT_LAST) && (body.m != '0) && (body.n != '0) &&
      src_aligned && row_aligned && col_aligned && row_stores && col_stores && meta_valid;
  assign job_empty = !body.row_en && !body.col_en;

  // Job handshake. The job queue keeps ready low in reset and in the cycle reset is released.
  assign quant_cmd_job_ready = jobs_push_ready && !reader_busy;
  assign job_fire = cmd_quant_job_valid && quant_cmd_job_ready;
  assign start = job_fire && job_valid && !job_empty;

  always_comb begin
    push_job.done.tag = cmd_quant_job.tag;
    push_job.done.status = job_valid ? STATUS_OK : STATUS_INVALID;
    push_job.row_wait = start && body.row_en;
    push_job.col_wait = start && body.col_en;
  end

  // The done port is driven from the head register, with no read mux in front of it.
  czn_head_fifo #(
      .WIDTH($bits(job_entry_t)),
      .DEPTH(JOBS)
  ) u_jobs (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(job_fire),
      .push_ready(jobs_push_ready),
      .push_data (push_job),
      .pop_valid (head_valid),
      .pop_ready (done_fire),
      .pop_data  (head_job),
      .level     (jobs)
  );

  // Completion in job order, once the last block of each enabled axis has left
  assign quant_cmd_done_valid = head_valid && (!head_job.row_wait || (row_ends_q != '0)) &&
      (!head_job.col_wait || (col_ends_q != '0));
  assign quant_cmd_done = head_job.done;
  assign done_fire = quant_cmd_done_valid && cmd_quant_done_ready;
  assign qnt_busy = head_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_ends_q <= '0;
      col_ends_q <= '0;
    end else begin
      row_ends_q <= row_ends_q + JOBS_W'(row_job_end) - JOBS_W'(done_fire && head_job.row_wait);
      col_ends_q <= col_ends_q + JOBS_W'(col_job_end) - JOBS_W'(done_fire && head_job.col_wait);
    end
  end

  // Source
  czn_qnt_reader #(
      .BUILD(BUILD)
  ) u_reader (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .offer                 (cmd_quant_job_valid),
      .start                 (start),
      .body                  (body),
      .busy                  (reader_busy),
      .ahead_busy            (ahead_busy),
      .ahead_stream          (ahead_stream),
      .ahead_next_pair       (ahead_next_pair),
      .ahead_after_pair      (ahead_after_pair),
      .read_job              (read_job),
      .qnt_rd_spm_req_valid  (qnt_rd_spm_req_valid),
      .spm_qnt_rd_req_ready  (spm_qnt_rd_req_ready),
      .spm_qnt_rd_grant      (spm_qnt_rd_grant),
      .qnt_rd_spm_req        (qnt_rd_spm_req),
      .qnt_rd_spm_req_word_en(qnt_rd_spm_req_word_en),
      .spm_qnt_rd_rsp_valid  (spm_qnt_rd_rsp_valid),
      .spm_qnt_rd_rsp_rdata  (spm_qnt_rd_rsp_rdata),
      .pair_valid            (pair_valid),
      .pair_ready            (pair_ready),
      .pair_data             (pair_data),
      .pair_tag              (pair_tag)
  );

  czn_qnt_prune u_prune (
      .clk       (clk),
      .rst_n     (rst_n),
      .pair_valid(pair_valid),
      .pair_ready(pair_ready),
      .pair_data (pair_data),
      .pair_tag  (pair_tag),
      .out_valid (pruned_valid),
      .out_ready (pruned_ready),
      .out_data  (pruned_data),
      .out_tag   (pruned_tag),
      .out_rank  (pruned_rank)
  );

  czn_qnt_unpack u_unpack (
      .clk            (clk),
      .rst_n          (rst_n),
      .pair_valid     (pruned_valid),
      .pair_ready     (pruned_ready),
      .pair_data      (pruned_data),
      .pair_tag       (pruned_tag),
      .pair_rank      (pruned_rank),
      .lanes_valid    (lanes_valid),
      .lanes_ready    (lanes_ready),
      .lanes_elem     (lanes_elem),
      .lanes_biased   (lanes_biased),
      .lanes_group_max(lanes_group_max),
      .lanes_tag      (lanes_tag),
      .lanes_keep     (lanes_keep)
  );

  // A pair moves on when the row queue has room for a finished row and the tile buffer is free
  assign lanes_ready = (!lanes_tag.mode.row_en || !lanes_tag.row_end || rows_room) &&
      (!lanes_tag.mode.col_en || xpose_ready);
  assign lanes_fire = lanes_valid && lanes_ready;

  // Outputs
  czn_qnt_rows u_rows (
      .clk            (clk),
      .rst_n          (rst_n),
      .lanes_fire     (lanes_fire && lanes_tag.mode.row_en),
      .lanes_elem     (lanes_elem),
      .lanes_group_max(lanes_group_max),
      .lanes_tag      (lanes_tag),
      .lanes_keep     (lanes_keep),
      .room           (rows_room),
      .queue_room     (rows_queue_room),
      .push_valid     (rows_push),
      .push_block     (rows_block),
      .push_scale     (rows_scale),
      .queue_level    (rows_level),
      .scale_level    (rows_scale_level)
  );

  czn_qnt_xpose u_xpose (
      .clk         (clk),
      .rst_n       (rst_n),
      .lanes_ready (xpose_ready),
      .lanes_fire  (lanes_fire && lanes_tag.mode.col_en),
      .lanes_elem  (lanes_elem),
      .lanes_biased(lanes_biased),
      .lanes_tag   (lanes_tag),
      .push_valid  (cols_push),
      .push_block  (cols_block),
      .push_scale  (cols_scale),
      .queue_level (cols_level),
      .scale_level (cols_scale_level)
  );

  // Write queues. The row queue picks a cycle ahead of its port, so it keeps off the reader's
  // pair after next. In the next cycle the column queue keeps off the block the row queue
  // staged, which reaches its port beside the column pick.
  // While the reader waits for room (pruned rows hold the source back), its next read may issue
  // in the following cycle and reach the port beside the row pick, so the row queue keeps off
  // that read's pair instead. It must not do so while a row waits for room in the row queue
  // itself, because then the reader can only resume once the queue drains.
  // Both queues take the banks to keep off from registers, decoded from the reader's state a
  // cycle ahead, so that each pick starts from flops.
  assign row_queue_wait = lanes_valid && lanes_tag.mode.row_en && lanes_tag.row_end &&
      !rows_queue_room;
  assign row_ahead_stream = ahead_stream || (ahead_busy && !row_queue_wait);
  assign row_ahead_pair = ahead_stream ? ahead_after_pair : ahead_next_pair;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      row_read_banks[bank] = row_ahead_stream && (bank < ELEM_BANKS) &&
          (PAIR_SEL_W'(bank >> 1) == row_ahead_pair);
      col_read_banks[bank] = ahead_stream && (bank < ELEM_BANKS) &&
          (PAIR_SEL_W'(bank >> 1) == ahead_next_pair);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_read_banks_q <= '0;
      col_read_banks_q <= '0;
    end else begin
      row_read_banks_q <= row_read_banks;
      col_read_banks_q <= col_read_banks;
    end
  end

  czn_qnt_wqueue #(
      .BUILD(BUILD),
      .DEPTH(ROW_QUEUE_DEPTH),
      .LEAD (1'b1),
      .OTHER(1'b0)
  ) u_row_queue (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .push_valid            (rows_push),
      .push_block            (rows_block),
      .push_scale            (rows_scale),
      .level                 (rows_level),
      .scale_level           (rows_scale_level),
      .read_banks            (row_read_banks_q),
      .read_job              (read_job),
      .stage_banks           (rows_stage_banks),
      .other_banks           ('0),
      .wr_spm_req_valid      (qnt_row_wr_spm_req_valid),
      .spm_wr_req_ready      (spm_qnt_row_wr_req_ready),
      .spm_wr_grant          (spm_qnt_row_wr_grant),
      .wr_spm_req            (qnt_row_wr_spm_req),
      .wr_spm_req_word_en    (qnt_row_wr_spm_req_word_en),
      .wr_spm_req_wdata      (qnt_row_wr_spm_req_wdata),
      .wr_spm_req_wmask      (qnt_row_wr_spm_req_wmask),
      .wr_spm_req_scale_en   (qnt_row_wr_spm_req_scale_en),
      .wr_spm_req_scale_addr (qnt_row_wr_spm_req_scale_addr),
      .wr_spm_req_scale_wdata(qnt_row_wr_spm_req_scale_wdata),
      .job_end               (row_job_end)
  );

  czn_qnt_wqueue #(
      .BUILD(BUILD),
      .DEPTH(COL_QUEUE_DEPTH),
      .LEAD (1'b0),
      .OTHER(1'b1)
  ) u_col_queue (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .push_valid            (cols_push),
      .push_block            (cols_block),
      .push_scale            (cols_scale),
      .level                 (cols_level),
      .scale_level           (cols_scale_level),
      .read_banks            (col_read_banks_q),
      .read_job              (read_job),
      .stage_banks           (cols_stage_banks),
      .other_banks           (rows_stage_banks),
      .wr_spm_req_valid      (qnt_col_wr_spm_req_valid),
      .spm_wr_req_ready      (spm_qnt_col_wr_req_ready),
      .spm_wr_grant          (spm_qnt_col_wr_grant),
      .wr_spm_req            (qnt_col_wr_spm_req),
      .wr_spm_req_word_en    (qnt_col_wr_spm_req_word_en),
      .wr_spm_req_wdata      (qnt_col_wr_spm_req_wdata),
      .wr_spm_req_wmask      (qnt_col_wr_spm_req_wmask),
      .wr_spm_req_scale_en   (qnt_col_wr_spm_req_scale_en),
      .wr_spm_req_scale_addr (qnt_col_wr_spm_req_scale_addr),
      .wr_spm_req_scale_wdata(qnt_col_wr_spm_req_scale_wdata),
      .job_end               (col_job_end)
  );

endmodule
