// Transpose buffer
//
// A tile is four E x E element blocks (E = BYTES >> size): E rows of four words
// on a load, 4E rows of one word on a store, so every DRAM row or column
// segment is a four-beat burst and every scratchpad access a whole word. Two
// tile buffers in RAM take turns, one filling while the other drains, and a
// corner turn in flops transposes a block at a time: after the RAM on a load,
// before it on a store. Jobs that are not transposed pass straight through
// once the buffers are empty.
module czn_dma_xpose
  import czn_dma_pkg::*;
#(
    parameter int unsigned BYTES = 32,
    parameter bit          STORE = 1'b0
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         xform_valid,
    output logic                         xform_ready,
    input  dma_xform_t                   xform,
    input  logic                         in_valid,
    output logic                         in_ready,
    input  logic           [BYTES*8-1:0] in_data,
    input  dma_chunk_tag_t               in_tag,
    output logic                         out_valid,
    input  logic                         out_ready,
    output logic           [BYTES*8-1:0] out_data,
    output dma_chunk_tag_t               out_tag
);

  localparam int unsigned LANE_W = $clog2(BYTES);
  localparam int unsigned BLOCK_W = 2;
  localparam int unsigned BUFFERS = 2;
  localparam int unsigned ADDR_W = LANE_W + BLOCK_W;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef struct packed {
    logic [BLOCK_W-1:0]    block;
    logic                  tile_last;
    logic                  job_last;
    logic                  poison;
    logic [DMA_SLOT_W-1:0] slot;
    logic [1:0]            size;
    logic [LANE_W:0]       lines_out;
  } turn_meta_t;

  // A full tile as the drain sees it
  typedef struct packed {
    logic [1:0]            size;
    logic [LANE_W:0]       lines;
    logic [BLOCK_W-1:0]    last_block;
    logic [LANE_W:0]       last_bytes;
    logic                  job_last;
    logic                  poison;
    logic [DMA_SLOT_W-1:0] slot;
  } tile_t;

  typedef struct packed {
    logic [BYTES*8-1:0] data;
    dma_chunk_tag_t     tag;
  } chunk_t;

  // Read of a tile buffer, one cycle before its data
  typedef struct packed {
    logic                  line_last;
    logic [BLOCK_W-1:0]    block;
    logic                  block_last;
    logic [1:0]            size;
    logic [LANE_W:0]       bytes;
    logic                  job_last;
    logic                  poison;
    logic [DMA_SLOT_W-1:0] slot;
  } read_tag_t;

  logic transpose;
  logic bypass_ready;
  logic bypass_fire;
  logic in_fire;
  logic idle;

  // Tile buffers
  logic [BUFFERS-1:0] full_q;
  tile_t tile_q[BUFFERS];
  logic fill_buffer_q;
  logic drain_buffer_q;
  logic fill_write;
  logic [ADDR_W-1:0] fill_addr;
  logic [BYTES*8-1:0] fill_data;
  logic fill_done;
  tile_t fill_tile;
  logic drain_read;
  logic [ADDR_W-1:0] drain_addr;
  logic drain_done;
  logic [BUFFERS-1:0] ram_enable;
  logic [BUFFERS-1:0][BYTES*8-1:0] ram_rdata;
  logic read_buffer_q;
  logic read_valid_q;
  read_tag_t read_tag;
  read_tag_t read_tag_q;
  logic [BYTES*8-1:0] read_data;

  // Fill and drain position
  logic [LANE_W-1:0] fill_line_q;
  logic [BLOCK_W-1:0] fill_block_q;
  logic fill_poison_q;
  logic [LANE_W-1:0] drain_line_q;
  logic [BLOCK_W-1:0] drain_block_q;
  logic drain_line_last;
  logic drain_block_last;
  tile_t drain_tile;

  // Corner turn
  logic turn_in_valid;
  logic turn_in_ready;
  logic [BYTES*8-1:0] turn_in_data;
  logic [1:0] turn_in_size;
  logic turn_in_last;
  turn_meta_t turn_in_meta;
  logic turn_out_valid;
  logic turn_out_ready;
  logic [BYTES*8-1:0] turn_out_data;
  logic turn_out_last;
  logic [LANE_W:0] turn_out_lines_in;
  logic [LANE_W-1:0] turn_out_line;
  turn_meta_t turn_out_meta;
  logic turn_idle;

  // Output queue, with room reserved ahead of reads
  logic [COUNT_W-1:0] queue_count_q;
  logic queue_room;
  logic queue_push;
  chunk_t queue_push_data;
  logic queue_push_ready;
  chunk_t queue_pop_data;
  logic out_fire;
  logic turn_queue_push;
  logic turn_queue_push_ready;
  logic unused_queue;
  logic unused_xform;

  assign unused_xform = ^{xform.pack, xform.bit_offset, xform.row_len, xform.out_bytes};
  assign transpose = xform.transpose;
  assign queue_room = (queue_count_q < COUNT_W'(QUEUE_DEPTH));
  assign out_fire = out_valid && out_ready;

  // Bypass of untransposed jobs, behind every transposed word
  assign bypass_ready = xform_valid && !transpose && idle && queue_room;
  assign bypass_fire = in_valid && bypass_ready;
  assign in_fire = in_valid && in_ready;
  assign xform_ready = in_fire && in_tag.job_last;

  // Buffer ports
  assign drain_tile = tile_q[drain_buffer_q];
  always_comb begin
    for (int buffer = 0; buffer < BUFFERS; buffer++) begin
      ram_enable[buffer] = (fill_write && (fill_buffer_q == 1'(buffer))) ||
          (drain_read && (drain_buffer_q == 1'(buffer)));
    end
  end

  for (genvar buffer = 0; buffer < BUFFERS; buffer++) begin : g_buffer
    czn_dma_tile_ram #(
        .BYTES(BYTES)
    ) u_ram (
        .clk   (clk),
        .enable(ram_enable[buffer]),
        .write (fill_write && (fill_buffer_q == 1'(buffer))),
        .addr  ((fill_write && (fill_buffer_q == 1'(buffer))) ? fill_addr : drain_addr),
        .wdata (fill_data),
        .rdata (ram_rdata[buffer])
    );
  end

  // Read data is taken in the cycle after its read. A drained buffer may be written in
  // that cycle, which changes the macro's output only after the same edge.
  assign read_data = ram_rdata[read_buffer_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q <= '0;
      fill_buffer_q <= 1'b0;
      drain_buffer_q <= 1'b0;
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= drain_read;
      if (fill_done) begin
        fill_buffer_q <= !fill_buffer_q;
      end
      if (drain_done) begin
        drain_buffer_q <= !drain_buffer_q;
      end
      for (int buffer = 0; buffer < BUFFERS; buffer++) begin
        if (fill_done && (fill_buffer_q == 1'(buffer))) begin
          full_q[buffer] <= 1'b1;
        end else if (drain_done && (drain_buffer_q == 1'(buffer))) begin
          full_q[buffer] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_done) begin
      tile_q[fill_buffer_q] <= fill_tile;
    end
    if (drain_read) begin
      read_buffer_q <= drain_buffer_q;
      read_tag_q <= read_tag;
    end
  end

  // Drain position: a load reads the lines of each block in turn, a store the
  // blocks of each column
  assign drain_line_last = ((LANE_W + 1)'(drain_line_q) == drain_tile.lines - 1'b1);
  assign drain_block_last = (drain_block_q == drain_tile.last_block);
  assign drain_done = drain_read && drain_line_last && drain_block_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_line_q  <= '0;
      drain_block_q <= '0;
    end else if (drain_read) begin
      if (!STORE) begin
        drain_line_q <= drain_line_last ? '0 : drain_line_q + 1'b1;
        if (drain_line_last) begin
          drain_block_q <= drain_block_last ? '0 : drain_block_q + 1'b1;
        end
      end else begin
        drain_block_q <= drain_block_last ? '0 : drain_block_q + 1'b1;
        if (drain_block_last) begin
          drain_line_q <= drain_line_last ? '0 : drain_line_q + 1'b1;
        end
      end
    end
  end

  assign read_tag.line_last = drain_line_last;
  assign read_tag.block = drain_block_q;
  assign read_tag.block_last = drain_block_last;
  assign read_tag.size = drain_tile.size;
  assign read_tag.bytes = drain_block_last ? drain_tile.last_bytes : (LANE_W + 1)'(BYTES);
  assign read_tag.job_last = drain_tile.job_last;
  assign read_tag.poison = drain_tile.poison;
  assign read_tag.slot = drain_tile.slot;

  // Poison of a tile, gathered as its rows arrive
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_poison_q <= 1'b0;
    end else if (in_fire && transpose) begin
      fill_poison_q <= !in_tag.tile_last && (fill_poison_q || in_tag.poison);
    end
  end

  if (!STORE) begin : g_load
    // Load: chunks into the fill buffer in row order, block-major reads into the turn
    logic [COUNT_W-1:0] turn_count_q;
    logic turn_head_valid;
    logic turn_head_ready;
    logic [BYTES*8-1:0] turn_head_data;
    read_tag_t turn_head_tag;
    logic turn_queue_valid;
    read_tag_t turn_queue_tag;
    logic unused_turn;

    assign in_ready = bypass_ready || (xform_valid && transpose && !full_q[fill_buffer_q]);
    assign fill_write = in_fire && transpose;
    assign fill_addr = {fill_block_q, fill_line_q};
    assign fill_data = in_data;
    assign fill_done = fill_write && in_tag.tile_last;
    assign fill_tile.size = xform.elem_size_log2;
    assign fill_tile.lines = (LANE_W + 1)'(fill_line_q) + 1'b1;
    assign fill_tile.last_block = fill_block_q;
    assign fill_tile.last_bytes = (LANE_W + 1)'(in_tag.bytes);
    assign fill_tile.job_last = in_tag.job_last;
    assign fill_tile.poison = fill_poison_q || in_tag.poison;
    assign fill_tile.slot = in_tag.slot;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fill_line_q  <= '0;
        fill_block_q <= '0;
      end else if (fill_write) begin
        fill_block_q <= in_tag.row_last ? '0 : fill_block_q + 1'b1;
        if (in_tag.tile_last) begin
          fill_line_q <= '0;
        end else if (in_tag.row_last) begin
          fill_line_q <= fill_line_q + 1'b1;
        end
      end
    end

    // Reads go out against room in the turn queue
    assign drain_read = full_q[drain_buffer_q] && (turn_count_q < COUNT_W'(QUEUE_DEPTH));
    assign drain_addr = {drain_block_q, drain_line_q};

    czn_fifo #(
        .WIDTH(BYTES * 8 + $bits(read_tag_t)),
        .DEPTH(QUEUE_DEPTH)
    ) u_turn_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(turn_queue_push),
        .push_ready(turn_queue_push_ready),
        .push_data ({read_data, read_tag_q}),
        .pop_valid (turn_head_valid),
        .pop_ready (turn_head_ready),
        .pop_data  ({turn_head_data, turn_head_tag}),
        .level     ()
    );

    // The turn decodes the element size into its byte select, so it takes the queue head
    // from flops. The skid adds two words of room, and the read credit still counts four.
    czn_skid #(
        .WIDTH(BYTES * 8 + $bits(read_tag_t))
    ) u_turn_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (turn_head_valid),
        .in_ready (turn_head_ready),
        .in_data  ({turn_head_data, turn_head_tag}),
        .out_valid(turn_queue_valid),
        .out_ready(turn_in_ready),
        .out_data ({turn_in_data, turn_queue_tag})
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        turn_count_q <= '0;
      end else begin
        turn_count_q <= turn_count_q + COUNT_W'(drain_read) -
            COUNT_W'(turn_in_valid && turn_in_ready);
      end
    end

    assign turn_queue_push = read_valid_q;
    assign turn_in_valid = turn_queue_valid;
    assign turn_in_size = turn_queue_tag.size;
    assign turn_in_last = turn_queue_tag.line_last;
    assign turn_in_meta.block = turn_queue_tag.block;
    assign turn_in_meta.tile_last = turn_queue_tag.block_last;
    assign turn_in_meta.job_last = turn_queue_tag.job_last;
    assign turn_in_meta.poison = turn_queue_tag.poison;
    assign turn_in_meta.slot = turn_queue_tag.slot;
    assign turn_in_meta.size = turn_queue_tag.size;
    assign turn_in_meta.lines_out = turn_queue_tag.bytes >> turn_queue_tag.size;

    // Turn output is one destination row segment
    assign turn_out_ready = queue_room;
    assign queue_push = bypass_fire || (turn_out_valid && turn_out_ready);
    always_comb begin
      queue_push_data.data = in_data;
      queue_push_data.tag  = in_tag;
      if (!bypass_fire) begin
        queue_push_data.data = turn_out_data;
        queue_push_data.tag.bytes = DMA_CHUNK_BYTES_W'(turn_out_lines_in << turn_out_meta.size);
        queue_push_data.tag.row_last = 1'b1;
        queue_push_data.tag.tile_last = turn_out_meta.tile_last && turn_out_last;
        queue_push_data.tag.job_last =
            turn_out_meta.tile_last && turn_out_last && turn_out_meta.job_last;
        queue_push_data.tag.poison = turn_out_meta.poison;
        queue_push_data.tag.slot = turn_out_meta.slot;
      end
    end

    assign idle = !(|full_q) && !read_valid_q && !turn_head_valid && !turn_queue_valid && turn_idle;
    assign unused_turn = ^{turn_queue_tag.line_last, turn_out_meta.block, turn_out_line,
                           turn_out_meta.lines_out, read_tag_q.block};

  end else begin : g_store
    // Store: rows through the turn, columns into the fill buffer, whole columns out
    logic turn_write;
    logic unused_turn;

    assign in_ready = bypass_ready || (xform_valid && transpose && turn_in_ready);
    assign turn_in_valid = in_valid && xform_valid && transpose;
    assign turn_in_data = in_data;
    assign turn_in_size = xform.elem_size_log2;
    assign turn_in_last = in_tag.tile_last ||
        (fill_line_q == LANE_W'((BYTES >> xform.elem_size_log2) - 1));
    assign turn_in_meta.block = fill_block_q;
    assign turn_in_meta.tile_last = in_tag.tile_last;
    assign turn_in_meta.job_last = in_tag.job_last;
    assign turn_in_meta.poison = fill_poison_q || in_tag.poison;
    assign turn_in_meta.slot = in_tag.slot;
    assign turn_in_meta.size = xform.elem_size_log2;
    assign turn_in_meta.lines_out = (LANE_W + 1)'(in_tag.bytes >> xform.elem_size_log2);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fill_line_q  <= '0;
        fill_block_q <= '0;
      end else if (in_fire && transpose) begin
        fill_line_q <= turn_in_last ? '0 : fill_line_q + 1'b1;
        if (in_tag.tile_last) begin
          fill_block_q <= '0;
        end else if (turn_in_last) begin
          fill_block_q <= fill_block_q + 1'b1;
        end
      end
    end

    // Turned columns into the fill buffer at (column, block)
    assign turn_out_ready = !full_q[fill_buffer_q];
    assign turn_write = turn_out_valid && turn_out_ready;
    assign fill_write = turn_write;
    assign fill_addr = {turn_out_line, turn_out_meta.block};
    assign fill_data = turn_out_data;
    assign fill_done = turn_write && turn_out_last && turn_out_meta.tile_last;
    assign fill_tile.size = turn_out_meta.size;
    assign fill_tile.lines = turn_out_meta.lines_out;
    assign fill_tile.last_block = turn_out_meta.block;
    assign fill_tile.last_bytes = (LANE_W + 1)'(turn_out_lines_in << turn_out_meta.size);
    assign fill_tile.job_last = turn_out_meta.job_last;
    assign fill_tile.poison = turn_out_meta.poison;
    assign fill_tile.slot = turn_out_meta.slot;

    // Whole columns out: blocks inner, columns outer
    assign drain_read = full_q[drain_buffer_q] && queue_room;
    assign drain_addr = {drain_line_q, drain_block_q};

    assign queue_push = bypass_fire || read_valid_q;
    always_comb begin
      queue_push_data.data = in_data;
      queue_push_data.tag  = in_tag;
      if (!bypass_fire) begin
        queue_push_data.data = read_data;
        queue_push_data.tag.bytes = DMA_CHUNK_BYTES_W'(read_tag_q.bytes);
        queue_push_data.tag.row_last = read_tag_q.block_last;
        queue_push_data.tag.tile_last = read_tag_q.block_last && read_tag_q.line_last;
        queue_push_data.tag.job_last =
            read_tag_q.block_last && read_tag_q.line_last && read_tag_q.job_last;
        queue_push_data.tag.poison = read_tag_q.poison;
        queue_push_data.tag.slot = read_tag_q.slot;
      end
    end

    assign idle = !(|full_q) && !read_valid_q && turn_idle;
    assign turn_queue_push = 1'b0;
    assign turn_queue_push_ready = 1'b1;
    assign unused_turn = ^{read_tag_q.block, read_tag_q.size};
  end

  czn_dma_turn #(
      .BYTES (BYTES),
      .META_W($bits(turn_meta_t))
  ) u_turn (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (turn_in_valid),
      .in_ready    (turn_in_ready),
      .in_data     (turn_in_data),
      .in_size     (turn_in_size),
      .in_last     (turn_in_last),
      .in_lines_out(turn_in_meta.lines_out),
      .in_meta     (turn_in_meta),
      .out_valid   (turn_out_valid),
      .out_ready   (turn_out_ready),
      .out_data    (turn_out_data),
      .out_last    (turn_out_last),
      .out_line    (turn_out_line),
      .out_lines_in(turn_out_lines_in),
      .out_meta    (turn_out_meta),
      .idle        (turn_idle)
  );

  // Output queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
    end else begin
      queue_count_q <= queue_count_q + COUNT_W'(bypass_fire || (STORE ? drain_read :
          (turn_out_valid && turn_out_ready))) - COUNT_W'(out_fire);
    end
  end

  czn_fifo #(
      .WIDTH($bits(chunk_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_out_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(queue_push),
      .push_ready(queue_push_ready),
      .push_data (queue_push_data),
      .pop_valid (out_valid),
      .pop_ready (out_ready),
      .pop_data  (queue_pop_data),
      .level     ()
  );

  assign out_data = queue_pop_data.data;
  assign out_tag = queue_pop_data.tag;
  assign unused_queue = queue_push_ready;

endmodule
