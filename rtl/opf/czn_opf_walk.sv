// GEMM job walker. It takes one job at a time, checks its fields and cuts it into output
// tiles (row-major over the tile grid) and each tile into K chunks of up to CHUNK_BLOCKS
// blocks, twice that in a sparse job. Every chunk goes out as one command with its addresses
// already worked out, so the fetch and issue stages only add strides. A sparse job has tiles
// twice as wide, and its B rows are compressed to half length. Invalid jobs finish here with
// STATUS_INVALID.
module czn_opf_walk #(
    parameter int unsigned GRID = 4,
    parameter int unsigned CHUNK_BLOCKS = 4
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                cmd_gemm_job_valid,
    output logic                gemm_cmd_job_ready,
    input  czn_pkg::job_t       cmd_gemm_job,
    output logic                walk_chunk_valid,
    input  logic                walk_chunk_ready,
    output czn_opf_pkg::chunk_t walk_chunk,
    output logic                opf_cmd_done_valid,
    input  logic                cmd_opf_done_ready,
    output czn_pkg::job_done_t  opf_cmd_done
);
  import czn_pkg::*;
  import czn_opf_pkg::*;

  localparam int unsigned COLS = 2 * GRID;
  localparam int unsigned COLS_LOG2 = $clog2(COLS);
  localparam int unsigned CHUNK_LOG2 = $clog2(CHUNK_BLOCKS);
  localparam int unsigned DIM_W = 16;
  localparam int unsigned KB_W = DIM_W - 4;
  localparam int unsigned ROWS_LOG2_W = 3;

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_CHECK,
    WALK_TILES,
    WALK_INVALID
  } walk_state_e;

  walk_state_e                   state_q;
  logic                          accept_enable_q;
  job_tag_t                      tag_q;
  // Reserved descriptor fields are kept but never read
  /* verilator lint_off UNUSEDSIGNAL */
  gemm_body_t                    body_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [      DIM_W-1:0] m0_q;
  logic        [      DIM_W-1:0] n0_q;
  logic        [       KB_W-1:0] kb0_q;
  logic        [       KB_W-1:0] k_blocks;
  addr_t                         a_row_q;
  addr_t                         b_column_q;
  addr_t                         c_row_q;
  addr_t                         a_scale_q;
  addr_t                         b_scale_q;
  addr_t                         meta_group_q;
  addr_t                         a_row_step_q;
  addr_t                         c_row_step_q;
  addr_t                         b_column_step_q;
  addr_t                         a_scale_step_q;
  addr_t                         b_scale_step_q;
  logic                          body_invalid;
  logic        [        DIM_W:0] tile_rows;
  logic        [        DIM_W:0] rows_left;
  logic        [        DIM_W:0] cols_left;
  logic        [         KB_W:0] blocks_left;
  logic                          last_chunk;
  logic                          last_column;
  logic                          last_row;
  logic                          chunk_fire;
  logic                          a_half_blocks;
  logic                          b_half_blocks;
  logic        [ROWS_LOG2_W-1:0] rows_log2;
  logic                          sparse;
  logic        [        DIM_W:0] tile_cols;
  logic        [      DIM_W-1:0] next_column;
  logic        [            2:0] b_block_log2;
  logic        [         KB_W:0] chunk_blocks;
  logic        [            2:0] chunk_log2;

  // The job port stays closed in the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_enable_q <= 1'b0;
    end else begin
      accept_enable_q <= 1'b1;
    end
  end

  assign gemm_cmd_job_ready = accept_enable_q && state_q == WALK_IDLE;

  // Field checks
  always_comb begin
    body_invalid = 1'b0;
    if (body_q.fmt_a > 3'(FMT_INT8) || body_q.fmt_b > 3'(FMT_INT8)) begin
      body_invalid = 1'b1;
    end
    if (body_q.m == '0 || body_q.n == '0 || body_q.k == '0) begin
      body_invalid = 1'b1;
    end
    if (body_q.a_addr[4:0] != '0 || body_q.b_addr[4:0] != '0 || body_q.a_stride[4:0] != '0
        || body_q.b_stride[4:0] != '0 || body_q.a_scale_addr[4:0] != '0
        || body_q.b_scale_addr[4:0] != '0 || body_q.a_scale_stride[4:0] != '0
        || body_q.b_scale_stride[4:0] != '0) begin
      body_invalid = 1'b1;
    end
    if (body_q.out_bf16 ? (body_q.c_addr[0] || body_q.c_stride[0])
                        : (body_q.c_addr[1:0] != '0 || body_q.c_stride[1:0] != '0)) begin
      body_invalid = 1'b1;
    end
    // Bias words are FP32 whatever the output type
    if (body_q.bias_en && body_q.bias_addr[1:0] != '0) begin
      body_invalid = 1'b1;
    end
    if (body_q.sparse) begin
      if (body_q.meta_addr[7:0] != '0 || body_q.meta_addr[20] || body_q.meta_stride[0]
          || body_q.meta_stride < META_STRIDE_W'(k_blocks)) begin
        body_invalid = 1'b1;
      end
    end
  end

  // Tile geometry
  assign a_half_blocks = body_q.fmt_a == 3'(FMT_E2M1);
  assign b_half_blocks = body_q.fmt_b == 3'(FMT_E2M1);
  assign sparse = body_q.sparse;
  assign rows_log2 = (a_half_blocks && b_half_blocks && !sparse) ? ROWS_LOG2_W'(COLS_LOG2 + 1)
                                                                 : ROWS_LOG2_W'(COLS_LOG2);
  assign tile_cols = sparse ? (DIM_W + 1)'(4 * GRID) : (DIM_W + 1)'(2 * GRID);
  assign next_column = n0_q + DIM_W'(tile_cols);
  assign b_block_log2 = 3'd5 - 3'(b_half_blocks) - 3'(sparse);
  assign tile_rows = (DIM_W + 1)'(1) << rows_log2;
  assign k_blocks = KB_W'((32'(body_q.k) + 32'd31) >> 5);
  assign rows_left = {1'b0, body_q.m} - {1'b0, m0_q};
  assign cols_left = {1'b0, body_q.n} - {1'b0, n0_q};
  assign blocks_left = {1'b0, k_blocks} - {1'b0, kb0_q};
  assign chunk_log2 = 3'(CHUNK_LOG2) + 3'(sparse);
  assign chunk_blocks = (KB_W + 1)'(1) << chunk_log2;
  assign last_chunk = blocks_left <= chunk_blocks;
  assign last_column = cols_left <= tile_cols;
  assign last_row = rows_left <= tile_rows;
  assign chunk_fire = walk_chunk_valid && walk_chunk_ready;

  // Chunk command
  always_comb begin
    walk_chunk.job_tag = tag_q;
    walk_chunk.job_last = last_row && last_column;
    walk_chunk.fmt_a = elem_fmt_e'(body_q.fmt_a);
    walk_chunk.fmt_b = elem_fmt_e'(body_q.fmt_b);
    walk_chunk.dual = a_half_blocks && b_half_blocks && !sparse;
    walk_chunk.sparse = sparse;
    walk_chunk.out_bf16 = body_q.out_bf16;
    walk_chunk.bias_en = body_q.bias_en;
    walk_chunk.tile_first = kb0_q == '0;
    walk_chunk.tile_last = last_chunk;
    walk_chunk.rows = (rows_left < tile_rows) ? 6'(rows_left) : 6'(tile_rows);
    walk_chunk.cols = last_column ? 6'(cols_left) : 6'(tile_cols);
    walk_chunk.blocks = last_chunk ? BLOCK_COUNT_W'(blocks_left) : BLOCK_COUNT_W'(chunk_blocks);
    walk_chunk.k_tail = body_q.k[4:0];
    walk_chunk.a_addr = a_row_q + (a_half_blocks ? addr_t'(kb0_q) << 4 : addr_t'(kb0_q) << 5);
    walk_chunk.a_stride = body_q.a_stride;
    walk_chunk.a_scale_addr = a_scale_q + addr_t'(m0_q);
    walk_chunk.a_scale_stride = body_q.a_scale_stride;
    walk_chunk.b_addr = b_column_q + (addr_t'(kb0_q) << b_block_log2);
    walk_chunk.b_stride = body_q.b_stride;
    walk_chunk.b_scale_addr = b_scale_q + addr_t'(n0_q);
    walk_chunk.b_scale_stride = body_q.b_scale_stride;
    walk_chunk.bias_addr = body_q.bias_addr + (addr_t'(n0_q) << 2);
    walk_chunk.c_addr = c_row_q + (body_q.out_bf16 ? addr_t'(n0_q) << 1 : addr_t'(n0_q) << 2);
    walk_chunk.c_stride = body_q.c_stride;
    walk_chunk.meta_addr = meta_group_q + (addr_t'(kb0_q) << 7);
    walk_chunk.meta_row = n0_q[4:0];
  end

  assign walk_chunk_valid = state_q == WALK_TILES;
  assign opf_cmd_done_valid = state_q == WALK_INVALID;
  assign opf_cmd_done.tag = tag_q;
  assign opf_cmd_done.status = STATUS_INVALID;

  // Walk state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WALK_IDLE;
    end else begin
      unique case (state_q)
        WALK_IDLE: begin
          if (cmd_gemm_job_valid && gemm_cmd_job_ready) begin
            state_q <= WALK_CHECK;
          end
        end
        WALK_CHECK: begin
          state_q <= body_invalid ? WALK_INVALID : WALK_TILES;
        end
        WALK_TILES: begin
          if (chunk_fire && last_chunk && last_column && last_row) begin
            state_q <= WALK_IDLE;
          end
        end
        WALK_INVALID: begin
          if (cmd_opf_done_ready) begin
            state_q <= WALK_IDLE;
          end
        end
        default: state_q <= WALK_IDLE;
      endcase
    end
  end

  // Job fields and tile position. The steps between tiles and chunks are taken in the check
  // cycle, so the position adders start from registers.
  always_ff @(posedge clk) begin
    if (cmd_gemm_job_valid && gemm_cmd_job_ready) begin
      tag_q  <= cmd_gemm_job.tag;
      body_q <= gemm_body_t'(cmd_gemm_job.desc.body);
    end

    if (state_q == WALK_CHECK) begin
      m0_q <= '0;
      n0_q <= '0;
      kb0_q <= '0;
      a_row_q <= body_q.a_addr;
      b_column_q <= body_q.b_addr;
      c_row_q <= body_q.c_addr;
      a_scale_q <= body_q.a_scale_addr;
      b_scale_q <= body_q.b_scale_addr;
      meta_group_q <= body_q.meta_addr;
      a_row_step_q <= body_q.a_stride << rows_log2;
      c_row_step_q <= body_q.c_stride << rows_log2;
      b_column_step_q <= body_q.b_stride << (COLS_LOG2 + 32'(sparse));
      a_scale_step_q <= body_q.a_scale_stride << chunk_log2;
      b_scale_step_q <= body_q.b_scale_stride << chunk_log2;
    end else if (chunk_fire) begin
      if (!last_chunk) begin
        kb0_q <= kb0_q + KB_W'(chunk_blocks);
        a_scale_q <= a_scale_q + a_scale_step_q;
        b_scale_q <= b_scale_q + b_scale_step_q;
      end else begin
        kb0_q <= '0;
        a_scale_q <= body_q.a_scale_addr;
        b_scale_q <= body_q.b_scale_addr;
        if (!last_column) begin
          n0_q <= next_column;
          b_column_q <= b_column_q + b_column_step_q;
          if (next_column[4:0] == '0) begin
            meta_group_q <= meta_group_q + (addr_t'(body_q.meta_stride) << 7);
          end
        end else begin
          n0_q <= '0;
          b_column_q <= body_q.b_addr;
          meta_group_q <= body_q.meta_addr;
          m0_q <= m0_q + DIM_W'(tile_rows);
          a_row_q <= a_row_q + a_row_step_q;
          c_row_q <= c_row_q + c_row_step_q;
        end
      end
    end
  end

endmodule
