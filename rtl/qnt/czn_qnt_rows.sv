// Row output. We quantize each source row as soon as it is complete (two
// pairs for FP32, one for BF16), collect the 32 row scales of a tile into
// one scale word, and queue each block for the row write port. The tile's
// last row carries the scale word. A row is accepted only while the queue
// has room for it and for every row still in the pipeline.
module czn_qnt_rows
  import czn_pkg::*;
  import czn_qnt_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    // Rows from the source
    input  logic                    lanes_fire,
    input  qnt_elem_t  [ LANES-1:0] lanes_elem,
    input  biased_t    [GROUPS-1:0] lanes_group_max,
    // Each path uses only part of the tag
    /* verilator lint_off UNUSEDSIGNAL */
    input  qnt_tag_t                lanes_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    room,
    // Queue to the write ports
    output logic                    out_valid,
    input  logic                    out_ready,
    output qnt_block_t              out_block,
    output qnt_scale_t              out_scale
);

  localparam int unsigned LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned HALF_GROUPS = GROUPS / 2;

  typedef struct packed {
    index_t     row;
    logic       tile_end;
    logic       job_end;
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
  qnt_block_t push_block;
  qnt_scale_t push_scale;
  logic scale_ready;
  // The queues never refuse a push and the scale queue is never empty when
  // needed, which the bound checker confirms
  /* verilator lint_off UNUSEDSIGNAL */
  logic push_ready;
  logic scale_push_ready;
  logic scale_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LEVEL_W-1:0] level;
  logic [LEVEL_W-1:0] inflight_q;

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
    push_scale.waddr = block_meta.scale_waddr;
    push_scale.data = scale_word;
  end

  // Rows between acceptance and the queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else if (emit != block_valid) begin
      inflight_q <= emit ? inflight_q + 1'b1 : inflight_q - 1'b1;
    end
  end

  assign room = (level + inflight_q) < LEVEL_W'(OUT_DEPTH);

  czn_fifo #(
      .WIDTH($bits(qnt_block_t)),
      .DEPTH(OUT_DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(block_valid),
      .push_ready(push_ready),
      .push_data (push_block),
      .pop_valid (out_valid),
      .pop_ready (out_ready),
      .pop_data  (out_block),
      .level     (level)
  );

  // A scale word leaves with its block, so it never waits for room of its own
  assign scale_ready = out_ready && out_block.has_scale;

  czn_fifo #(
      .WIDTH($bits(qnt_scale_t)),
      .DEPTH(OUT_DEPTH)
  ) u_scales (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(block_valid && push_block.has_scale),
      .push_ready(scale_push_ready),
      .push_data (push_scale),
      .pop_valid (scale_valid),
      .pop_ready (scale_ready),
      .pop_data  (out_scale),
      .level     ()
  );

endmodule
