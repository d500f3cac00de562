// Accumulator unit: one normalizer and one FP32 accumulate loop per engine
// pipe, two tile buffers, and the scratchpad write-back. A tile descriptor
// from opf claims the next free buffer, which fills as the slots' last blocks
// leave the loops and is then written back row by row. Pipe 1 holds rows
// 2G and up of a dual tile, or columns 2G and up of a sparse tile. opf holds
// one credit per free buffer and gets it back as a pulse when a buffer is freed.
module czn_acc
  import czn_acc_pkg::*;
#(
    parameter  czn_pkg::czn_build_e BUILD = czn_pkg::CZN_BUILD_SMALL,
    localparam int unsigned         GRID  = czn_pkg::build_grid(BUILD),
    localparam int unsigned         WORDS = czn_pkg::build_wide_port_words(BUILD)
) (
    input  logic                                                             clk,
    input  logic                                                             rst_n,
    // Dot-product grid
    input  czn_pkg::dpe_result_t [                  GRID-1:0][GRID-1:0][1:0] dpe_acc_result,
    // Tiles from opf
    input  logic                                                             opf_acc_tile_valid,
    output logic                                                             acc_opf_tile_ready,
    input  czn_pkg::acc_tile_t                                               opf_acc_tile,
    // Columns past 4G do not exist in the small build
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 [czn_pkg::TILE_COLS_MAX-1:0][    31:0]      opf_acc_tile_bias,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                             acc_opf_credit,
    // Scratchpad write port
    output logic                                                             acc_wr_spm_req_valid,
    input  logic                                                             spm_acc_wr_req_ready,
    input  logic                                                             spm_acc_wr_grant,
    output czn_pkg::spm_cmd_t                                                acc_wr_spm_req,
    output logic                 [                 WORDS-1:0]                acc_wr_spm_req_word_en,
    output czn_pkg::spm_word_t   [                 WORDS-1:0]                acc_wr_spm_req_wdata,
    output czn_pkg::spm_mask_t   [                 WORDS-1:0]                acc_wr_spm_req_wmask,
    // Job done
    output logic                                                             acc_cmd_done_valid,
    input  logic                                                             cmd_acc_done_ready,
    output czn_pkg::job_done_t                                               acc_cmd_done,
    output logic                                                             acc_busy
);

  localparam int unsigned COLS = 2 * GRID;

  // Tile buffer bookkeeping
  tile_state_e        [TILE_BUFFERS-1:0]                             tile_state_q;
  czn_pkg::acc_tile_t [TILE_BUFFERS-1:0]                             tile_desc_q;
  logic               [TILE_BUFFERS-1:0][PIPES-1:0][ COLS-1:0][31:0] tile_bias_q;
  tile_tag_t                                                         load_tag_q;
  logic                                                              accept_enable_q;
  logic                                                              tile_accept;
  logic                                                              tile_filled;
  tile_tag_t                                                         tile_filled_tag;
  logic                                                              writeback_tile_start_valid;
  tile_tag_t                                                         writeback_tile_start_tag;
  logic                                                              writeback_tile_free_valid;
  tile_tag_t                                                         writeback_tile_free_tag;
  logic               [        GRID-1:0][ GRID-1:0][PIPES-1:0]       loop_buffer_valid_l4;
  acc_result_t        [        GRID-1:0][ GRID-1:0][PIPES-1:0]       loop_buffer_result_l4;

  // The tile FIFO stays closed in the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_enable_q <= 1'b0;
    end else begin
      accept_enable_q <= 1'b1;
    end
  end

  assign acc_opf_tile_ready = accept_enable_q && (tile_state_q[load_tag_q] == TILE_FREE);
  assign tile_accept = opf_acc_tile_valid && acc_opf_tile_ready;

  // Every engine pipe sees the same slot in the same cycle, so the last
  // block of slot 3 at engine (0, 0) pipe 0 marks the whole tile filled.
  assign tile_filled = loop_buffer_valid_l4[0][0][0]
      && loop_buffer_result_l4[0][0][0].ctrl.last
      && (loop_buffer_result_l4[0][0][0].ctrl.slot == 2'(SLOTS - 1));
  assign tile_filled_tag = loop_buffer_result_l4[0][0][0].ctrl.tile;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_tag_q <= '0;
    end else if (tile_accept) begin
      load_tag_q <= load_tag_q + 1'b1;
    end
  end

  for (genvar tag = 0; tag < TILE_BUFFERS; tag++) begin : g_tile
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tile_state_q[tag] <= TILE_FREE;
      end else if (tile_accept && load_tag_q == tile_tag_t'(tag)) begin
        tile_state_q[tag] <= TILE_FILL;
      end else if (tile_filled && tile_filled_tag == tile_tag_t'(tag)) begin
        tile_state_q[tag] <= TILE_READY;
      end else if (writeback_tile_start_valid && writeback_tile_start_tag == tile_tag_t'(tag)) begin
        tile_state_q[tag] <= TILE_WRITE;
      end else if (writeback_tile_free_valid && writeback_tile_free_tag == tile_tag_t'(tag)) begin
        tile_state_q[tag] <= TILE_FREE;
      end
    end

    // Bias per pipe. Pipe 1 adds the upper columns in a sparse tile and the
    // same columns as pipe 0 otherwise, so the loops never look at the mode.
    always_ff @(posedge clk) begin
      if (tile_accept && load_tag_q == tile_tag_t'(tag)) begin
        tile_desc_q[tag] <= opf_acc_tile;
        tile_bias_q[tag][0] <= opf_acc_tile.bias_en ? opf_acc_tile_bias[COLS-1:0] : '0;
        tile_bias_q[tag][1] <= !opf_acc_tile.bias_en ? '0
            : opf_acc_tile.sparse ? opf_acc_tile_bias[2*COLS-1:COLS] : opf_acc_tile_bias[COLS-1:0];
      end
    end
  end

  // Credit back to opf
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_opf_credit <= 1'b0;
    end else begin
      acc_opf_credit <= writeback_tile_free_valid;
    end
  end

  // Engine pipes
  for (genvar row = 0; row < GRID; row++) begin : g_row
    for (genvar column = 0; column < GRID; column++) begin : g_column
      for (genvar pipe = 0; pipe < PIPES; pipe++) begin : g_pipe
        logic         [TILE_BUFFERS-1:0][1:0][31:0] tile_norm_bias;
        logic                                       norm_loop_valid_n2;
        acc_operand_t                               norm_loop_operand_n2;

        for (genvar tag = 0; tag < TILE_BUFFERS; tag++) begin : g_bias
          assign tile_norm_bias[tag] = tile_bias_q[tag][pipe][2*column+:2];
        end

        czn_acc_norm u_norm (
            .clk                 (clk),
            .rst_n               (rst_n),
            .dpe_norm_result     (dpe_acc_result[row][column][pipe]),
            .tile_norm_bias      (tile_norm_bias),
            .norm_loop_valid_n2  (norm_loop_valid_n2),
            .norm_loop_operand_n2(norm_loop_operand_n2)
        );

        czn_acc_loop u_loop (
            .clk                  (clk),
            .rst_n                (rst_n),
            .norm_loop_valid_n2   (norm_loop_valid_n2),
            .norm_loop_operand_n2 (norm_loop_operand_n2),
            .loop_buffer_valid_l4 (loop_buffer_valid_l4[row][column][pipe]),
            .loop_buffer_result_l4(loop_buffer_result_l4[row][column][pipe])
        );
      end
    end
  end

  // Tile buffers and write-back
  tile_tag_t                    writeback_buffer_tag;
  logic                         writeback_pending;
  tile_row_t                    writeback_buffer_row;
  logic      [2*COLS-1:0][31:0] buffer_writeback_row;

  czn_acc_tile_buffer #(
      .GRID(GRID)
  ) u_tile_buffer (
      .clk                  (clk),
      .loop_buffer_valid_l4 (loop_buffer_valid_l4),
      .loop_buffer_result_l4(loop_buffer_result_l4),
      .writeback_buffer_tag (writeback_buffer_tag),
      .writeback_buffer_row (writeback_buffer_row),
      .buffer_writeback_row (buffer_writeback_row)
  );

  czn_acc_writeback #(
      .BUILD(BUILD)
  ) u_writeback (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .tile_writeback_state      (tile_state_q),
      .tile_writeback_desc       (tile_desc_q),
      .writeback_tile_start_valid(writeback_tile_start_valid),
      .writeback_tile_start_tag  (writeback_tile_start_tag),
      .writeback_tile_free_valid (writeback_tile_free_valid),
      .writeback_tile_free_tag   (writeback_tile_free_tag),
      .writeback_buffer_tag      (writeback_buffer_tag),
      .writeback_buffer_row      (writeback_buffer_row),
      .buffer_writeback_row      (buffer_writeback_row),
      .acc_wr_spm_req_valid      (acc_wr_spm_req_valid),
      .spm_acc_wr_req_ready      (spm_acc_wr_req_ready),
      .spm_acc_wr_grant          (spm_acc_wr_grant),
      .acc_wr_spm_req            (acc_wr_spm_req),
      .acc_wr_spm_req_word_en    (acc_wr_spm_req_word_en),
      .acc_wr_spm_req_wdata      (acc_wr_spm_req_wdata),
      .acc_wr_spm_req_wmask      (acc_wr_spm_req_wmask),
      .writeback_pending         (writeback_pending),
      .acc_cmd_done_valid        (acc_cmd_done_valid),
      .cmd_acc_done_ready        (cmd_acc_done_ready),
      .acc_cmd_done              (acc_cmd_done)
  );

  // Busy while a tile, its credit, a write's grant pulse or a done is outstanding
  always_comb begin
    acc_busy = acc_cmd_done_valid || acc_opf_credit || writeback_pending;
    for (int tag = 0; tag < TILE_BUFFERS; tag++) begin
      acc_busy |= (tile_state_q[tag] != TILE_FREE);
    end
  end

endmodule
