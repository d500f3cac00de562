// Row output. We quantize each source row as soon as it is complete (two
// pairs for FP32, one for BF16), collect the 32 row scales of a tile into
// one scale word, and push each block into the row write queue. The tile's
// last row carries the scale word. A row is accepted only while the queue
// has room for it and for every row still in the pipeline, and a tile's last
// row also needs room in the scale queue.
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
    output logic                           room,
    // Row write queue
    output logic                           push_valid,
    output qnt_block_t                     push_block,
    output qnt_scale_t                     push_scale,
    input  logic       [  ROW_LEVEL_W-1:0] queue_level,
    input  logic       [SCALE_LEVEL_W-1:0] scale_level
);
  localparam int unsigned HALF_GROUPS = GROUPS / 2;

  typedef struct packed {
    index_t     row;
    logic       tile_end;
    logic       job_end;
    logic       job;
    spm_waddr_t block_waddr;
    spm_waddr_t scale_waddr;
  } row_meta_t;

  localparam int unsigned META_W = $bits(row_meta_t);

  // First half of an FP32 row
  qnt_elem_t [HALF_LANES-1:0] low_elem_q;
  biased_t low_max_q;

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
      r1_upper_q <= lanes_tag.row_place.upper;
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
      end else if (!lanes_tag.half) begin
        // Narrow edge tile: one pair holds the whole row, and the lanes above are zero
        r1_elem_q <= lanes_elem;
        r1_max_q  <= half_max;
      end else begin
        r1_elem_q <= {lanes_elem[HALF_LANES-1:0], low_elem_q};
        r1_max_q  <= (half_max > low_max_q) ? half_max : low_max_q;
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

  always_comb begin
    push_block.waddr = block_meta.block_waddr;
    push_block.data = block_data;
    push_block.mask = block_mask;
    push_block.has_scale = block_meta.tile_end;
    push_block.job_end = block_meta.job_end;
    push_block.job = block_meta.job;
    push_scale.waddr = block_meta.scale_waddr;
    push_scale.data = scale_word;
  end

  assign push_valid = block_valid;

  // Rows and tile ends between acceptance and the queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
      scale_inflight_q <= '0;
    end else begin
      if (emit != block_valid) begin
        inflight_q <= emit ? inflight_q + 1'b1 : inflight_q - 1'b1;
      end
      if ((emit && lanes_tag.tile_end) != (block_valid && block_meta.tile_end)) begin
        scale_inflight_q <= (emit && lanes_tag.tile_end) ? scale_inflight_q + 1'b1 :
            scale_inflight_q - 1'b1;
      end
    end
  end

  assign block_room = (queue_level + inflight_q) < ROW_LEVEL_W'(ROW_QUEUE_DEPTH);
  assign scale_room = (scale_level + scale_inflight_q) < SCALE_LEVEL_W'(SCALE_QUEUE_DEPTH);
  assign room = block_room && (!lanes_tag.tile_end || scale_room);

endmodule
