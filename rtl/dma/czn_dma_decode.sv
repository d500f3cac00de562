// Job validity and loop set-up of a LOAD or STORE body
//
// We turn the body into two three-level walks, one per side, and the settings
// of the packing and transpose stages. A transposed job walks tiles of four
// E x E element blocks (E elements to a word): E rows of four words on a load,
// 4E rows of one word on a store. The source side visits row segments and the
// destination side visits the columns of each tile.
module czn_dma_decode
  import czn_pkg::*;
  import czn_dma_pkg::*;
#(
    parameter int unsigned BYTES = 32,
    parameter bit          STORE = 1'b0
) (
    input  dma_body_t  body,
    output logic       invalid,
    output dma_walk_t  src_walk,
    output dma_walk_t  dst_walk,
    output dma_xform_t xform
);

  localparam int unsigned LANE_W = $clog2(BYTES);
  localparam int unsigned BLOCKS_W = 2;

  logic [DMA_BYTES_W-1:0] row_len;
  logic [DMA_BYTES_W-1:0] dram_bytes;
  logic [DMA_BYTES_W-1:0] spm_bytes;
  logic [DMA_BYTES_W-1:0] packed_bits;
  logic [DMA_BYTES_W-1:0] row_len_blocks;
  logic [DMA_ADDR_W-1:0] dram_base;
  logic [DMA_ADDR_W-1:0] spm_base;
  logic [DMA_ADDR_W-1:0] dram_step1;
  logic [DMA_ADDR_W-1:0] spm_step1;
  logic [DMA_ADDR_W-1:0] src_base;
  logic [DMA_ADDR_W-1:0] dst_base;
  logic [DMA_ADDR_W-1:0] src_stride1;
  logic [DMA_ADDR_W-1:0] dst_stride1;
  logic [DMA_ADDR_W-1:0] dst_col_block_step;
  logic [DMA_COUNT_W-1:0] tile_row_blocks;
  logic [DMA_COUNT_W-1:0] tile_row_edge;
  logic [DMA_COUNT_W-1:0] tile_col_blocks;
  logic [DMA_COUNT_W-1:0] tile_col_edge;
  logic [DMA_COUNT_W-1:0] count1_minus_one;
  logic [DMA_COUNT_W-1:0] row_len_minus_one;
  logic [DMA_ADDR_W-1:0] elem_bytes;
  logic [LANE_W+BLOCKS_W:0] tile_rows;
  logic [LANE_W+BLOCKS_W:0] tile_cols;
  logic [$clog2(LANE_W+BLOCKS_W+1)-1:0] tile_rows_log2;
  logic [$clog2(LANE_W+BLOCKS_W+1)-1:0] tile_cols_log2;
  logic spm_align_bad;
  logic [4:0] spm_align_mask;
  logic unused_reserved;

  assign unused_reserved = ^{body.reserved7, body.reserved6, body.reserved4, body.reserved3,
                             body.reserved2b, body.reserved2a};
  assign row_len = DMA_BYTES_W'(body.row_len);
  assign row_len_blocks = (row_len + DMA_BYTES_W'(31)) & ~DMA_BYTES_W'(31);
  assign elem_bytes = DMA_ADDR_W'(1) << body.elem_size_log2;

  // DRAM row length in bytes
  always_comb begin
    packed_bits = '0;
    unique case (body.pack)
      PACK_FP6: packed_bits = (row_len << 2) + (row_len << 1);
      PACK_FP4: packed_bits = row_len << 2;
      default:  packed_bits = '0;
    endcase
    if (body.pack == PACK_NONE) begin
      dram_bytes = row_len;
    end else begin
      dram_bytes = (packed_bits + DMA_BYTES_W'(body.dram_bit_offset) + DMA_BYTES_W'(7)) >> 3;
    end
  end

  // Scratchpad row length in bytes
  always_comb begin
    spm_bytes = row_len;
    if (STORE) begin
      if (body.pack == PACK_FP4) begin
        spm_bytes = (row_len + DMA_BYTES_W'(1)) >> 1;
      end
    end else begin
      if (body.pack == PACK_FP6) begin
        spm_bytes = row_len_blocks;
      end else if (body.pack == PACK_FP4) begin
        spm_bytes = row_len_blocks >> 1;
      end
    end
  end

  // Validity
  assign spm_align_mask = (body.pack == PACK_FP6) ? 5'h1f : 5'h0f;
  assign spm_align_bad = (body.pack != PACK_NONE) &&
      (((body.spm_addr[4:0] | body.spm_stride1[4:0] | body.spm_stride2[4:0] |
         body.spm_stride3[4:0]) & spm_align_mask) != '0);

  always_comb begin
    invalid = 1'b0;
    if ((body.count1 == '0) || (body.count2 == '0) || (body.count3 == '0) ||
        (body.row_len == '0)) begin
      invalid = 1'b1;
    end
    if (!(body.pack inside {PACK_NONE, PACK_FP6, PACK_FP4})) begin
      invalid = 1'b1;
    end
    if (body.transpose && ((body.pack != PACK_NONE) || (body.elem_size_log2 == 2'd3) ||
                           (body.count2 != 16'd1) || (body.count3 != 16'd1))) begin
      invalid = 1'b1;
    end
    if (spm_align_bad) begin
      invalid = 1'b1;
    end
    unique case (body.pack)
      PACK_NONE: if (body.dram_bit_offset != '0) invalid = 1'b1;
      PACK_FP6:  if (STORE ? (body.dram_bit_offset != '0) : body.dram_bit_offset[0]) invalid = 1'b1;
      PACK_FP4:
      if (STORE ? (body.dram_bit_offset != '0) : (body.dram_bit_offset[1:0] != '0)) begin
        invalid = 1'b1;
      end
      default:   ;
    endcase
  end

  // Tile geometry of a transpose
  assign count1_minus_one = DMA_COUNT_W'(body.count1) - DMA_COUNT_W'(1);
  assign row_len_minus_one = DMA_COUNT_W'(body.row_len) - DMA_COUNT_W'(1);
  assign tile_rows_log2 = $bits(
      tile_rows_log2
  )'(LANE_W + (STORE ? BLOCKS_W : 0)) - $bits(
      tile_rows_log2
  )'(body.elem_size_log2);
  assign tile_cols_log2 = $bits(
      tile_cols_log2
  )'(LANE_W + (STORE ? 0 : BLOCKS_W)) - $bits(
      tile_cols_log2
  )'(body.elem_size_log2);
  assign tile_rows = (LANE_W + BLOCKS_W + 1)'(1) << tile_rows_log2;
  assign tile_cols = (LANE_W + BLOCKS_W + 1)'(1) << tile_cols_log2;
  assign tile_row_blocks = (count1_minus_one >> tile_rows_log2) + DMA_COUNT_W'(1);
  assign tile_row_edge = (count1_minus_one & (DMA_COUNT_W'(tile_rows) - 1'b1)) + DMA_COUNT_W'(1);
  assign tile_col_blocks = (row_len_minus_one >> tile_cols_log2) + DMA_COUNT_W'(1);
  assign tile_col_edge = (row_len_minus_one & (DMA_COUNT_W'(tile_cols) - 1'b1)) + DMA_COUNT_W'(1);

  // Side selection
  assign dram_base = body.dram_addr;
  assign spm_base = DMA_ADDR_W'(body.spm_addr);
  assign dram_step1 = DMA_ADDR_W'(body.dram_stride1);
  assign spm_step1 = DMA_ADDR_W'(body.spm_stride1);
  assign src_base = STORE ? spm_base : dram_base;
  assign dst_base = STORE ? dram_base : spm_base;
  assign src_stride1 = STORE ? spm_step1 : dram_step1;
  assign dst_stride1 = STORE ? dram_step1 : spm_step1;
  assign dst_col_block_step = dst_stride1 << tile_cols_log2;

  always_comb begin
    if (body.transpose) begin
      src_walk.base = src_base;
      src_walk.step1 = src_stride1;
      src_walk.step2 = DMA_ADDR_W'(tile_cols) << body.elem_size_log2;
      src_walk.step3 = src_stride1 << tile_rows_log2;
      src_walk.count1_full = DMA_COUNT_W'(tile_rows);
      src_walk.count1_edge = tile_row_edge;
      src_walk.count1_edge_outer = 1'b1;
      src_walk.count2 = tile_col_blocks;
      src_walk.count3 = tile_row_blocks;
      src_walk.bytes_full = DMA_BYTES_W'(tile_cols) << body.elem_size_log2;
      src_walk.bytes_edge = DMA_BYTES_W'(tile_col_edge) << body.elem_size_log2;
      src_walk.bytes_edge_outer = 1'b0;

      dst_walk.base = dst_base;
      dst_walk.step1 = dst_stride1;
      dst_walk.step2 = dst_col_block_step;
      dst_walk.step3 = elem_bytes << tile_rows_log2;
      dst_walk.count1_full = DMA_COUNT_W'(tile_cols);
      dst_walk.count1_edge = tile_col_edge;
      dst_walk.count1_edge_outer = 1'b0;
      dst_walk.count2 = tile_col_blocks;
      dst_walk.count3 = tile_row_blocks;
      dst_walk.bytes_full = DMA_BYTES_W'(tile_rows) << body.elem_size_log2;
      dst_walk.bytes_edge = DMA_BYTES_W'(tile_row_edge) << body.elem_size_log2;
      dst_walk.bytes_edge_outer = 1'b1;
    end else begin
      src_walk.base = src_base;
      src_walk.step1 = src_stride1;
      src_walk.step2 = STORE ? DMA_ADDR_W'(body.spm_stride2) : DMA_ADDR_W'(body.dram_stride2);
      src_walk.step3 = STORE ? DMA_ADDR_W'(body.spm_stride3) : DMA_ADDR_W'(body.dram_stride3);
      src_walk.count1_full = DMA_COUNT_W'(body.count1);
      src_walk.count1_edge = DMA_COUNT_W'(body.count1);
      src_walk.count1_edge_outer = 1'b0;
      src_walk.count2 = DMA_COUNT_W'(body.count2);
      src_walk.count3 = DMA_COUNT_W'(body.count3);
      src_walk.bytes_full = STORE ? spm_bytes : dram_bytes;
      src_walk.bytes_edge = src_walk.bytes_full;
      src_walk.bytes_edge_outer = 1'b0;

      dst_walk.base = dst_base;
      dst_walk.step1 = dst_stride1;
      dst_walk.step2 = STORE ? DMA_ADDR_W'(body.dram_stride2) : DMA_ADDR_W'(body.spm_stride2);
      dst_walk.step3 = STORE ? DMA_ADDR_W'(body.dram_stride3) : DMA_ADDR_W'(body.spm_stride3);
      dst_walk.count1_full = DMA_COUNT_W'(body.count1);
      dst_walk.count1_edge = DMA_COUNT_W'(body.count1);
      dst_walk.count1_edge_outer = 1'b0;
      dst_walk.count2 = DMA_COUNT_W'(body.count2);
      dst_walk.count3 = DMA_COUNT_W'(body.count3);
      dst_walk.bytes_full = STORE ? dram_bytes : spm_bytes;
      dst_walk.bytes_edge = dst_walk.bytes_full;
      dst_walk.bytes_edge_outer = 1'b0;
    end
  end

  // Packing and transpose settings
  assign xform.pack = body.pack;
  assign xform.transpose = body.transpose;
  assign xform.elem_size_log2 = body.elem_size_log2;
  assign xform.bit_offset = body.dram_bit_offset;
  assign xform.row_len = body.row_len;
  assign xform.out_bytes = STORE ? dram_bytes : spm_bytes;

endmodule
