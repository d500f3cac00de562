// Walks the source of a job in 32x32 tiles, row by row, and reads one word
// pair per cycle. Every read queues a tag with its place in the tile and the
// output addresses of its row and tile, and its data joins the tag when it
// returns, in push order. Read data can't be refused, so a read is issued only
// while the tag queue has room, and the data queue is as deep as the tag queue.
// The request register drives the port. The walk's next-cycle busy and stream
// flags and the bank pairs of its next reads go out a cycle ahead, and the top
// of the unit registers them as a bank mask for each write queue.
module czn_qnt_reader
  import czn_pkg::*;
  import czn_qnt_pkg::*;
#(
    parameter czn_pkg::czn_build_e BUILD = czn_pkg::CZN_BUILD_SMALL,
    localparam int unsigned PAIR_SEL_W = $clog2(czn_pkg::build_elem_banks(BUILD)) - 1
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // Job. A job is offered while its valid is high, and starts with start.
    input  logic                           offer,
    input  logic                           start,
    // Reserved fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  quant_body_t                    body,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           busy,
    // Next cycle's state for the write queues' registers: busy, streaming, and the bank pairs
    // of the reads at the port in one and in two cycles from then. Also the job bit of the reads.
    output logic                           ahead_busy,
    output logic                           ahead_stream,
    output logic        [  PAIR_SEL_W-1:0] ahead_next_pair,
    output logic        [  PAIR_SEL_W-1:0] ahead_after_pair,
    output logic                           read_job,
    // Source reads
    output logic                           qnt_rd_spm_req_valid,
    input  logic                           spm_qnt_rd_req_ready,
    input  logic                           spm_qnt_rd_grant,
    output spm_cmd_t                       qnt_rd_spm_req,
    output logic        [QNT_RD_WORDS-1:0] qnt_rd_spm_req_word_en,
    input  logic                           spm_qnt_rd_rsp_valid,
    input  spm_word_t   [QNT_RD_WORDS-1:0] spm_qnt_rd_rsp_rdata,
    // Source pairs in order
    output logic                           pair_valid,
    input  logic                           pair_ready,
    output logic        [      PAIR_W-1:0] pair_data,
    output qnt_tag_t                       pair_tag
);

  // Data comes a fixed time after the grant pulse
  localparam int unsigned PULSE_TO_DATA = SPM_RD_LATENCY - 1;
  localparam int unsigned OUTSTANDING_W = $clog2(RSP_DEPTH + 1);
  // Reads are issued against a count of the tags in the queue and the output slice, so the queue
  // is as deep as the data queue
  localparam int unsigned TAG_DEPTH = RSP_DEPTH;
  localparam byte_addr_t PAIR_BYTES = byte_addr_t'(QNT_RD_WORDS * SPM_WORD_BYTES);
  localparam int unsigned ELEM_BANKS = build_elem_banks(BUILD);
  localparam int unsigned BANK_SEL_W = $clog2(ELEM_BANKS);

  // Job constants
  logic active_q;
  logic job_q;
  qnt_mode_t mode_q;
  logic e2m1_q;
  logic [TILES_W-1:0] last_tile_row_q;
  logic [TILES_W-1:0] last_tile_col_q;
  index_t last_rows_q;
  index_t last_cols_q;
  byte_addr_t src_stride_q;
  byte_addr_t row_stride_q;
  byte_addr_t row_scale_stride_q;
  byte_addr_t col_stride_q;
  byte_addr_t col_scale_stride_q;
  byte_addr_t meta_stride_q;

  // Walk position
  logic [TILES_W-1:0] tile_row_q;
  logic [TILES_W-1:0] tile_col_q;
  index_t row_q;
  logic half_q;

  // Source, row output and column output pointers
  byte_addr_t src_tile_row_q;
  byte_addr_t src_tile_q;
  byte_addr_t src_line_q;
  byte_addr_t row_tile_row_q;
  byte_addr_t row_tile_q;
  byte_addr_t row_line_q;
  byte_addr_t row_scale_tile_row_q;
  byte_addr_t row_scale_q;
  byte_addr_t col_tile_row_q;
  byte_addr_t col_tile_q;
  byte_addr_t col_scale_tile_row_q;
  byte_addr_t col_scale_q;
  byte_addr_t meta_tile_row_q;
  byte_addr_t meta_tile_q;

  logic tag_room_q;
  logic tag_room;
  logic [OUTSTANDING_W-1:0] tags_q;
  logic [OUTSTANDING_W-1:0] tags_next;
  logic active_next;
  logic next_valid;
  spm_waddr_t next_addr;
  logic request_valid_q;
  spm_waddr_t request_addr_q;
  logic request_load;
  // Reads due per cycle and the queue states are only for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic tag_push_ready;
  logic [PULSE_TO_DATA-1:0] flight_valid_q;
  logic rsp_push_ready;
  logic tag_valid;
  logic [OUTSTANDING_W-1:0] outstanding;
  /* verilator lint_on UNUSEDSIGNAL */

  // Facts about the walk position, kept in a register so that the walk's adders do not wait
  // for the compares of the position against the job's last tile and row
  typedef struct packed {
    index_t tile_last_row;
    index_t tile_last_col;
    logic   last_half;
    logic   last_row;
    logic   last_col_tile;
    logic   last_row_tile;
  } place_t;

  function automatic place_t place_of(logic [TILES_W-1:0] tile_row, logic [TILES_W-1:0] tile_col,
                                      index_t row, logic [TILES_W-1:0] last_tile_row,
                                      logic [TILES_W-1:0] last_tile_col, index_t last_rows,
                                      index_t last_cols, logic src_bf16);
    place_t place;
    place.last_row_tile = tile_row == last_tile_row;
    place.last_col_tile = tile_col == last_tile_col;
    place.tile_last_row = place.last_row_tile ? last_rows : index_t'(LANES - 1);
    place.tile_last_col = place.last_col_tile ? last_cols : index_t'(LANES - 1);
    place.last_half = !src_bf16 && place.tile_last_col[INDEX_W-1];
    place.last_row = row == place.tile_last_row;
    return place;
  endfunction

  place_t place_q;
  place_t next_place;
  logic [TILES_W-1:0] next_tile_row;
  logic [TILES_W-1:0] next_tile_col;
  index_t next_row;
  index_t tile_last_row;
  index_t tile_last_col;
  logic row_end;
  logic tile_end;
  logic tile_row_end;
  logic job_end;
  logic load;
  logic issue;
  logic pop;
  byte_addr_t src_tile_bytes;
  byte_addr_t block_bytes;
  byte_addr_t row_block_bytes;
  byte_addr_t src_pair;
  qnt_tag_t issue_tag;

  // Position in the walk
  assign tile_last_row = place_q.tile_last_row;
  assign tile_last_col = place_q.tile_last_col;
  assign row_end = (half_q == place_q.last_half);
  assign tile_end = row_end && place_q.last_row;
  assign tile_row_end = tile_end && place_q.last_col_tile;
  assign job_end = tile_row_end && place_q.last_row_tile;
  assign src_tile_bytes = mode_q.src_bf16 ? PAIR_BYTES : 2 * PAIR_BYTES;
  assign block_bytes = e2m1_q ? byte_addr_t'(SPM_WORD_BYTES / 2) : byte_addr_t'(SPM_WORD_BYTES);
  assign row_block_bytes = mode_q.prune ? block_bytes >> 1 : block_bytes;
  assign src_pair = src_line_q + (half_q ? PAIR_BYTES : '0);

  always_comb begin
    issue_tag.mode = mode_q;
    issue_tag.job = job_q;
    issue_tag.job_end = job_end;
    issue_tag.row = row_q;
    issue_tag.half = half_q;
    issue_tag.row_end = row_end;
    issue_tag.tile_end = tile_end;
    issue_tag.rows = count_t'(tile_last_row) + 1'b1;
    issue_tag.cols = count_t'(tile_last_col) + 1'b1;
    issue_tag.row_place.waddr = spm_waddr_t'(row_line_q >> WORD_SHIFT);
    issue_tag.row_place.upper = row_line_q[WORD_SHIFT-1];
    issue_tag.row_place.quarter = row_line_q[WORD_SHIFT-2];
    issue_tag.row_scale_waddr = spm_waddr_t'(row_scale_q >> WORD_SHIFT);
    issue_tag.col_place.waddr = spm_waddr_t'(col_tile_q >> WORD_SHIFT);
    issue_tag.col_place.upper = col_tile_q[WORD_SHIFT-1];
    issue_tag.col_place.quarter = 1'b0;
    issue_tag.col_scale_waddr = spm_waddr_t'(col_scale_q >> WORD_SHIFT);
    issue_tag.meta_waddr = spm_waddr_t'(meta_tile_q >> WORD_SHIFT);
  end

  // Read requests. The register drives the port, and ready only reloads it.
  assign next_valid = active_q && tag_room_q;
  assign next_addr = spm_waddr_t'(src_pair >> WORD_SHIFT);
  assign request_load = !request_valid_q || spm_qnt_rd_req_ready;
  assign issue = next_valid && request_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
    end else if (request_load) begin
      request_valid_q <= next_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      request_addr_q <= next_addr;
    end
  end

  assign qnt_rd_spm_req_valid = request_valid_q;
  assign qnt_rd_spm_req.write = 1'b0;
  assign qnt_rd_spm_req.addr = request_addr_q;
  assign qnt_rd_spm_req_word_en = '1;
  assign pop = pair_valid && pair_ready;
  assign busy = active_q;

  // While the reader may issue, the read at the port next cycle is the walk's next read, if the
  // one there now is pushed. Reads and writes pushed in the same cycle reach the heads of their
  // request queues together, so a write at its port beside a read on other banks is granted
  // beside it. The writers take the guess from flops that we fill a cycle ahead, so that they
  // need not wait for the issue or for ready. A wrong guess costs a cycle, never a block. The row
  // queue picks a cycle ahead of its port, so it gets the read after that one, also from a flop.
  typedef struct packed {
    byte_addr_t line;
    byte_addr_t tile;
    byte_addr_t tile_row;
    logic       half;
  } source_t;

  // A step reads only the place bits it needs, and the pair only its bank bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic source_t source_after(source_t here, place_t place, byte_addr_t stride,
                                           byte_addr_t tile_bytes);
    source_t after;
    after = here;
    after.half = 1'b0;
    if (here.half != place.last_half) begin
      after.half = 1'b1;
    end else if (!place.last_row) begin
      after.line = here.line + stride;
    end else if (!place.last_col_tile) begin
      after.tile = here.tile + tile_bytes;
      after.line = after.tile;
    end else begin
      after.tile_row = here.tile_row + (stride << INDEX_W);
      after.tile = after.tile_row;
      after.line = after.tile_row;
    end
    return after;
  endfunction

  function automatic logic [PAIR_SEL_W-1:0] pair_of(source_t source);
    byte_addr_t pair;
    pair = source.line + (source.half ? PAIR_BYTES : '0);
    return pair[WORD_SHIFT+BANK_SEL_W-1:WORD_SHIFT+1];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  source_t source_now;
  source_t source_next;
  // The ways the next read can step
  typedef enum logic [1:0] {
    STEP_HALF,
    STEP_ROW,
    STEP_TILE,
    STEP_TILE_ROW
  } step_e;
  localparam int unsigned STEPS = 4;

  source_t [STEPS-1:0] step_source;
  place_t [STEPS-1:0] step_place;
  logic [STEPS-1:0][PAIR_SEL_W-1:0] step_later_pair;
  step_e step;
  logic [PAIR_SEL_W-1:0] after_pair;
  logic [PAIR_SEL_W-1:0] next_pair;

  assign next_pair = next_addr[BANK_SEL_W-1:1];
  assign read_job  = job_q;

  // Source pairs of the next two reads
  always_comb begin
    source_now.line = src_line_q;
    source_now.tile = src_tile_q;
    source_now.tile_row = src_tile_row_q;
    source_now.half = half_q;
    source_next = source_after(source_now, place_q, src_stride_q, src_tile_bytes);
  end

  // The read after next is worked out for each way the next read can step, from registers, and
  // the step is picked last, so that the second step does not wait for the first one's decode
  always_comb begin
    step = !row_end ? STEP_HALF : !tile_end ? STEP_ROW : !tile_row_end ? STEP_TILE : STEP_TILE_ROW;
    step_source[STEP_HALF] = source_now;
    step_source[STEP_HALF].half = 1'b1;
    step_place[STEP_HALF] = place_q;
    step_source[STEP_ROW] = source_now;
    step_source[STEP_ROW].half = 1'b0;
    step_source[STEP_ROW].line = src_line_q + src_stride_q;
    step_place[STEP_ROW] = place_of(
      tile_row_q,
      tile_col_q,
      row_q + 1'b1,
      last_tile_row_q,
      last_tile_col_q,
      last_rows_q,
      last_cols_q,
      mode_q.src_bf16
    );
    step_source[STEP_TILE] = source_now;
    step_source[STEP_TILE].half = 1'b0;
    step_source[STEP_TILE].tile = src_tile_q + src_tile_bytes;
    step_source[STEP_TILE].line = step_source[STEP_TILE].tile;
    step_place[STEP_TILE] = place_of(
      tile_row_q,
      tile_col_q + 1'b1,
      '0,
      last_tile_row_q,
      last_tile_col_q,
      last_rows_q,
      last_cols_q,
      mode_q.src_bf16
    );
    step_source[STEP_TILE_ROW].half = 1'b0;
    step_source[STEP_TILE_ROW].tile_row = src_tile_row_q + (src_stride_q << INDEX_W);
    step_source[STEP_TILE_ROW].tile = step_source[STEP_TILE_ROW].tile_row;
    step_source[STEP_TILE_ROW].line = step_source[STEP_TILE_ROW].tile_row;
    step_place[STEP_TILE_ROW] = place_of(
      tile_row_q + 1'b1,
      '0,
      '0,
      last_tile_row_q,
      last_tile_col_q,
      last_rows_q,
      last_cols_q,
      mode_q.src_bf16
    );
    for (int way = 0; way < STEPS; way++) begin
      step_later_pair[way] =
          pair_of(source_after(step_source[way], step_place[way], src_stride_q, src_tile_bytes));
    end
  end

  assign after_pair = pair_of(source_next);

  assign ahead_next_pair = load ? body.src_addr[WORD_SHIFT+BANK_SEL_W-1:WORD_SHIFT+1] :
      issue ? after_pair : next_pair;

  // The pair after next is taken from the walk registers, so it is stale in the cycle after a
  // start. That keeps the descriptor out of its path, and no block of a new job can be queued
  // that early.
  assign ahead_after_pair = issue ? step_later_pair[step] : after_pair;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      job_q <= 1'b0;
      flight_valid_q <= '0;
    end else begin
      if (start) begin
        active_q <= 1'b1;
        job_q <= !job_q;
      end else if (issue && job_end) begin
        active_q <= 1'b0;
      end
      flight_valid_q <= {flight_valid_q[PULSE_TO_DATA-2:0], spm_qnt_rd_grant};
    end
  end

  // The job registers take the descriptor in every cycle a job is offered to an idle reader,
  // whether or not it starts, so that their load enable does not wait for the job checks.
  // Nothing reads them before the next start.
  assign load = offer && !active_q;

  // Job constants
  always_ff @(posedge clk) begin
    if (load) begin
      mode_q.fmt <= elem_fmt_e'(body.fmt);
      mode_q.src_bf16 <= body.src_bf16;
      mode_q.row_en <= body.row_en;
      mode_q.col_en <= body.col_en;
      mode_q.prune <= body.prune;
      mode_q.col_stride_words <= spm_waddr_t'(body.col_stride >> WORD_SHIFT);
      e2m1_q <= (body.fmt == FMT_E2M1);
      last_tile_row_q <= TILES_W'((body.m - 1'b1) >> INDEX_W);
      last_tile_col_q <= TILES_W'((body.n - 1'b1) >> INDEX_W);
      last_rows_q <= index_t'(body.m - 1'b1);
      last_cols_q <= index_t'(body.n - 1'b1);
      src_stride_q <= body.src_stride;
      row_stride_q <= body.row_stride;
      row_scale_stride_q <= body.row_scale_stride;
      col_stride_q <= body.col_stride;
      col_scale_stride_q <= body.col_scale_stride;
      meta_stride_q <= byte_addr_t'(body.meta_stride) << $clog2(META_STRIDE_UNIT);
    end
  end

  // Position after this read
  always_comb begin
    next_tile_row = tile_row_q;
    next_tile_col = tile_col_q;
    next_row = row_q;
    if (!row_end) begin
      next_row = row_q;
    end else if (!tile_end) begin
      next_row = row_q + 1'b1;
    end else if (!tile_row_end) begin
      next_row = '0;
      next_tile_col = tile_col_q + 1'b1;
    end else begin
      next_row = '0;
      next_tile_col = '0;
      next_tile_row = tile_row_q + 1'b1;
    end
    next_place = place_of(
      next_tile_row,
      next_tile_col,
      next_row,
      last_tile_row_q,
      last_tile_col_q,
      last_rows_q,
      last_cols_q,
      mode_q.src_bf16
    );
  end

  always_ff @(posedge clk) begin
    if (load) begin
      place_q <= place_of(
          '0,
          '0,
          '0,
          TILES_W'((body.m - 1'b1) >> INDEX_W),
          TILES_W'((body.n - 1'b1) >> INDEX_W),
          index_t'(body.m - 1'b1),
          index_t'(body.n - 1'b1),
          body.src_bf16
      );
    end else if (issue) begin
      place_q <= next_place;
    end
  end

  // Walk: half, row, tile column, tile row
  always_ff @(posedge clk) begin
    if (load) begin
      tile_row_q <= '0;
      tile_col_q <= '0;
      row_q <= '0;
      half_q <= 1'b0;
      src_tile_row_q <= body.src_addr;
      src_tile_q <= body.src_addr;
      src_line_q <= body.src_addr;
      row_tile_row_q <= body.row_addr;
      row_tile_q <= body.row_addr;
      row_line_q <= body.row_addr;
      row_scale_tile_row_q <= body.row_scale_addr;
      row_scale_q <= body.row_scale_addr;
      col_tile_row_q <= body.col_addr;
      col_tile_q <= body.col_addr;
      col_scale_tile_row_q <= body.col_scale_addr;
      col_scale_q <= body.col_scale_addr;
      meta_tile_row_q <= body.meta_addr;
      meta_tile_q <= body.meta_addr;
    end else if (issue) begin
      if (!row_end) begin
        half_q <= 1'b1;
      end else if (!tile_end) begin
        half_q <= 1'b0;
        row_q <= row_q + 1'b1;
        src_line_q <= src_line_q + src_stride_q;
        row_line_q <= row_line_q + row_stride_q;
      end else if (!tile_row_end) begin
        half_q <= 1'b0;
        row_q <= '0;
        tile_col_q <= tile_col_q + 1'b1;
        src_tile_q <= src_tile_q + src_tile_bytes;
        src_line_q <= src_tile_q + src_tile_bytes;
        row_tile_q <= row_tile_q + row_block_bytes;
        row_line_q <= row_tile_q + row_block_bytes;
        row_scale_q <= row_scale_q + row_scale_stride_q;
        col_tile_q <= col_tile_q + (col_stride_q << INDEX_W);
        col_scale_q <= col_scale_q + byte_addr_t'(LANES);
        meta_tile_q <= meta_tile_q + byte_addr_t'(META_STRIDE_UNIT);
      end else begin
        half_q <= 1'b0;
        row_q <= '0;
        tile_col_q <= '0;
        tile_row_q <= tile_row_q + 1'b1;
        src_tile_row_q <= src_tile_row_q + (src_stride_q << INDEX_W);
        src_tile_q <= src_tile_row_q + (src_stride_q << INDEX_W);
        src_line_q <= src_tile_row_q + (src_stride_q << INDEX_W);
        row_tile_row_q <= row_tile_row_q + (row_stride_q << INDEX_W);
        row_tile_q <= row_tile_row_q + (row_stride_q << INDEX_W);
        row_line_q <= row_tile_row_q + (row_stride_q << INDEX_W);
        row_scale_tile_row_q <= row_scale_tile_row_q + byte_addr_t'(LANES);
        row_scale_q <= row_scale_tile_row_q + byte_addr_t'(LANES);
        col_tile_row_q <= col_tile_row_q + block_bytes;
        col_tile_q <= col_tile_row_q + block_bytes;
        col_scale_tile_row_q <= col_scale_tile_row_q + col_scale_stride_q;
        col_scale_q <= col_scale_tile_row_q + col_scale_stride_q;
        meta_tile_row_q <= meta_tile_row_q + meta_stride_q;
        meta_tile_q <= meta_tile_row_q + meta_stride_q;
      end
    end
  end

  // Tags from the issue, data from the scratchpad, both in push order
  logic                               tag_queue_valid;
  logic                               tag_queue_ready;
  qnt_tag_t                           tag_queue_data;
  logic                               tag_slice_ready;
  logic     [$clog2(TAG_DEPTH+1)-1:0] tag_queue_level;

  czn_fifo #(
      .WIDTH($bits(qnt_tag_t)),
      .DEPTH(TAG_DEPTH)
  ) u_tags (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(issue),
      .push_ready(tag_push_ready),
      .push_data (issue_tag),
      .pop_valid (tag_queue_valid),
      .pop_ready (tag_queue_ready),
      .pop_data  (tag_queue_data),
      .level     (tag_queue_level)
  );

  // The head tag comes from a register, not through the queue's read multiplexer, because the
  // unpacker's column compare and normalization follow it in the same cycle. A tag is queued
  // at least six cycles before its data returns, so it always waits there first.
  czn_skid #(
      .WIDTH($bits(qnt_tag_t))
  ) u_tag_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tag_queue_valid),
      .in_ready (tag_slice_ready),
      .in_data  (tag_queue_data),
      .out_valid(tag_valid),
      .out_ready(pop),
      .out_data (pair_tag)
  );

  assign tag_queue_ready = tag_slice_ready;

  // Tags from the issue to the pop of their pair, and room for one more next cycle, kept in a
  // register so that a read issues from flops. Like the queue's own ready it is low in the cycle
  // reset is released. A tag is freed in the cycle its pair leaves, not when it moves into the
  // output slice, so every read with a tag fits the data queue.
  // The writers' guess that the reader streams is active_q && tag_room_q, passed a cycle ahead.
  assign tags_next = tags_q + OUTSTANDING_W'(issue) - OUTSTANDING_W'(pop);
  assign tag_room = (tags_next < OUTSTANDING_W'(RSP_DEPTH));
  assign active_next = start || (active_q && !(issue && job_end));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_q     <= '0;
      tag_room_q <= 1'b0;
    end else begin
      tags_q     <= tags_next;
      tag_room_q <= tag_room;
    end
  end

  assign ahead_busy = active_next;
  assign ahead_stream = active_next && tag_room;
  assign outstanding = OUTSTANDING_W'(tag_queue_level) + OUTSTANDING_W'(tag_valid)
      + OUTSTANDING_W'(!tag_slice_ready);

  czn_fifo #(
      .WIDTH(PAIR_W),
      .DEPTH(RSP_DEPTH)
  ) u_data (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(spm_qnt_rd_rsp_valid),
      .push_ready(rsp_push_ready),
      .push_data (spm_qnt_rd_rsp_rdata),
      .pop_valid (pair_valid),
      .pop_ready (pair_ready),
      .pop_data  (pair_data),
      .level     ()
  );

endmodule
