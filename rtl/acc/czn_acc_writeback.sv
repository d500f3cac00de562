// Tile write-back to the scratchpad, one row at a time. A sequencer walks the
// rows of each finished tile, the next stage reads the row, converts it to
// BF16 if asked and shifts it to its byte offset inside a window of three
// port-wide requests, and the request register that drives the port takes one
// to three requests from each row. A tile buffer is freed when its last
// request is pushed, and a job is reported done after the grant pulse of its
// last one.
module czn_acc_writeback
  import czn_acc_pkg::*;
#(
    parameter  czn_pkg::czn_build_e BUILD = czn_pkg::CZN_BUILD_SMALL,
    localparam int unsigned         GRID  = czn_pkg::build_grid(BUILD),
    localparam int unsigned         WORDS = czn_pkg::build_wide_port_words(BUILD)
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    // Tile buffers
    input  czn_acc_pkg::tile_state_e [TILE_BUFFERS-1:0]       tile_writeback_state,
    input  czn_pkg::acc_tile_t       [TILE_BUFFERS-1:0]       tile_writeback_desc,
    output logic                                              writeback_tile_start_valid,
    output czn_acc_pkg::tile_tag_t                            writeback_tile_start_tag,
    output logic                                              writeback_tile_free_valid,
    output czn_acc_pkg::tile_tag_t                            writeback_tile_free_tag,
    output czn_acc_pkg::tile_tag_t                            writeback_buffer_tag,
    output czn_acc_pkg::tile_row_t                            writeback_buffer_row,
    input  logic                     [      4*GRID-1:0][31:0] buffer_writeback_row,
    // Scratchpad write port
    output logic                                              acc_wr_spm_req_valid,
    input  logic                                              spm_acc_wr_req_ready,
    input  logic                                              spm_acc_wr_grant,
    output czn_pkg::spm_cmd_t                                 acc_wr_spm_req,
    output logic                     [       WORDS-1:0]       acc_wr_spm_req_word_en,
    output czn_pkg::spm_word_t       [       WORDS-1:0]       acc_wr_spm_req_wdata,
    output czn_pkg::spm_mask_t       [       WORDS-1:0]       acc_wr_spm_req_wmask,
    output logic                                              writeback_pending,
    // Job done
    output logic                                              acc_cmd_done_valid,
    input  logic                                              cmd_acc_done_ready,
    output czn_pkg::job_done_t                                acc_cmd_done
);

  localparam int unsigned COLS = 4 * GRID;
  localparam int unsigned ROW_BYTES = 4 * COLS;
  localparam int unsigned WORD_BYTES = czn_pkg::SPM_WORD_BYTES;
  localparam int unsigned GROUP_BYTES = WORD_BYTES * WORDS;
  // An unaligned row of ROW_BYTES touches one group more than an aligned one
  localparam int unsigned WINDOW_GROUPS = (ROW_BYTES + GROUP_BYTES - 1) / GROUP_BYTES + 1;
  localparam int unsigned WINDOW_BYTES = WINDOW_GROUPS * GROUP_BYTES;
  localparam int unsigned WORD_SHIFT = $clog2(WORD_BYTES);
  localparam int unsigned GROUP_SHIFT = $clog2(GROUP_BYTES);
  localparam int unsigned BYTE_COUNT_W = $clog2(ROW_BYTES + 1);
  localparam int unsigned ADDR_W = czn_pkg::SPM_ADDR_W;

  typedef struct packed {
    tile_tag_t         tag;
    logic              last_row;
    logic              job_last;
    czn_pkg::job_tag_t job_tag;
  } row_info_t;

  // Row sequencer
  logic                            sequencer_active_q;
  tile_tag_t                       sequencer_tag_q;
  tile_row_t                       sequencer_row_q;
  logic               [ADDR_W-1:0] sequencer_addr_q;
  // Address bits above the scratchpad alias, the loops use bias_en, and the
  // row and column counts already cover dual and sparse tiles
  /* verilator lint_off UNUSEDSIGNAL */
  czn_pkg::acc_tile_t              sequencer_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            sequencer_start;
  logic                            sequencer_last_row;
  logic                            sequencer_advance;
  logic                            w1_ready;

  assign sequencer_desc = tile_writeback_desc[sequencer_tag_q];
  assign sequencer_start = !sequencer_active_q && (tile_writeback_state[sequencer_tag_q] == TILE_READY);
  assign sequencer_last_row = ({1'b0, sequencer_row_q} + 6'd1 == sequencer_desc.rows);
  assign sequencer_advance = sequencer_active_q && w1_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sequencer_active_q <= 1'b0;
      sequencer_tag_q <= '0;
    end else if (sequencer_start) begin
      sequencer_active_q <= 1'b1;
    end else if (sequencer_advance && sequencer_last_row) begin
      sequencer_active_q <= 1'b0;
      sequencer_tag_q <= sequencer_tag_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (sequencer_start) begin
      sequencer_row_q  <= '0;
      sequencer_addr_q <= sequencer_desc.c_addr[ADDR_W-1:0];
    end else if (sequencer_advance) begin
      sequencer_row_q  <= sequencer_row_q + 1'b1;
      sequencer_addr_q <= sequencer_addr_q + sequencer_desc.c_stride[ADDR_W-1:0];
    end
  end

  assign writeback_tile_start_valid = sequencer_start;
  assign writeback_tile_start_tag = sequencer_tag_q;
  assign writeback_buffer_tag = sequencer_tag_q;
  assign writeback_buffer_row = sequencer_row_q;

  // Stage w1: row read from the tile buffer
  logic                         w1_valid_q;
  row_info_t                    w1_info_q;
  logic                         w1_out_bf16_q;
  logic      [       5:0]       w1_cols_q;
  logic      [ADDR_W-1:0]       w1_addr_q;
  logic      [  COLS-1:0][31:0] w1_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w1_valid_q <= 1'b0;
    end else if (w1_ready) begin
      w1_valid_q <= sequencer_advance;
    end
  end

  always_ff @(posedge clk) begin
    if (sequencer_advance) begin
      w1_info_q.tag <= sequencer_tag_q;
      w1_info_q.last_row <= sequencer_last_row;
      w1_info_q.job_last <= sequencer_desc.job_last;
      w1_info_q.job_tag <= sequencer_desc.job_tag;
      w1_out_bf16_q <= sequencer_desc.out_bf16;
      w1_cols_q <= sequencer_desc.cols;
      w1_addr_q <= sequencer_addr_q;
      w1_row_q <= buffer_writeback_row;
    end
  end

  // Pack the row and place it at its byte offset
  logic                [   ROW_BYTES-1:0][7:0] row_bytes;
  logic                [BYTE_COUNT_W-1:0]      row_byte_count;
  logic                [   ROW_BYTES-1:0]      row_mask;
  logic                [ GROUP_SHIFT-1:0]      row_offset;
  logic                [WINDOW_BYTES-1:0][7:0] window_bytes;
  logic                [WINDOW_BYTES-1:0]      window_mask;
  czn_pkg::spm_waddr_t                         row_word_addr;

  always_comb begin
    row_bytes = '0;
    for (int column = 0; column < COLS; column++) begin
      if (w1_out_bf16_q) begin
        row_bytes[2*column+:2] = fp32_to_bf16(w1_row_q[column]);
      end else begin
        row_bytes[4*column+:4] = w1_row_q[column];
      end
    end
  end

  assign row_byte_count = w1_out_bf16_q ? BYTE_COUNT_W'({w1_cols_q, 1'b0}) :
      BYTE_COUNT_W'({w1_cols_q, 2'b00});

  always_comb begin
    for (int byte_index = 0; byte_index < ROW_BYTES; byte_index++) begin
      row_mask[byte_index] = (BYTE_COUNT_W'(byte_index) < row_byte_count);
    end
  end

  assign row_offset = w1_addr_q[GROUP_SHIFT-1:0];
  assign window_bytes = (WINDOW_BYTES * 8)'(row_bytes) << {row_offset, 3'b000};
  assign window_mask = WINDOW_BYTES'(row_mask) << row_offset;
  assign row_word_addr = czn_pkg::spm_waddr_t'({
    w1_addr_q[ADDR_W-1:GROUP_SHIFT], {(GROUP_SHIFT - WORD_SHIFT) {1'b0}}
  });

  // Requests of the row, one per group of the window
  typedef struct packed {
    czn_pkg::spm_cmd_t              cmd;
    logic [WORDS-1:0]               word_en;
    czn_pkg::spm_word_t [WORDS-1:0] wdata;
    czn_pkg::spm_mask_t [WORDS-1:0] wmask;
    logic                           row_end;
    row_info_t                      info;
  } request_t;

  logic     [WINDOW_GROUPS-1:0] row_group_used;
  request_t [WINDOW_GROUPS-1:0] row_request;

  always_comb begin
    for (int group = 0; group < WINDOW_GROUPS; group++) begin
      row_group_used[group] = (window_mask[group*GROUP_BYTES+:GROUP_BYTES] != '0);
    end
  end

  always_comb begin
    for (int group = 0; group < WINDOW_GROUPS; group++) begin
      row_request[group].cmd.write = 1'b1;
      row_request[group].cmd.addr  = row_word_addr + czn_pkg::spm_waddr_t'(group * WORDS);
      for (int word = 0; word < WORDS; word++) begin
        row_request[group].wdata[word] =
            window_bytes[group*GROUP_BYTES+word*WORD_BYTES+:WORD_BYTES];
        row_request[group].wmask[word] = window_mask[group*GROUP_BYTES+word*WORD_BYTES+:WORD_BYTES];
        row_request[group].word_en[word] = (row_request[group].wmask[word] != '0);
      end
      row_request[group].row_end = (group == WINDOW_GROUPS - 1) || !row_group_used[group+1];
      row_request[group].info = w1_info_q;
    end
  end

  // Stage w2: request register and the later requests of a row
  // The register drives the port, and ready only reloads it. A row's later requests wait in
  // their own registers, lowest address first, and go out next.
  localparam int unsigned REST = WINDOW_GROUPS - 1;

  logic                         request_valid_q;
  request_t                     request_q;
  logic              [REST-1:0] rest_valid_q;
  request_t          [REST-1:0] rest_q;
  logic                         request_load;
  logic                         request_fill;
  logic                         request_push;
  logic                         w1_hold;
  logic                         w1_take;
  logic                         last_pending_q;
  logic                         done_valid_q;
  czn_pkg::job_tag_t            done_tag_q;

  // A job's last row waits until the previous job's done has been taken, so at most one
  // done is ever owed.
  assign w1_hold = w1_info_q.last_row && w1_info_q.job_last && last_pending_q;
  assign request_load = !request_valid_q || spm_acc_wr_req_ready;
  assign w1_take = w1_valid_q && !w1_hold && !rest_valid_q[0] && request_load;
  assign w1_ready = !w1_valid_q || w1_take;
  assign request_fill = request_load && (rest_valid_q[0] || (w1_valid_q && !w1_hold));
  assign request_push = request_valid_q && spm_acc_wr_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
      rest_valid_q <= '0;
    end else begin
      if (request_load) begin
        request_valid_q <= request_fill;
      end
      if (w1_take) begin
        rest_valid_q <= row_group_used[WINDOW_GROUPS-1:1];
      end else if (request_load) begin
        rest_valid_q <= rest_valid_q >> 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (request_fill) begin
      request_q <= rest_valid_q[0] ? rest_q[0] : row_request[0];
    end
    if (w1_take) begin
      rest_q <= row_request[WINDOW_GROUPS-1:1];
    end else if (request_load && rest_valid_q[0]) begin
      rest_q <= rest_q >> $bits(request_t);
    end
  end

  assign acc_wr_spm_req_valid = request_valid_q;
  assign acc_wr_spm_req = request_q.cmd;
  assign acc_wr_spm_req_word_en = request_q.word_en;
  assign acc_wr_spm_req_wdata = request_q.wdata;
  assign acc_wr_spm_req_wmask = request_q.wmask;

  // Tile freed once its last request is pushed
  logic request_row_done;
  logic request_job_end;

  assign request_row_done = request_push && request_q.row_end;
  assign request_job_end = request_row_done && request_q.info.last_row && request_q.info.job_last;
  assign writeback_tile_free_valid = request_row_done && request_q.info.last_row;
  assign writeback_tile_free_tag = request_q.info.tag;

  // Pushed writes waiting for their grant pulse, oldest at bit 0, each marked when it ends a
  // job. The request queue holds two and the pulse comes a cycle after the grant, so no more
  // than three wait.
  localparam int unsigned PENDING = 4;
  localparam int unsigned PENDING_W = $clog2(PENDING + 1);

  logic [  PENDING-1:0] pending_end_q;
  logic [PENDING_W-1:0] pending_q;
  logic [  PENDING-1:0] pending_end_next;
  logic [PENDING_W-1:0] pending_after_grant;

  always_comb begin
    pending_end_next = spm_acc_wr_grant ? (pending_end_q >> 1) : pending_end_q;
    pending_after_grant = pending_q - PENDING_W'(spm_acc_wr_grant);
    if (request_push) begin
      pending_end_next[pending_after_grant[$clog2(PENDING)-1:0]] = request_job_end;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_end_q <= '0;
      pending_q <= '0;
    end else if (request_push || spm_acc_wr_grant) begin
      pending_end_q <= pending_end_next;
      pending_q <= pending_after_grant + PENDING_W'(request_push);
    end
  end

  assign writeback_pending = (pending_q != '0);

  // Job done after the grant pulse of its last write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pending_q <= 1'b0;
      done_valid_q   <= 1'b0;
    end else begin
      if (w1_take && w1_info_q.last_row && w1_info_q.job_last) begin
        last_pending_q <= 1'b1;
      end else if (done_valid_q && cmd_acc_done_ready) begin
        last_pending_q <= 1'b0;
      end
      if (spm_acc_wr_grant && pending_end_q[0]) begin
        done_valid_q <= 1'b1;
      end else if (cmd_acc_done_ready) begin
        done_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (request_job_end) begin
      done_tag_q <= request_q.info.job_tag;
    end
  end

  assign acc_cmd_done_valid = done_valid_q;
  assign acc_cmd_done.tag = done_tag_q;
  assign acc_cmd_done.status = czn_pkg::STATUS_OK;

endmodule
