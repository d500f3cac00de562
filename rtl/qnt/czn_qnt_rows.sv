// Row output. We quantize each source row as soon as it is complete (two
// pairs for FP32, one for BF16), collect the 32 row scales of a tile into
// one scale word, and push each block into the row write queue. The tile's
// last row carries the scale word. A row is accepted only while the queue
// has room for it and for every row still in the pipeline, and a tile's last
// row also needs room in the scale queue. Pruned rows leave compressed, and
// the tile's four metadata words follow its last row into the queue in
// cycles that the input keeps free of rows.
module czn_qnt_rows
  import czn_pkg::*;
  import czn_qnt_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // Rows from the source
    input  logic                           lanes_fire,
    input  qnt_elem_t  [        LANES-1:0] lanes_elem,
    input  biased_t    [       GROUPS-1:0] lanes_group_max,
    // Each path uses only part of the tag
    /* verilator lint_off UNUSEDSIGNAL */
    input  qnt_tag_t                       lanes_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  keep_t                          lanes_keep,
    output logic                           room,
    output logic                           queue_room,
    // Row write queue
    output logic                           push_valid,
    output qnt_block_t                     push_block,
    output qnt_scale_t                     push_scale,
    input  logic       [  ROW_LEVEL_W-1:0] queue_level,
    input  logic       [SCALE_LEVEL_W-1:0] scale_level
);
  localparam int unsigned HALF_GROUPS = GROUPS / 2;

  localparam int unsigned OWED_W = $clog2(META_WORDS + 1);
  localparam int unsigned WORD_SEL_W = $clog2(META_WORDS);
  localparam int unsigned ROOM_W = ROW_LEVEL_W + 1;
  localparam int unsigned KEPT_BYTES = SPM_WORD_BYTES / 2;

  typedef struct packed {
    index_t     row;
    logic       tile_end;
    logic       job_end;
    logic       job;
    spm_waddr_t block_waddr;
    spm_waddr_t scale_waddr;
    logic       prune;
    logic       e2m1;
    logic       upper;
    logic       quarter;
    keep_t      keep;
    spm_waddr_t meta_waddr;
  } row_meta_t;

  localparam int unsigned META_W = $bits(row_meta_t);

  // First half of an FP32 row
  qnt_elem_t [HALF_LANES-1:0] low_elem_q;
  biased_t low_max_q;
  logic [KEEP_W/2-1:0] low_keep_q;

  logic r1_valid_q;
  qnt_elem_t [LANES-1:0] r1_elem_q;
  biased_t r1_max_q;
  logic r1_upper_q;
  elem_fmt_e r1_fmt_q;
  row_meta_t r1_meta_q;

  logic block_valid;
  scale_t block_scale;
  spm_word_t block_data;
  spm_mask_t block_mask;
  row_meta_t block_meta;

  spm_word_t scale_word_q;
  spm_word_t scale_word;
  logic [ROW_LEVEL_W-1:0] inflight_q;
  logic [SCALE_LEVEL_W-1:0] scale_inflight_q;
  logic block_room;
  logic scale_room;
  logic meta_room;
  logic [ROOM_W-1:0] entries_needed;

  // Metadata: words not yet given a free cycle, the tile's rows, and the words left to push
  logic meta_tile;
  logic [OWED_W-1:0] owed_q;
  logic [LANES-1:0][SPARSE_META_W-1:0] meta_rows_q;
  logic [OWED_W-1:0] words_left_q;
  logic [WORD_SEL_W-1:0] word_q;
  count_t meta_count_q;
  spm_waddr_t meta_waddr_q;
  logic meta_job_q;
  logic meta_job_end_q;
  logic meta_push;
  qnt_block_t meta_block;

  qnt_block_t row_block;
  logic [KEPT_BYTES-1:0][ELEM_W-1:0] kept_bytes;
  logic [KEPT_BYTES-1:0][3:0] kept_nibbles;

  logic hold_low;
  logic emit;
  biased_t half_max;
  biased_t upper_max;
  biased_t all_max;

  // Largest exponents of the arriving lanes, from the group maxima of the unpacker
  assign half_max = max_of_four(lanes_group_max[HALF_GROUPS-1:0]);
  assign upper_max = max_of_four(lanes_group_max[GROUPS-1:HALF_GROUPS]);
  assign all_max = (upper_max > half_max) ? upper_max : half_max;

  // Row assembly
  assign hold_low = lanes_fire && !lanes_tag.mode.src_bf16 && !lanes_tag.half;
  assign emit = lanes_fire && lanes_tag.row_end;

  always_ff @(posedge clk) begin
    if (hold_low) begin
      low_elem_q <= lanes_elem[HALF_LANES-1:0];
      low_max_q  <= half_max;
      low_keep_q <= lanes_keep[KEEP_W/2-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_q <= 1'b0;
    end else begin
      r1_valid_q <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      r1_upper_q <= lanes_tag.row_place.upper && !lanes_tag.mode.prune;
      r1_meta_q.prune <= lanes_tag.mode.prune;
      r1_meta_q.e2m1 <= (lanes_tag.mode.fmt == FMT_E2M1);
      r1_meta_q.upper <= lanes_tag.row_place.upper;
      r1_meta_q.quarter <= lanes_tag.row_place.quarter;
      r1_meta_q.meta_waddr <= lanes_tag.meta_waddr;
      r1_fmt_q <= lanes_tag.mode.fmt;
      r1_meta_q.row <= lanes_tag.row;
      r1_meta_q.tile_end <= lanes_tag.tile_end;
      r1_meta_q.job_end <= lanes_tag.job_end;
      r1_meta_q.job <= lanes_tag.job;
      r1_meta_q.block_waddr <= lanes_tag.row_place.waddr;
      r1_meta_q.scale_waddr <= lanes_tag.row_scale_waddr;
      if (lanes_tag.mode.src_bf16) begin
        r1_elem_q <= lanes_elem;
        r1_max_q  <= all_max;
        r1_meta_q.keep <= lanes_keep;
      end else if (!lanes_tag.half) begin
        // Narrow edge tile: one pair holds the whole row, and the lanes above are zero
        r1_elem_q <= lanes_elem;
        r1_max_q  <= half_max;
        r1_meta_q.keep <= lanes_keep;
      end else begin
        r1_elem_q <= {lanes_elem[HALF_LANES-1:0], low_elem_q};
        r1_max_q  <= (half_max > low_max_q) ? half_max : low_max_q;
        r1_meta_q.keep <= {lanes_keep[KEEP_W/2-1:0], low_keep_q};
      end
    end
  end

  // Quantize
  czn_qnt_block #(
      .META_W(META_W)
  ) u_block (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_fmt   (r1_fmt_q),
      .in_valid (r1_valid_q),
      .in_elem  (r1_elem_q),
      .in_max   (r1_max_q),
      .in_upper (r1_upper_q),
      .in_meta  (r1_meta_q),
      .out_valid(block_valid),
      .out_scale(block_scale),
      .out_data (block_data),
      .out_mask (block_mask),
      .out_meta (block_meta)
  );

  // Scale word of the tile, with 0x00 for rows past the edge
  always_comb begin
    scale_word = (block_meta.row == '0) ? '0 : scale_word_q;
    scale_word[SCALE_W*block_meta.row+:SCALE_W] = block_scale;
  end

  always_ff @(posedge clk) begin
    if (block_valid) begin
      scale_word_q <= scale_word;
    end
  end

  // Kept codes of a pruned row, in position order
  always_comb begin
    for (int e = 0; e < KEPT_BYTES; e++) begin
      logic [INDEX_W-1:0] lane;
      lane = INDEX_W'(GROUP_LANES * (e / 2)) + INDEX_W'(block_meta.keep[2*e+:2]);
      kept_bytes[e] = block_data[ELEM_W*lane+:ELEM_W];
      kept_nibbles[e] = block_data[4*lane+:4];
    end
  end

  always_comb begin
    row_block.waddr = block_meta.block_waddr;
    row_block.data = block_data;
    row_block.mask = block_mask;
    row_block.has_scale = block_meta.tile_end;
    row_block.job_end = block_meta.job_end && !block_meta.prune;
    row_block.job = block_meta.job;
    if (block_meta.prune) begin
      row_block.data = '0;
      row_block.mask = '0;
      if (block_meta.e2m1) begin
        for (int quarter = 0; quarter < 4; quarter++) begin
          if (2'(quarter) == {block_meta.upper, block_meta.quarter}) begin
            row_block.data[SPM_WORD_W/4*quarter+:SPM_WORD_W/4] = kept_nibbles;
            row_block.mask[SPM_WORD_BYTES/4*quarter+:SPM_WORD_BYTES/4] = '1;
          end
        end
      end else begin
        for (int half = 0; half < 2; half++) begin
          if (half == int'(block_meta.upper)) begin
            row_block.data[SPM_WORD_W/2*half+:SPM_WORD_W/2] = kept_bytes;
            row_block.mask[SPM_WORD_BYTES/2*half+:SPM_WORD_BYTES/2] = '1;
          end
        end
      end
    end
  end

  // Metadata. Every row of a pruned tile files its word on the way out, and the tile's last row
  // opens its four scratchpad words, which go out in the following cycles without a row.
  assign meta_push = !block_valid && (words_left_q != '0);

  always_ff @(posedge clk) begin
    if (block_valid && block_meta.prune) begin
      meta_rows_q[block_meta.row] <= block_meta.keep;
    end
  end

  always_ff @(posedge clk) begin
    if (block_valid && block_meta.prune && block_meta.tile_end) begin
      meta_count_q <= count_t'(block_meta.row) + 1'b1;
      meta_waddr_q <= block_meta.meta_waddr;
      meta_job_q <= block_meta.job;
      meta_job_end_q <= block_meta.job_end;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_left_q <= '0;
      word_q <= '0;
    end else if (block_valid && block_meta.prune && block_meta.tile_end) begin
      words_left_q <= OWED_W'(META_WORDS);
      word_q <= '0;
    end else if (meta_push) begin
      words_left_q <= words_left_q - 1'b1;
      word_q <= word_q + 1'b1;
    end
  end

  always_comb begin
    meta_block.waddr = meta_waddr_q + spm_waddr_t'(word_q);
    meta_block.mask = '1;
    meta_block.has_scale = 1'b0;
    meta_block.job_end = meta_job_end_q && (words_left_q == OWED_W'(1));
    meta_block.job = meta_job_q;
    for (int slot = 0; slot < META_ROWS_PER_WORD; slot++) begin
      logic [COUNT_W-1:0] row;
      row = COUNT_W'(META_ROWS_PER_WORD * word_q) + COUNT_W'(slot);
      meta_block.data[SPARSE_META_W*slot+:SPARSE_META_W] = (row < meta_count_q) ?
          meta_rows_q[row[INDEX_W-1:0]] : META_ZERO_ROW;
    end
  end

  always_comb begin
    push_block = block_valid ? row_block : meta_block;
    push_scale.waddr = block_meta.scale_waddr;
    push_scale.data = scale_word;
  end

  assign push_valid = block_valid || meta_push;

  // Free cycles owed to metadata. A row may pass once the words it will overwrite have their
  // cycles, and a tile's last row once the tile before has every cycle, so the four words leave
  // in order ahead of the rows that follow and ahead of the next tile's last row.
  assign meta_tile = lanes_tag.mode.prune && lanes_tag.tile_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else if (emit && meta_tile) begin
      owed_q <= OWED_W'(META_WORDS);
    end else if (!emit && (owed_q != '0)) begin
      owed_q <= owed_q - 1'b1;
    end
  end

  assign meta_room = lanes_tag.tile_end ? (owed_q == '0) :
      ((OWED_W + 1)'(owed_q) + (OWED_W + 1)'(lanes_tag.row[INDEX_W-1:INDEX_W-2]) <
      (OWED_W + 1)'(META_WORDS));

  // Entries between acceptance and the queue, rows and metadata words alike
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
      scale_inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + (emit ? ROW_LEVEL_W'(meta_tile ? META_WORDS + 1 : 1) : '0) -
          ROW_LEVEL_W'(push_valid);
      if ((emit && lanes_tag.tile_end) != (block_valid && block_meta.tile_end)) begin
        scale_inflight_q <= (emit && lanes_tag.tile_end) ? scale_inflight_q + 1'b1 :
            scale_inflight_q - 1'b1;
      end
    end
  end

  assign entries_needed = meta_tile ? ROOM_W'(META_WORDS + 1) : ROOM_W'(1);
  assign block_room = (ROOM_W'(queue_level) + ROOM_W'(inflight_q) + entries_needed) <=
      ROOM_W'(ROW_QUEUE_DEPTH);
  assign scale_room = (scale_level + scale_inflight_q) < SCALE_LEVEL_W'(SCALE_QUEUE_DEPTH);
  assign queue_room = block_room && (!lanes_tag.tile_end || scale_room);
  assign room = queue_room && meta_room;

endmodule
