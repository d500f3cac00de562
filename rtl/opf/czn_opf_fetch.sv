// Element fetch for one side of the grid (A rows or B columns). For each chunk command we read
// the blocks of every valid row, one scratchpad request per aligned group of words, and on B
// the bias row at the start of a tile. Rows are taken from two streams (even and odd rows), and
// we pick the stream that keeps off the bank group of the other side's request. The port is
// driven from a request register, and the facts of each pushed request wait in a small FIFO
// until the grant pulse moves them into a shift register timed to the read data. Data lands in
// one of two staging buffers while the issue stage reads the other, and a buffer counts as full
// once its last response is in. A sparse chunk has twice the K blocks of a dense one, so an A
// row takes two or three requests. The B side then reads compressed rows for twice as many
// columns, staging column c + 2G in the upper half of entry c, and then the chunk's metadata,
// which is one contiguous run of four words per K block. Of each block's four words we read
// and stage only those of the tile's columns (two on the small build).
module czn_opf_fetch #(
    parameter int unsigned GRID = 4,
    parameter int unsigned WORDS = 4,
    parameter int unsigned CHUNK_BLOCKS = 4,
    parameter bit SIDE_A = 1'b1,
    parameter int unsigned GROUP_W = 2,
    localparam int unsigned ENTRIES = 2 * GRID,
    localparam int unsigned STAGE_BLOCKS = 2 * CHUNK_BLOCKS,
    localparam int unsigned BIAS_WORDS = 2 * ENTRIES * 4 / czn_pkg::SPM_WORD_BYTES + 1,
    localparam int unsigned META_WORDS = czn_pkg::META_STRIDE_UNIT / czn_pkg::SPM_WORD_BYTES,
    localparam int unsigned META_STAGE_WORDS = 2 * ENTRIES * czn_pkg::SPARSE_META_W / czn_pkg::SPM_WORD_W
) (
    input logic clk,
    input logic rst_n,
    input logic chunk_valid,
    output logic chunk_ready,
    // Each side reads only its own operand fields of the chunk
    /* verilator lint_off UNUSEDSIGNAL */
    input czn_opf_pkg::chunk_t chunk,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic opf_spm_req_valid,
    input logic spm_opf_req_ready,
    output czn_pkg::spm_cmd_t opf_spm_req,
    output logic [WORDS-1:0] opf_spm_req_word_en,
    input logic spm_opf_grant,
    input logic spm_opf_rsp_valid,
    input czn_pkg::spm_word_t [WORDS-1:0] spm_opf_rsp_rdata,
    output logic opf_spm_urgent,
    // Bank group of this side's row request at the port
    output logic fetch_port_valid,
    output logic [GROUP_W-1:0] fetch_port_group,
    // Bank group the other side is using
    input logic other_port_valid,
    input logic [GROUP_W-1:0] other_port_group,
    // Buffer the issue stage starts on next, and whether that is close
    input logic need_buffer,
    input logic need_soon,
    input logic stage_release,
    output logic [1:0] stage_full,
    output czn_pkg::spm_word_t [1:0][ENTRIES-1:0][STAGE_BLOCKS-1:0] stage_data,
    output czn_pkg::spm_word_t [1:0][BIAS_WORDS-1:0] stage_bias,
    output czn_pkg::spm_word_t [1:0][STAGE_BLOCKS-1:0][META_STAGE_WORDS-1:0] stage_meta
);
  import czn_pkg::*;
  import czn_opf_pkg::*;

  localparam int unsigned WORD_LOG2 = $clog2(WORDS);
  localparam int unsigned ENTRY_LOG2 = $clog2(ENTRIES);
  localparam int unsigned REL_W = $clog2(META_WORDS * STAGE_BLOCKS) + 2;
  localparam int unsigned META_COUNT_W = $clog2(META_WORDS * STAGE_BLOCKS) + 1;
  localparam int unsigned ROW_W = ENTRY_LOG2 + 1;
  localparam int unsigned BLOCK_W = $clog2(STAGE_BLOCKS);
  localparam int unsigned SHIFT_STAGES = SPM_RD_LATENCY - 1;

  typedef enum logic [1:0] {
    FETCH_ROWS,
    FETCH_META,
    FETCH_BIAS
  } fetch_phase_e;

  typedef enum logic [1:0] {
    KIND_DATA,
    KIND_META,
    KIND_BIAS
  } fetch_kind_e;

  typedef struct packed {
    fetch_kind_e             kind;
    logic                    buffer;
    logic [ROW_W-1:0]        row;
    logic signed [REL_W-1:0] rel;
    logic [WORDS-1:0]        word_en;
    logic                    last;
  } request_meta_t;

  // Per-buffer chunk facts the responses need after the command has gone
  typedef struct packed {
    logic               half_blocks;
    logic               quarter_blocks;
    logic [1:0]         meta_offset;
    logic               tail_valid;
    logic [BLOCK_W-1:0] tail_block;
    logic [4:0]         k_tail;
  } buffer_info_t;

  logic                                  started_q;
  logic                                  buffer_q;
  fetch_phase_e                          phase_q;
  logic          [             1:0][6:0] stream_row_q;
  logic          [             1:0]      stream_done_q;
  addr_t         [             1:0]      stream_addr_q;
  logic                                  stream_q;
  logic          [             1:0]      part_q;
  logic          [             1:0]      full_q;
  logic          [             1:0]      taken_q;
  logic                                  release_buffer_q;
  buffer_info_t  [             1:0]      info_q;
  request_meta_t [SHIFT_STAGES-1:0]      meta_q;
  logic                                  urgent_q;
  logic                                  meta_started_q;
  logic signed   [       REL_W-1:0]      meta_rel_q;
  spm_waddr_t                            meta_group_q;

  // Chunk facts on this side. A block takes 32 bytes shifted right by block_log2.
  logic                                  half_blocks;
  logic                                  sparse;
  logic          [             1:0]      block_log2;
  logic          [             1:0]      meta_offset;
  logic          [             6:0]      rows;
  addr_t                                 first_addr;
  addr_t                                 stride;
  logic                                  bias_needed;

  always_comb begin
    if (SIDE_A) begin
      half_blocks = chunk.fmt_a == FMT_E2M1;
      sparse = 1'b0;
      rows = 7'(chunk.rows);
      first_addr = chunk.a_addr;
      stride = chunk.a_stride;
      bias_needed = 1'b0;
    end else begin
      half_blocks = chunk.fmt_b == FMT_E2M1;
      sparse = chunk.sparse;
      rows = 7'(chunk.cols);
      first_addr = chunk.b_addr;
      stride = chunk.b_stride;
      bias_needed = chunk.tile_first && chunk.bias_en;
    end
    block_log2  = 2'(half_blocks) + 2'(sparse);
    meta_offset = chunk.meta_row[4:3] & ~2'(META_STAGE_WORDS - 1);
  end

  // The first request of a chunk is worked out in the cycle the chunk is taken, so the state
  // registers only take over from the second request on.
  logic               first_request;
  fetch_phase_e       phase;
  logic         [1:0] part;

  assign first_request = !started_q;
  assign phase = first_request ? FETCH_ROWS : phase_q;
  assign part = first_request ? 2'd0 : part_q;

  // Row streams
  // Later parts of a row that straddles word groups keep its stream. Otherwise we
  // alternate, unless the other side's port request sits on the bank group of the preferred
  // stream and the other stream would miss it. The choice looks at registered state only, and
  // a chunk's first request always takes stream 0, so the chunk queue never feeds it.
  logic  [1:0][        6:0] stream_row;
  addr_t [1:0]              stream_addr;
  logic  [1:0]              stream_done;
  logic  [1:0]              stream_advance_done;
  logic  [1:0][GROUP_W-1:0] stream_group;
  addr_t [1:0]              stream_next;
  logic  [1:0]              port_hit;
  logic                     fixed;
  logic                     fixed_stream;
  logic                     preferred_port;
  logic                     stream;
  logic                     stream_last;

  always_comb begin
    for (int t = 0; t < 2; t++) begin
      stream_row[t]  = first_request ? 7'(t) : stream_row_q[t];
      stream_addr[t] = stream_addr_q[t];
      if (first_request) begin
        stream_addr[t] = (t == 0) ? first_addr : first_addr + stride;
      end
      stream_done[t] = stream_row[t] >= rows;
      stream_advance_done[t] = stream_row[t] + 7'd2 >= rows;
      stream_group[t] = stream_addr_q[t][5+WORD_LOG2+:GROUP_W];
    end

    // Address two rows on, one adder deep (the first request always takes stream 0)
    stream_next[0] = (first_request ? first_addr : stream_addr_q[0]) + (stride << 1);
    stream_next[1] = stream_addr_q[1] + (stride << 1);

    for (int t = 0; t < 2; t++) begin
      port_hit[t] = other_port_valid && stream_group[t] == other_port_group;
    end

    if (first_request) begin
      fixed = 1'b1;
      fixed_stream = 1'b0;
    end else if (part_q != '0 || stream_done_q[!stream_q]) begin
      fixed = 1'b1;
      fixed_stream = stream_q;
    end else if (stream_done_q[stream_q]) begin
      fixed = 1'b1;
      fixed_stream = !stream_q;
    end else begin
      fixed = 1'b0;
      fixed_stream = stream_q;
    end

    preferred_port = !stream_q;
    if (port_hit[preferred_port] && !port_hit[!preferred_port]) begin
      preferred_port = !preferred_port;
    end
  end

  assign stream = fixed ? fixed_stream : preferred_port;

  // Next request
  typedef struct packed {
    spm_cmd_t         cmd;
    logic [WORDS-1:0] word_en;
    request_meta_t    meta;
  } request_t;

  // Words a request group spans past its first one. A row never spans more than 2 * WORDS
  // words and the bias row no more than WORDS, so only the low address bits decide where they
  // split, and no adder over the whole address stands in front of the sequencer.
  logic [BLOCK_COUNT_W-1:0] row_words;
  logic [    WORD_LOG2:0] row_extra;
  logic [    WORD_LOG2-1:0] bias_extra;
  logic [              7:0] bias_bytes;

  assign row_words = BLOCK_COUNT_W'((6'(chunk.blocks) + (6'd1 << block_log2) - 6'd1) >> block_log2);
  assign row_extra = (WORD_LOG2 + 1)'(row_words - 1'b1);
  assign bias_bytes = sparse ? 8'(2 * ENTRIES * 4) : 8'(ENTRIES * 4);
  assign bias_extra = WORD_LOG2'((8'(chunk.bias_addr[4:0]) + bias_bytes - 8'd1) >> 5);

  // One candidate per stream
  request_t [1:0] candidate_request;
  logic     [1:0] candidate_last;
  logic     [1:0] candidate_group_done;
  logic     [1:0] candidate_stream_last;

  for (genvar c = 0; c < 2; c++) begin : g_candidate
    logic [SPM_WADDR_W-1:0] range_first;
    logic [WORD_LOG2+1:0] range_end;
    logic [1:0] range_groups;
    logic [SPM_WADDR_W-1:0] group_first;
    logic [SPM_WADDR_W-1:0] later_group;
    logic [WORD_LOG2-1:0] low_word;
    logic [WORD_LOG2-1:0] high_word;
    logic group_done;
    request_t request;

    assign candidate_stream_last[c] = stream_advance_done[c] && stream_done[1-c];

    // Word range of the request group
    // A later part never belongs to a chunk's first request, so its group comes from the
    // stream register and not from the chunk queue.
    always_comb begin
      if (phase == FETCH_BIAS) begin
        range_first = chunk.bias_addr[SPM_ADDR_W-1:5];
        range_end = (WORD_LOG2 + 2)'(range_first[WORD_LOG2-1:0]) + (WORD_LOG2 + 2)'(bias_extra);
        later_group = ((range_first >> WORD_LOG2) << WORD_LOG2) + SPM_WADDR_W'(WORDS);
      end else begin
        range_first = stream_addr[c][SPM_ADDR_W-1:5];
        range_end = (WORD_LOG2 + 2)'(range_first[WORD_LOG2-1:0]) + (WORD_LOG2 + 2)'(row_extra);
        later_group = ((stream_addr_q[c][SPM_ADDR_W-1:5] >> WORD_LOG2) << WORD_LOG2)
            + (SPM_WADDR_W'(part) << WORD_LOG2);
      end
      range_groups = range_end[WORD_LOG2+:2];
      group_first = (range_first >> WORD_LOG2) << WORD_LOG2;
      low_word = (part != '0) ? '0 : range_first[WORD_LOG2-1:0];
      high_word = (part != range_groups) ? WORD_LOG2'(WORDS - 1) : range_end[WORD_LOG2-1:0];
    end

    always_comb begin
      request = '0;
      request.cmd.write = 1'b0;
      request.meta.buffer = buffer_q;
      request.meta.row = stream_row[c][ROW_W-1:0];
      group_done = part == range_groups;
      request.cmd.addr = (part != '0) ? later_group : group_first;
      for (int w = 0; w < WORDS; w++) begin
        request.word_en[w] = w >= int'(low_word) && w <= int'(high_word);
      end
      request.meta.kind = (phase == FETCH_BIAS) ? KIND_BIAS : KIND_DATA;
      request.meta.rel = (REL_W'(part) << WORD_LOG2) - REL_W'(range_first[WORD_LOG2-1:0]);
      request.meta.word_en = request.word_en;

      if (phase == FETCH_ROWS) begin
        candidate_last[c] = group_done && candidate_stream_last[c] && !bias_needed && !sparse;
      end else begin
        candidate_last[c] = group_done;
      end
      request.meta.last = candidate_last[c];
    end

    assign candidate_request[c] = request;
    assign candidate_group_done[c] = group_done;
  end

  // Metadata request. The run of a chunk's metadata starts on a 128-byte boundary and may span
  // several word groups, so we walk the groups with the run index of each group's word 0.
  logic [META_COUNT_W-1:0] meta_words;
  logic signed [REL_W-1:0] meta_rel;
  spm_waddr_t meta_group;
  logic meta_done;
  request_t meta_request;

  assign meta_words = META_COUNT_W'(chunk.blocks) * META_COUNT_W'(META_WORDS);

  always_comb begin
    if (meta_started_q) begin
      meta_rel   = meta_rel_q;
      meta_group = meta_group_q;
    end else begin
      meta_rel   = -REL_W'(chunk.meta_addr[5+:WORD_LOG2]);
      meta_group = (chunk.meta_addr[SPM_ADDR_W-1:5] >> WORD_LOG2) << WORD_LOG2;
    end
    meta_done = int'(meta_rel) + int'(WORDS) >= int'(meta_words);

    meta_request = '0;
    meta_request.cmd.write = 1'b0;
    meta_request.cmd.addr = meta_group;
    for (int w = 0; w < WORDS; w++) begin
      int index;
      logic [1:0] quarter;
      index = int'(meta_rel) + w;
      quarter = 2'(index) - meta_offset;
      meta_request.word_en[w] = index >= 0 && index < int'(meta_words)
          && 32'(quarter) < META_STAGE_WORDS;
    end
    meta_request.meta.kind = KIND_META;
    meta_request.meta.buffer = buffer_q;
    meta_request.meta.rel = meta_rel;
    meta_request.meta.word_en = meta_request.word_en;
    meta_request.meta.last = meta_done && !bias_needed;
  end

  logic     next_valid;
  logic     next_ready;
  logic     next_fire;
  logic     request_last;
  logic     group_done;
  request_t next_request;

  assign next_valid = started_q || (chunk_valid && !taken_q[buffer_q]);
  assign next_fire = next_valid && next_ready;
  // Element addresses wrap within the element store
  always_comb begin
    next_request = (phase == FETCH_META) ? meta_request : candidate_request[stream];
    next_request.cmd.addr[SPM_WADDR_W-1] = 1'b0;
  end

  assign request_last = (phase == FETCH_META) ? meta_request.meta.last : candidate_last[stream];
  assign group_done = candidate_group_done[stream];
  assign stream_last = candidate_stream_last[stream];

  assign chunk_ready = next_fire && request_last;

  // Request register
  // The port is driven from this register, and ready only reloads it. A request is loaded only
  // while its facts have a FIFO slot, counting the one in the register, so a push always finds
  // room.
  localparam int unsigned FACT_LEVEL_W = $clog2(FACT_DEPTH + 1);

  logic                        request_valid;
  logic                        request_fire;
  request_t                    request;
  logic                        fact_room;
  logic     [FACT_LEVEL_W-1:0] fact_level;

  assign fact_room  = 32'(fact_level) + 32'(request_valid) < FACT_DEPTH;
  assign next_ready = (!request_valid || spm_opf_req_ready) && fact_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid <= 1'b0;
    end else if (next_ready) begin
      request_valid <= next_valid;
    end else if (spm_opf_req_ready) begin
      request_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (next_fire) begin
      request <= next_request;
    end
  end

  assign opf_spm_req_valid = request_valid;
  assign opf_spm_req = request.cmd;
  assign opf_spm_req_word_en = request.word_en;
  assign request_fire = request_valid && spm_opf_req_ready;

  // Bank group of the row request at the port, for the other side
  assign fetch_port_valid = request_valid && request.meta.kind == KIND_DATA;
  assign fetch_port_group = request.cmd.addr[WORD_LOG2+:GROUP_W];

  // The next request alternates from the stream of the last one taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_q <= 1'b1;
    end else if (next_fire) begin
      stream_q <= (phase == FETCH_ROWS) ? stream : 1'b1;
    end
  end

  // Sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      buffer_q <= 1'b0;
      phase_q <= FETCH_ROWS;
      stream_row_q <= '0;
      stream_done_q <= '0;
      part_q <= '0;
      meta_started_q <= 1'b0;
    end else if (next_fire) begin
      started_q <= !request_last;
      phase_q <= phase;
      stream_row_q <= stream_row;
      stream_done_q <= stream_done;
      part_q <= part;
      if (phase == FETCH_ROWS) begin
        if (!group_done) begin
          part_q <= part + 2'd1;
        end else begin
          part_q <= '0;
          stream_row_q[stream] <= stream_row[stream] + 7'd2;
          stream_done_q[stream] <= stream_advance_done[stream];
          if (stream_last) begin
            phase_q <= sparse ? FETCH_META : FETCH_BIAS;
          end
        end
      end else if (phase == FETCH_META) begin
        meta_started_q <= !meta_done;
        if (meta_done) begin
          phase_q <= FETCH_BIAS;
        end
      end else begin
        part_q <= 2'd1;
      end
      if (request_last) begin
        buffer_q <= !buffer_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (next_fire && phase == FETCH_META) begin
      meta_rel_q   <= meta_rel + REL_W'(WORDS);
      meta_group_q <= meta_group + SPM_WADDR_W'(WORDS);
    end
  end

  always_ff @(posedge clk) begin
    if (next_fire) begin
      for (int t = 0; t < 2; t++) begin
        stream_addr_q[t] <= (phase == FETCH_ROWS && group_done && stream == 1'(t)) ? stream_next[t]
                                                                                  : stream_addr[t];
      end
    end
  end

  // Buffer facts, taken when a chunk starts
  always_ff @(posedge clk) begin
    if (next_fire && first_request) begin
      info_q[buffer_q].half_blocks <= block_log2 != '0;
      info_q[buffer_q].quarter_blocks <= block_log2 == 2'd2;
      info_q[buffer_q].meta_offset <= meta_offset;
      info_q[buffer_q].tail_valid <= chunk.tile_last && chunk.k_tail != '0 && !sparse;
      info_q[buffer_q].tail_block <= BLOCK_W'(chunk.blocks - 1'b1);
      info_q[buffer_q].k_tail <= chunk.k_tail;
    end
  end

  // Facts of requests pushed and not yet granted
  logic          fact_push_ready;
  logic          fact_valid;
  request_meta_t fact_head;

  czn_fifo #(
      .WIDTH($bits(request_meta_t)),
      .DEPTH(FACT_DEPTH)
  ) u_fact_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(request_fire),
      .push_ready(fact_push_ready),
      .push_data (request.meta),
      .pop_valid (fact_valid),
      .pop_ready (spm_opf_grant),
      .pop_data  (fact_head),
      .level     (fact_level)
  );

  // Granted requests, one stage per cycle from the grant pulse to the read data
  logic [SHIFT_STAGES-1:0] meta_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_valid_q <= '0;
    end else begin
      meta_valid_q <= {meta_valid_q[SHIFT_STAGES-2:0], spm_opf_grant};
    end
  end

  always_ff @(posedge clk) begin
    if (spm_opf_grant) begin
      meta_q[0] <= fact_head;
    end
    for (int s = 1; s < SHIFT_STAGES; s++) begin
      if (meta_valid_q[s-1]) begin
        meta_q[s] <= meta_q[s-1];
      end
    end
  end

  // Urgency
  // The level follows the oldest request still waiting for its grant, which is the one at the
  // head of this port's queue in the scratchpad. Granted requests return data in a fixed time,
  // so urgency would not speed them up.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      urgent_q <= 1'b0;
    end else begin
      urgent_q <= fact_valid && fact_head.buffer == need_buffer && need_soon;
    end
  end

  assign opf_spm_urgent = urgent_q;

  // Responses
  request_meta_t                  response;
  buffer_info_t                   response_info;
  logic                           response_valid;
  logic          [ENTRY_LOG2-1:0] response_entry;
  logic                           response_upper;

  assign response = meta_q[SHIFT_STAGES-1];
  assign response_valid = spm_opf_rsp_valid && meta_valid_q[SHIFT_STAGES-1];
  assign response_info = info_q[response.buffer];
  assign response_entry = response.row[ENTRY_LOG2-1:0];
  assign response_upper = response.row[ENTRY_LOG2];

  // Each staged block picks the response word that holds it. Dense blocks are masked past K in
  // the last block here, and compressed ones at issue, where their metadata is at hand.
  spm_word_t [STAGE_BLOCKS-1:0] block_word;
  logic      [STAGE_BLOCKS-1:0] block_hit;

  always_comb begin
    for (int j = 0; j < STAGE_BLOCKS; j++) begin
      int word;
      spm_word_t value;
      if (response_info.quarter_blocks) begin
        word = (j >> 2) - int'(response.rel);
      end else if (response_info.half_blocks) begin
        word = (j >> 1) - int'(response.rel);
      end else begin
        word = j - int'(response.rel);
      end
      value = '0;
      block_hit[j] = 1'b0;
      for (int w = 0; w < WORDS; w++) begin
        if (word == w) begin
          block_hit[j] = response.word_en[w];
          value = spm_opf_rsp_rdata[w];
        end
      end
      if (response_info.quarter_blocks) begin
        value = {192'h0, value[64*(j%4)+:64]};
      end else if (response_info.half_blocks) begin
        value = {128'h0, value[128*(j%2)+:128]};
      end
      if (response_info.tail_valid && BLOCK_W'(j) == response_info.tail_block) begin
        for (int e = 0; e < BLOCK_ELEMS; e++) begin
          if (e >= int'(response_info.k_tail)) begin
            if (response_info.half_blocks) begin
              value[4*e+:4] = 4'h0;
            end else begin
              value[8*e+:8] = 8'h00;
            end
          end
        end
      end
      block_word[j] = value;
    end
  end

  always_ff @(posedge clk) begin
    if (response_valid && response.kind == KIND_DATA) begin
      for (int j = 0; j < STAGE_BLOCKS; j++) begin
        if (block_hit[j]) begin
          if (!response_info.half_blocks) begin
            stage_data[response.buffer][response_entry][j] <= block_word[j];
          end else if (response_upper) begin
            stage_data[response.buffer][response_entry][j][255:128] <= block_word[j][127:0];
          end else begin
            stage_data[response.buffer][response_entry][j][127:0] <= block_word[j][127:0];
          end
        end
      end
    end

    if (response_valid && response.kind == KIND_META) begin
      for (int j = 0; j < STAGE_BLOCKS; j++) begin
        for (int q = 0; q < META_STAGE_WORDS; q++) begin
          int word;
          word = META_WORDS * j + int'(response_info.meta_offset) + q - int'(response.rel);
          for (int w = 0; w < WORDS; w++) begin
            if (word == w && response.word_en[w]) begin
              stage_meta[response.buffer][j][q] <= spm_opf_rsp_rdata[w];
            end
          end
        end
      end
    end

    if (response_valid && response.kind == KIND_BIAS) begin
      for (int b = 0; b < BIAS_WORDS; b++) begin
        int word;
        word = b - int'(response.rel);
        for (int w = 0; w < WORDS; w++) begin
          if (word == w && response.word_en[w]) begin
            stage_bias[response.buffer][b] <= spm_opf_rsp_rdata[w];
          end
        end
      end
    end
  end

  // Buffer state. The issue stage frees buffers in fill order.
  // A buffer is taken from its last request until its release, so a run of short chunks cannot
  // start refilling it while its own responses are still on the way.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q <= '0;
      taken_q <= '0;
      release_buffer_q <= 1'b0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (response_valid && response.last && response.buffer == 1'(b)) begin
          full_q[b] <= 1'b1;
        end else if (stage_release && release_buffer_q == 1'(b)) begin
          full_q[b] <= 1'b0;
        end
        if (next_fire && request_last && buffer_q == 1'(b)) begin
          taken_q[b] <= 1'b1;
        end else if (stage_release && release_buffer_q == 1'(b)) begin
          taken_q[b] <= 1'b0;
        end
      end
      if (stage_release) begin
        release_buffer_q <= !release_buffer_q;
      end
    end
  end

  assign stage_full = full_q;

endmodule
