// Tile write-back to the scratchpad, one row at a time. A sequencer walks the
// rows of each finished tile, the next stage reads the row, converts it to
// BF16 if asked and shifts it to its byte offset inside a two-request window,
// and the issue stage passes one or two requests of the port's width to a
// register slice that drives the port. The tile buffer is freed, and the job
// reported done, when its last request is granted.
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
    input  logic                     [      2*GRID-1:0][31:0] buffer_writeback_row,
    // Scratchpad write port
    output logic                                              acc_wr_spm_req_valid,
    input  logic                                              spm_acc_wr_req_ready,
    output czn_pkg::spm_cmd_t                                 acc_wr_spm_req,
    output logic                     [       WORDS-1:0]       acc_wr_spm_req_word_en,
    output czn_pkg::spm_word_t       [       WORDS-1:0]       acc_wr_spm_req_wdata,
    output czn_pkg::spm_mask_t       [       WORDS-1:0]       acc_wr_spm_req_wmask,
    // Job done
    output logic                                              acc_cmd_done_valid,
    input  logic                                              cmd_acc_done_ready,
    output czn_pkg::job_done_t                                acc_cmd_done
);

  localparam int unsigned COLS = 2 * GRID;
  localparam int unsigned ROW_BYTES = 4 * COLS;
  localparam int unsigned WORD_BYTES = czn_pkg::SPM_WORD_BYTES;
  localparam int unsigned GROUP_BYTES = WORD_BYTES * WORDS;
  localparam int unsigned WINDOW_BYTES = 2 * GROUP_BYTES;
  localparam int unsigned WORD_SHIFT = $clog2(WORD_BYTES);
  localparam int unsigned GROUP_SHIFT = $clog2(GROUP_BYTES);
  localparam int unsigned BYTE_COUNT_W = $clog2(ROW_BYTES + 1);
  localparam int unsigned ADDR_W = czn_pkg::SPM_ADDR_W;

  // A row must fit in one request window
  if (ROW_BYTES > GROUP_BYTES) begin : g_row_too_wide
    $error("czn_acc_writeback: a tile row is wider than one scratchpad request");
  end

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
  // row count already covers dual tiles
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
  logic      [       4:0]       w1_cols_q;
  logic      [ADDR_W-1:0]       w1_addr_q;
  logic      [  COLS-1:0][31:0] w1_row_q;
  logic                         w2_ready;

  assign w1_ready = !w1_valid_q || w2_ready;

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

  // Stage w2: issue one or two requests
  typedef struct packed {
    czn_pkg::spm_cmd_t              cmd;
    logic [WORDS-1:0]               word_en;
    czn_pkg::spm_word_t [WORDS-1:0] wdata;
    czn_pkg::spm_mask_t [WORDS-1:0] wmask;
    logic                           row_end;
    row_info_t                      info;
  } request_t;

  logic                                        w2_valid_q;
  logic                                        w2_second_q;
  logic                                        w2_need_second_q;
  row_info_t                                   w2_info_q;
  logic                [WINDOW_BYTES-1:0][7:0] w2_bytes_q;
  logic                [WINDOW_BYTES-1:0]      w2_mask_q;
  czn_pkg::spm_waddr_t                         w2_word_addr_q;
  czn_pkg::spm_waddr_t                         w2_second_addr_q;
  logic                                        w2_load;
  logic                                        w2_hold;
  logic                                        w2_take;
  logic                                        w2_final;
  logic                                        w2_finish;
  logic                                        next_ready;
  request_t                                    w2_request;
  logic                                        last_pending_q;
  logic                                        done_valid_q;
  czn_pkg::job_tag_t                           done_tag_q;

  // A job's last row waits until the previous job's done has been taken, so at most one
  // done is ever owed.
  assign w2_hold   = w2_info_q.last_row && w2_info_q.job_last && last_pending_q;
  assign w2_take   = w2_valid_q && !w2_hold && next_ready;
  assign w2_final  = w2_second_q || !w2_need_second_q;
  assign w2_finish = w2_take && w2_final;
  assign w2_ready  = !w2_valid_q || w2_finish;
  assign w2_load   = w1_valid_q && w2_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w2_valid_q  <= 1'b0;
      w2_second_q <= 1'b0;
    end else begin
      if (w2_ready) begin
        w2_valid_q <= w1_valid_q;
      end
      if (w2_load || w2_finish) begin
        w2_second_q <= 1'b0;
      end else if (w2_take) begin
        w2_second_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w2_load) begin
      w2_info_q <= w1_info_q;
      w2_bytes_q <= window_bytes;
      w2_mask_q <= window_mask;
      w2_need_second_q <= (window_mask[WINDOW_BYTES-1:GROUP_BYTES] != '0);
      w2_word_addr_q <= row_word_addr;
      w2_second_addr_q <= row_word_addr + czn_pkg::spm_waddr_t'(WORDS);
    end
  end

  always_comb begin
    w2_request.cmd.write = 1'b1;
    w2_request.cmd.addr  = w2_second_q ? w2_second_addr_q : w2_word_addr_q;
    for (int word = 0; word < WORDS; word++) begin
      w2_request.wdata[word] = w2_second_q ? w2_bytes_q[GROUP_BYTES+word*WORD_BYTES+:WORD_BYTES]
                                           : w2_bytes_q[word*WORD_BYTES+:WORD_BYTES];
      w2_request.wmask[word] = w2_second_q ? w2_mask_q[GROUP_BYTES+word*WORD_BYTES+:WORD_BYTES]
                                           : w2_mask_q[word*WORD_BYTES+:WORD_BYTES];
      w2_request.word_en[word] = (w2_request.wmask[word] != '0);
    end
    w2_request.row_end = w2_final;
    w2_request.info = w2_info_q;
  end

  // Stage w3: request slice
  // The port is driven from the slice's output register, and the grant only reloads the slice.
  logic      w3_valid;
  logic      w3_grant;
  logic      w3_finish;
  request_t  w3_request;
  row_info_t w3_info;

  czn_skid #(
      .WIDTH($bits(request_t))
  ) u_request (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w2_valid_q && !w2_hold),
      .in_ready (next_ready),
      .in_data  (w2_request),
      .out_valid(w3_valid),
      .out_ready(spm_acc_wr_req_ready),
      .out_data (w3_request)
  );

  assign acc_wr_spm_req_valid = w3_valid;
  assign acc_wr_spm_req = w3_request.cmd;
  assign acc_wr_spm_req_word_en = w3_request.word_en;
  assign acc_wr_spm_req_wdata = w3_request.wdata;
  assign acc_wr_spm_req_wmask = w3_request.wmask;
  assign w3_grant = w3_valid && spm_acc_wr_req_ready;
  assign w3_finish = w3_grant && w3_request.row_end;
  assign w3_info = w3_request.info;

  // Tile freed and job done on the last grant
  assign writeback_tile_free_valid = w3_finish && w3_info.last_row;
  assign writeback_tile_free_tag = w3_info.tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pending_q <= 1'b0;
      done_valid_q   <= 1'b0;
    end else begin
      if (w2_finish && w2_info_q.last_row && w2_info_q.job_last) begin
        last_pending_q <= 1'b1;
      end else if (done_valid_q && cmd_acc_done_ready) begin
        last_pending_q <= 1'b0;
      end
      if (w3_finish && w3_info.last_row && w3_info.job_last) begin
        done_valid_q <= 1'b1;
      end else if (cmd_acc_done_ready) begin
        done_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w3_finish && w3_info.last_row && w3_info.job_last) begin
      done_tag_q <= w3_info.job_tag;
    end
  end

  assign acc_cmd_done_valid = done_valid_q;
  assign acc_cmd_done.tag = done_tag_q;
  assign acc_cmd_done.status = czn_pkg::STATUS_OK;

endmodule
