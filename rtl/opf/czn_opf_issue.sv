// Grid issue. Once the A, B and scale staging buffers of the head chunk are full it drives, for
// each K block, the four slots on consecutive cycles (each held four phases in MXINT8 pairs),
// with rows and columns past M and N forced to zero. A sparse slot carries two compressed B
// blocks per bus with their metadata, and kept elements whose position lies past K are zeroed
// here. A tile's descriptor goes to acc first, and the tile's first block waits for a credit.
// A chunk never stalls once started, so we hand its buffers back to the fetch stages
// RELEASE_AHEAD issues before its last one, and we tell them which buffer we start on next and
// whether that is within URGENT_CYCLES cycles.
module czn_opf_issue #(
    parameter int unsigned GRID = 4,
    parameter int unsigned CHUNK_BLOCKS = 4,
    parameter int unsigned URGENT_CYCLES = 8,
    localparam int unsigned ENTRIES = 2 * GRID,
    localparam int unsigned STAGE_BLOCKS = 2 * CHUNK_BLOCKS,
    localparam int unsigned BIAS_WORDS = 2 * ENTRIES * 4 / czn_pkg::SPM_WORD_BYTES + 1,
    localparam int unsigned META_STAGE_WORDS = 2 * ENTRIES * czn_pkg::SPARSE_META_W / czn_pkg::SPM_WORD_W
) (
    input logic clk,
    input logic rst_n,
    input logic chunk_valid,
    output logic chunk_ready,
    // Only the tile and grid fields of the chunk are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input czn_opf_pkg::chunk_t chunk,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [1:0] a_stage_full,
    input czn_pkg::spm_word_t [1:0][ENTRIES-1:0][STAGE_BLOCKS-1:0] a_stage_data,
    input logic [1:0][STAGE_BLOCKS-1:0][ENTRIES-1:0][7:0] a_stage_scale0,
    input logic [1:0][STAGE_BLOCKS-1:0][ENTRIES-1:0][7:0] a_stage_scale1,
    input logic [1:0] b_stage_full,
    input czn_pkg::spm_word_t [1:0][ENTRIES-1:0][STAGE_BLOCKS-1:0] b_stage_data,
    input logic [1:0][STAGE_BLOCKS-1:0][ENTRIES-1:0][7:0] b_stage_scale0,
    input logic [1:0][STAGE_BLOCKS-1:0][ENTRIES-1:0][7:0] b_stage_scale1,
    input czn_pkg::spm_word_t [1:0][BIAS_WORDS-1:0] b_stage_bias,
    input czn_pkg::spm_word_t [1:0][STAGE_BLOCKS-1:0][META_STAGE_WORDS-1:0] b_stage_meta,
    input logic [1:0] s_stage_full,
    output logic stage_release,
    output logic need_buffer,
    output logic need_soon,
    output czn_pkg::opnd_bus_t [GRID-1:0] opf_dpe_a_bus,
    output czn_pkg::opnd_bus_t [GRID-1:0] opf_dpe_b_bus,
    output czn_pkg::opnd_meta_t [GRID-1:0] opf_dpe_b_meta,
    output czn_pkg::grid_ctrl_t opf_dpe_ctrl,
    output logic opf_acc_tile_valid,
    input logic acc_opf_tile_ready,
    output czn_pkg::acc_tile_t opf_acc_tile,
    output logic [czn_pkg::TILE_COLS_MAX-1:0][31:0] opf_acc_tile_bias,
    input logic acc_opf_credit,
    output logic opf_cmd_busy,
    output logic [15:0] opf_cmd_macs
);
  import czn_pkg::*;
  import czn_opf_pkg::*;

  localparam int unsigned BLOCK_W = $clog2(STAGE_BLOCKS);
  localparam int unsigned CREDITS = 2;
  localparam int unsigned MACS_PER_ENGINE = BLOCK_ELEMS;

  logic                  buffer_q;
  logic [   BLOCK_W-1:0] block_q;
  logic [           1:0] slot_q;
  logic [           1:0] phase_q;
  logic                  pushed_q;
  logic                  running_q;
  logic [           1:0] credits_q;
  logic [TILE_TAG_W-1:0] tile_tag_q;

  logic                  int8_pair;
  logic                  head_ready;
  logic                  need_tile;
  logic                  tile_fire;
  logic                  tile_first_block;
  logic                  credit_ok;
  logic                  issue;
  logic                  last_phase;
  logic                  last_slot;
  logic                  last_block;
  logic                  release_point;
  logic                  tm;
  logic                  tn;

  assign int8_pair = chunk.fmt_a == FMT_INT8 || chunk.fmt_b == FMT_INT8;
  assign head_ready = chunk_valid
      && (running_q || (a_stage_full[buffer_q] && b_stage_full[buffer_q] && s_stage_full[buffer_q]));
  assign need_tile = chunk.tile_first && !pushed_q;
  assign tile_fire = opf_acc_tile_valid && acc_opf_tile_ready;
  assign tile_first_block = chunk.tile_first && block_q == '0 && slot_q == '0 && phase_q == '0;
  assign credit_ok = !tile_first_block || credits_q != '0;
  assign issue = head_ready && (!need_tile || tile_fire) && credit_ok;
  assign last_phase = !int8_pair || phase_q == 2'd3;
  assign last_slot = slot_q == 2'd3;
  assign last_block = block_q == BLOCK_W'(chunk.blocks - 1'b1);
  assign chunk_ready = issue && last_phase && last_slot && last_block;

  // Early release
  localparam int unsigned LEFT_W = BLOCK_W + 4;

  logic [LEFT_W-1:0] issues_left;

  assign issues_left = int8_pair ? LEFT_W'({BLOCK_W'(chunk.blocks - 1'b1) - block_q, ~slot_q, ~phase_q})
      : LEFT_W'({BLOCK_W'(chunk.blocks - 1'b1) - block_q, ~slot_q});
  assign release_point = issues_left == LEFT_W'(RELEASE_AHEAD)
      || (!running_q && issues_left < LEFT_W'(RELEASE_AHEAD));
  assign stage_release = issue && release_point;

  // Next buffer wanted. While a chunk runs, the other buffer is wanted after its last issue.
  // Otherwise the head chunk's buffer is wanted now.
  assign need_buffer = running_q ? !buffer_q : buffer_q;
  assign need_soon = !running_q || 32'(issues_left) < URGENT_CYCLES;

  assign tm = slot_q[1];
  assign tn = slot_q[0];

  // Tile descriptor with the tile's bias columns
  logic [BIAS_WORDS*SPM_WORD_W-1:0] bias_bits;

  assign opf_acc_tile_valid = head_ready && need_tile;
  assign bias_bits = b_stage_bias[buffer_q];

  always_comb begin
    opf_acc_tile.job_tag = chunk.job_tag;
    opf_acc_tile.job_last = chunk.job_last;
    opf_acc_tile.c_addr = chunk.c_addr;
    opf_acc_tile.c_stride = chunk.c_stride;
    opf_acc_tile.rows = chunk.rows;
    opf_acc_tile.cols = chunk.cols;
    opf_acc_tile.out_bf16 = chunk.out_bf16;
    opf_acc_tile.dual = chunk.dual;
    opf_acc_tile.sparse = chunk.sparse;
    opf_acc_tile.bias_en = chunk.bias_en;
    opf_acc_tile_bias = '0;
    for (int c = 0; c < 2 * ENTRIES; c++) begin
      if (chunk.bias_en && (c < ENTRIES || chunk.sparse)) begin
        opf_acc_tile_bias[c] = bias_bits[8*(int'(chunk.bias_addr[4:0])+4*c)+:32];
      end
    end
  end

  // Issue position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_q <= 1'b0;
      block_q <= '0;
      slot_q <= '0;
      phase_q <= '0;
      pushed_q <= 1'b0;
      running_q <= 1'b0;
      tile_tag_q <= '0;
    end else begin
      if (tile_fire) begin
        pushed_q <= 1'b1;
      end
      if (issue) begin
        running_q <= !chunk_ready;
        phase_q   <= last_phase ? 2'd0 : phase_q + 2'd1;
        if (last_phase) begin
          slot_q <= slot_q + 2'd1;
          if (last_slot) begin
            block_q <= last_block ? '0 : block_q + 1'b1;
          end
        end
        if (chunk_ready) begin
          buffer_q <= !buffer_q;
          if (chunk.tile_last) begin
            pushed_q   <= 1'b0;
            tile_tag_q <= tile_tag_q + 1'b1;
          end
        end
      end
    end
  end

  // Credits: one per free tile buffer in acc
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q <= 2'(CREDITS);
    end else begin
      credits_q <= credits_q - 2'(issue && tile_first_block) + 2'(acc_opf_credit);
    end
  end

  // Sparse B buses
  // Entry c holds column c in its lower half and column c + 2G in its upper half, and the
  // staged metadata holds one word per tile column.
  logic       [META_STAGE_WORDS*SPM_WORD_W-1:0] meta_bits;
  logic                                         k_tail_block;
  spm_word_t  [                       GRID-1:0] sparse_data;
  opnd_meta_t [                       GRID-1:0] sparse_meta;

  assign meta_bits = b_stage_meta[buffer_q][block_q];
  assign k_tail_block = chunk.tile_last && last_block && chunk.k_tail != '0;

  always_comb begin
    for (int j = 0; j < GRID; j++) begin
      for (int h = 0; h < 2; h++) begin
        int column;
        logic [127:0] half;
        meta_word_t meta;
        column = 2 * j + int'(tn) + h * ENTRIES;
        half   = b_stage_data[buffer_q][2*j+int'(tn)][block_q][128*h+:128];
        meta   = meta_bits[SPARSE_META_W*column+:SPARSE_META_W];

        // Kept elements past K, by the position their metadata names
        for (int e = 0; e < SPARSE_KEPT; e++) begin
          logic [4:0] position;
          position = 5'(4 * (e / 2)) + 5'(meta[2*e+:2]);
          if (k_tail_block && position >= chunk.k_tail) begin
            if (chunk.fmt_b == FMT_E2M1) begin
              half[4*e+:4] = 4'h0;
            end else begin
              half[8*e+:8] = 8'h00;
            end
          end
        end

        if (column >= int'(chunk.cols)) begin
          half = '0;
          meta = '0;
        end
        sparse_data[j][128*h+:128] = half;
        sparse_meta[j][h] = meta;
      end
    end
  end

  // Grid buses, held between blocks
  typedef struct packed {
    logic [1:0]            slot;
    logic [1:0]            phase;
    logic                  first;
    logic                  last;
    logic                  dual;
    logic                  sparse;
    elem_fmt_e             fmt_a;
    elem_fmt_e             fmt_b;
    logic [TILE_TAG_W-1:0] tile;
  } issue_ctrl_t;

  issue_ctrl_t ctrl_q;
  logic        ctrl_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_valid_q <= 1'b0;
      opf_cmd_busy <= 1'b0;
      opf_cmd_macs <= '0;
    end else begin
      ctrl_valid_q <= issue;
      opf_cmd_busy <= issue;
      opf_cmd_macs <= (issue && last_phase)
          ? 16'(GRID * GRID * MACS_PER_ENGINE) << (chunk.dual || chunk.sparse) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      ctrl_q.slot   <= slot_q;
      ctrl_q.phase  <= phase_q;
      ctrl_q.first  <= chunk.tile_first && block_q == '0;
      ctrl_q.last   <= chunk.tile_last && last_block;
      ctrl_q.dual   <= chunk.dual;
      ctrl_q.sparse <= chunk.sparse;
      ctrl_q.fmt_a  <= chunk.fmt_a;
      ctrl_q.fmt_b  <= chunk.fmt_b;
      ctrl_q.tile   <= tile_tag_q;

      for (int i = 0; i < GRID; i++) begin
        int row;
        row = 2 * i + int'(tm);
        opf_dpe_a_bus[i].data <= a_stage_data[buffer_q][row][block_q];
        if (chunk.dual) begin
          if (row >= int'(chunk.rows)) begin
            opf_dpe_a_bus[i].data[127:0] <= '0;
          end
          if (row + ENTRIES >= int'(chunk.rows)) begin
            opf_dpe_a_bus[i].data[255:128] <= '0;
          end
        end else if (row >= int'(chunk.rows)) begin
          opf_dpe_a_bus[i].data <= '0;
        end else if (chunk.fmt_a == FMT_E2M1) begin
          opf_dpe_a_bus[i].data[255:128] <= '0;
        end
        opf_dpe_a_bus[i].scale0 <= a_stage_scale0[buffer_q][block_q][row];
        opf_dpe_a_bus[i].scale1 <= chunk.dual ? a_stage_scale1[buffer_q][block_q][row] : '0;
      end

      for (int j = 0; j < GRID; j++) begin
        int column;
        column = 2 * j + int'(tn);
        if (chunk.sparse) begin
          opf_dpe_b_bus[j].data <= sparse_data[j];
          opf_dpe_b_meta[j] <= sparse_meta[j];
        end else begin
          opf_dpe_b_bus[j].data <= b_stage_data[buffer_q][column][block_q];
          if (column >= int'(chunk.cols)) begin
            opf_dpe_b_bus[j].data <= '0;
          end else if (chunk.fmt_b == FMT_E2M1) begin
            opf_dpe_b_bus[j].data[255:128] <= '0;
          end
          opf_dpe_b_meta[j] <= '0;
        end
        opf_dpe_b_bus[j].scale0 <= b_stage_scale0[buffer_q][block_q][column];
        opf_dpe_b_bus[j].scale1 <= chunk.sparse ? b_stage_scale1[buffer_q][block_q][column] : '0;
      end
    end
  end

  always_comb begin
    opf_dpe_ctrl.valid  = ctrl_valid_q;
    opf_dpe_ctrl.slot   = ctrl_q.slot;
    opf_dpe_ctrl.phase  = ctrl_q.phase;
    opf_dpe_ctrl.first  = ctrl_q.first;
    opf_dpe_ctrl.last   = ctrl_q.last;
    opf_dpe_ctrl.dual   = ctrl_q.dual;
    opf_dpe_ctrl.sparse = ctrl_q.sparse;
    opf_dpe_ctrl.fmt_a  = ctrl_q.fmt_a;
    opf_dpe_ctrl.fmt_b  = ctrl_q.fmt_b;
    opf_dpe_ctrl.tile   = ctrl_q.tile;
  end

endmodule
