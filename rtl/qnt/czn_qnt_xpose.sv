// Column output. Source rows fill one of two 32x32 tile buffers while the
// column maxima are kept up to date, and a full buffer is read back one
// column per cycle, quantized and pushed into the column write queue while
// the other buffer fills. The first column of a tile carries the tile's scale
// word, so it also needs room in the scale queue.
// Rows past the matrix edge are never written, so they are read as zero.
module czn_qnt_xpose
  import czn_pkg::*;
  import czn_qnt_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // Rows from the source
    output logic                           lanes_ready,
    input  logic                           lanes_fire,
    input  qnt_elem_t  [        LANES-1:0] lanes_elem,
    input  biased_t    [        LANES-1:0] lanes_biased,
    // Each path uses only part of the tag
    /* verilator lint_off UNUSEDSIGNAL */
    input  qnt_tag_t                       lanes_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    // Column write queue
    output logic                           push_valid,
    output qnt_block_t                     push_block,
    output qnt_scale_t                     push_scale,
    input  logic       [  COL_LEVEL_W-1:0] queue_level,
    input  logic       [SCALE_LEVEL_W-1:0] scale_level
);

  localparam int unsigned BUFFERS = 2;

  typedef struct packed {
    elem_fmt_e  fmt;
    spm_waddr_t stride_words;
    logic       job_end;
    logic       job;
    count_t     rows;
    count_t     cols;
    qnt_place_t col_place;
    spm_waddr_t scale_waddr;
  } tile_info_t;

  typedef struct packed {
    spm_waddr_t block_waddr;
    logic       has_scale;
    logic       job_end;
    logic       job;
    spm_waddr_t scale_waddr;
    spm_word_t  scale_data;
  } col_meta_t;

  localparam int unsigned META_W = $bits(col_meta_t);

  // Tile buffers. They are flops because every column read takes one element
  // of each of the 32 rows, which no one-port RAM can deliver in a cycle.
  qnt_elem_t [BUFFERS-1:0][LANES-1:0][LANES-1:0] buffer_q;
  biased_t [BUFFERS-1:0][LANES-1:0] col_max_q;
  logic [BUFFERS-1:0] full_q;
  tile_info_t [BUFFERS-1:0] info_q;
  logic load_sel_q;
  logic read_sel_q;

  // Read-out
  index_t read_col_q;
  spm_waddr_t col_waddr_q;
  logic c0_valid_q;
  qnt_elem_t [LANES-1:0] c0_elem_q;
  biased_t c0_max_q;
  logic c0_upper_q;
  elem_fmt_e c0_fmt_q;
  col_meta_t c0_meta_q;
  tile_info_t read_info;
  logic read_issue;
  logic read_last;
  spm_waddr_t read_waddr;
  spm_word_t read_scale_word;

  logic block_valid;
  spm_word_t block_data;
  spm_mask_t block_mask;
  col_meta_t block_meta;
  logic [COL_LEVEL_W-1:0] inflight_q;
  logic [SCALE_LEVEL_W-1:0] scale_inflight_q;
  logic block_room;
  logic scale_room;
  logic room;

  assign lanes_ready = !full_q[load_sel_q];

  // Fill
  always_ff @(posedge clk) begin
    if (lanes_fire) begin
      for (int col = 0; col < LANES; col++) begin
        if (lanes_tag.mode.src_bf16) begin
          buffer_q[load_sel_q][lanes_tag.row][col] <= lanes_elem[col];
        end else if (col / HALF_LANES == int'(lanes_tag.half)) begin
          buffer_q[load_sel_q][lanes_tag.row][col] <= lanes_elem[col%HALF_LANES];
        end
      end
    end
  end

  // Column maxima restart with the first pair of a tile
  always_ff @(posedge clk) begin
    if (lanes_fire) begin
      for (int col = 0; col < LANES; col++) begin
        logic written;
        biased_t incoming;
        logic first;
        first = (lanes_tag.row == '0) && !lanes_tag.half;
        written = lanes_tag.mode.src_bf16 || (col / HALF_LANES == int'(lanes_tag.half));
        incoming = lanes_tag.mode.src_bf16 ? lanes_biased[col] : lanes_biased[col%HALF_LANES];
        if (written && (first || (incoming > col_max_q[load_sel_q][col]))) begin
          col_max_q[load_sel_q][col] <= incoming;
        end else if (first) begin
          col_max_q[load_sel_q][col] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lanes_fire && lanes_tag.tile_end) begin
      info_q[load_sel_q].fmt <= lanes_tag.mode.fmt;
      info_q[load_sel_q].stride_words <= lanes_tag.mode.col_stride_words;
      info_q[load_sel_q].job_end <= lanes_tag.job_end;
      info_q[load_sel_q].job <= lanes_tag.job;
      info_q[load_sel_q].rows <= lanes_tag.rows;
      info_q[load_sel_q].cols <= lanes_tag.cols;
      info_q[load_sel_q].col_place <= lanes_tag.col_place;
      info_q[load_sel_q].scale_waddr <= lanes_tag.col_scale_waddr;
    end
  end

  // Buffer hand-over
  assign read_info = info_q[read_sel_q];
  assign block_room = (queue_level + inflight_q) < COL_LEVEL_W'(COL_QUEUE_DEPTH);
  assign scale_room = (scale_level + scale_inflight_q) < SCALE_LEVEL_W'(SCALE_QUEUE_DEPTH);
  assign room = block_room && ((read_col_q != '0) || scale_room);
  assign read_issue = full_q[read_sel_q] && room;
  assign read_last = (count_t'(read_col_q) + 1'b1) == read_info.cols;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q <= '0;
      load_sel_q <= 1'b0;
      read_sel_q <= 1'b0;
      read_col_q <= '0;
    end else begin
      for (int sel = 0; sel < BUFFERS; sel++) begin
        if (lanes_fire && lanes_tag.tile_end && (load_sel_q == sel[0])) begin
          full_q[sel] <= 1'b1;
        end else if (read_issue && read_last && (read_sel_q == sel[0])) begin
          full_q[sel] <= 1'b0;
        end
      end
      if (lanes_fire && lanes_tag.tile_end) begin
        load_sel_q <= !load_sel_q;
      end
      if (read_issue) begin
        read_col_q <= read_last ? '0 : read_col_q + 1'b1;
        if (read_last) begin
          read_sel_q <= !read_sel_q;
        end
      end
    end
  end

  // Column read-out
  assign read_waddr = (read_col_q == '0) ? read_info.col_place.waddr : col_waddr_q;

  always_comb begin
    for (int col = 0; col < LANES; col++) begin
      read_scale_word[SCALE_W*col+:SCALE_W] = scale_of(col_max_q[read_sel_q][col], read_info.fmt);
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) begin
      col_waddr_q <= read_waddr + read_info.stride_words;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c0_valid_q <= 1'b0;
    end else begin
      c0_valid_q <= read_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) begin
      for (int row = 0; row < LANES; row++) begin
        if (count_t'(row) < read_info.rows) begin
          c0_elem_q[row] <= buffer_q[read_sel_q][row][read_col_q];
        end else begin
          c0_elem_q[row] <= '0;
        end
      end
      c0_max_q <= col_max_q[read_sel_q][read_col_q];
      c0_upper_q <= read_info.col_place.upper;
      c0_fmt_q <= read_info.fmt;
      c0_meta_q.job_end <= read_info.job_end && read_last;
      c0_meta_q.job <= read_info.job;
      c0_meta_q.block_waddr <= read_waddr;
      c0_meta_q.has_scale <= (read_col_q == '0);
      c0_meta_q.scale_waddr <= read_info.scale_waddr;
      c0_meta_q.scale_data <= read_scale_word;
    end
  end

  // Quantize
  czn_qnt_block #(
      .META_W(META_W)
  ) u_block (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_fmt   (c0_fmt_q),
      .in_valid (c0_valid_q),
      .in_elem  (c0_elem_q),
      .in_max   (c0_max_q),
      .in_upper (c0_upper_q),
      .in_meta  (c0_meta_q),
      .out_valid(block_valid),
      .out_scale(),
      .out_data (block_data),
      .out_mask (block_mask),
      .out_meta (block_meta)
  );

  always_comb begin
    push_block.waddr = block_meta.block_waddr;
    push_block.data = block_data;
    push_block.mask = block_mask;
    push_block.has_scale = block_meta.has_scale;
    push_block.job_end = block_meta.job_end;
    push_block.job = block_meta.job;
    push_scale.waddr = block_meta.scale_waddr;
    push_scale.data = block_meta.scale_data;
  end

  assign push_valid = block_valid;

  // Columns and scale words between read-out and the queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
      scale_inflight_q <= '0;
    end else begin
      if (read_issue != block_valid) begin
        inflight_q <= read_issue ? inflight_q + 1'b1 : inflight_q - 1'b1;
      end
      if ((read_issue && (read_col_q == '0)) != (block_valid && block_meta.has_scale)) begin
        scale_inflight_q <= (read_issue && (read_col_q == '0)) ? scale_inflight_q + 1'b1 :
            scale_inflight_q - 1'b1;
      end
    end
  end

endmodule
