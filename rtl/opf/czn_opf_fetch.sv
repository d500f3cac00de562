// Operand fetch for one side of the grid (A rows or B columns). For each chunk command we read
// the blocks of every valid row, one scratchpad request per aligned group of words, and one
// scale word per K block, and on B the bias row at the start of a tile. Rows are taken from
// two streams (even and odd rows), and we pick the stream that keeps off the bank group of the
// other side's request. The request at the port sits in a register, worked out a cycle ahead,
// so the scratchpad sees it straight from flops and its grant only reloads the register. Data
// lands in one of two staging buffers while the issue stage reads the other, and a buffer
// counts as full once its last response is in.
module czn_opf_fetch #(
    parameter  int unsigned GRID         = 4,
    parameter  int unsigned WORDS        = 4,
    parameter  int unsigned CHUNK_BLOCKS = 4,
    parameter  bit          SIDE_A       = 1'b1,
    parameter  int unsigned GROUP_W      = 2,
    localparam int unsigned ENTRIES      = 2 * GRID,
    localparam int unsigned BIAS_WORDS   = ENTRIES * 4 / czn_pkg::SPM_WORD_BYTES + 1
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
    input logic spm_opf_rsp_valid,
    input czn_pkg::spm_word_t [WORDS-1:0] spm_opf_rsp_rdata,
    // Bank group of this side's row request, next and at the port
    output logic fetch_next_valid,
    output logic [GROUP_W-1:0] fetch_next_group,
    output logic fetch_port_valid,
    output logic [GROUP_W-1:0] fetch_port_group,
    output logic fetch_reload,
    // Bank group the other side is using
    input logic other_port_valid,
    input logic [GROUP_W-1:0] other_port_group,
    input logic other_next_valid,
    input logic [GROUP_W-1:0] other_next_group,
    input logic other_reload,
    input logic stage_release,
    output logic [1:0] stage_full,
    output czn_pkg::spm_word_t [1:0][ENTRIES-1:0][CHUNK_BLOCKS-1:0] stage_data,
    output logic [1:0][CHUNK_BLOCKS-1:0][ENTRIES-1:0][7:0] stage_scale0,
    output logic [1:0][CHUNK_BLOCKS-1:0][ENTRIES-1:0][7:0] stage_scale1,
    output czn_pkg::spm_word_t [1:0][BIAS_WORDS-1:0] stage_bias
);
  import czn_pkg::*;
  import czn_opf_pkg::*;

  localparam int unsigned WORD_LOG2 = $clog2(WORDS);
  localparam int unsigned ENTRY_LOG2 = $clog2(ENTRIES);
  localparam int unsigned REL_W = WORD_LOG2 + 2;
  localparam int unsigned ROW_W = ENTRY_LOG2 + 1;
  localparam int unsigned BLOCK_W = $clog2(CHUNK_BLOCKS);

  typedef enum logic [1:0] {
    FETCH_ROWS,
    FETCH_SCALES,
    FETCH_BIAS
  } fetch_phase_e;

  typedef enum logic [1:0] {
    KIND_DATA,
    KIND_SCALE,
    KIND_BIAS
  } fetch_kind_e;

  typedef struct packed {
    fetch_kind_e             kind;
    logic                    buffer;
    logic [ROW_W-1:0]        row;
    logic [BLOCK_W-1:0]      block;
    logic signed [REL_W-1:0] rel;
    logic [WORDS-1:0]        word_en;
    logic                    last;
  } request_meta_t;

  // Per-buffer chunk facts the responses need after the command has gone
  typedef struct packed {
    logic               half_blocks;
    logic               tail_valid;
    logic [BLOCK_W-1:0] tail_block;
    logic [4:0]         k_tail;
    logic [4:0]         scale_offset;
  } buffer_info_t;

  logic                                    started_q;
  logic                                    buffer_q;
  fetch_phase_e                            phase_q;
  logic          [               1:0][6:0] stream_row_q;
  logic          [               1:0]      stream_done_q;
  addr_t         [               1:0]      stream_addr_q;
  logic                                    stream_q;
  logic                                    part_q;
  logic          [       BLOCK_W-1:0]      block_q;
  addr_t                                   scale_addr_q;
  logic          [               1:0]      full_q;
  logic          [               1:0]      taken_q;
  logic                                    release_buffer_q;
  buffer_info_t  [               1:0]      info_q;
  request_meta_t [SPM_RD_LATENCY-1:0]      meta_q;

  // Chunk facts on this side
  logic                                    half_blocks;
  logic          [               6:0]      rows;
  addr_t                                   first_addr;
  addr_t                                   stride;
  addr_t                                   scale_first_addr;
  addr_t                                   scale_stride;
  logic                                    bias_needed;

  always_comb begin
    if (SIDE_A) begin
      half_blocks = chunk.fmt_a == FMT_E2M1;
      rows = 7'(chunk.rows);
      first_addr = chunk.a_addr;
      stride = chunk.a_stride;
      scale_first_addr = chunk.a_scale_addr;
      scale_stride = chunk.a_scale_stride;
      bias_needed = 1'b0;
    end else begin
      half_blocks = chunk.fmt_b == FMT_E2M1;
      rows = 7'(chunk.cols);
      first_addr = chunk.b_addr;
      stride = chunk.b_stride;
      scale_first_addr = chunk.b_scale_addr;
      scale_stride = chunk.b_scale_stride;
      bias_needed = chunk.tile_first && chunk.bias_en;
    end
  end

  // A reads its scales before its rows and B after them. Both sides start a chunk together, and
  // all K blocks of one side's scales usually sit in one scale bank, so fetching them at the
  // same time would make one side wait out the other's whole scale phase.
  localparam fetch_phase_e FIRST_PHASE = SIDE_A ? FETCH_SCALES : FETCH_ROWS;

  // The first request of a chunk is worked out in the cycle the chunk is taken, so the state
  // registers only take over from the second request on.
  logic                       first_request;
  fetch_phase_e               phase;
  logic                       part;
  logic         [BLOCK_W-1:0] block;
  addr_t                      scale_addr;

  assign first_request = !started_q;
  assign phase = first_request ? FIRST_PHASE : phase_q;
  assign part = first_request ? 1'b0 : part_q;
  assign block = first_request ? '0 : block_q;
  assign scale_addr = first_request ? scale_first_addr : scale_addr_q;

  // Row streams
  // The second part of a row that straddles two word groups keeps its stream. Otherwise we
  // alternate, unless the other side sits on the bank group of the preferred stream and the
  // other stream would miss it. The choice looks at registered stream state only. A chunk's
  // first request always takes stream 0, so the chunk queue never feeds the choice, and B's
  // choice does not wait on A's chunk queue.
  logic  [1:0][        6:0] stream_row;
  addr_t [1:0]              stream_addr;
  logic  [1:0]              stream_done;
  logic  [1:0]              stream_advance_done;
  logic  [1:0][GROUP_W-1:0] stream_group;
  addr_t [1:0]              stream_next;
  logic  [1:0]              next_hit;
  logic  [1:0]              port_hit;
  logic                     fixed;
  logic                     fixed_stream;
  logic                     preferred_next;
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
      next_hit[t] = other_next_valid && stream_group[t] == other_next_group;
      port_hit[t] = other_port_valid && stream_group[t] == other_port_group;
    end

    if (first_request) begin
      fixed = 1'b1;
      fixed_stream = 1'b0;
    end else if (part_q || stream_done_q[!stream_q]) begin
      fixed = 1'b1;
      fixed_stream = stream_q;
    end else if (stream_done_q[stream_q]) begin
      fixed = 1'b1;
      fixed_stream = !stream_q;
    end else begin
      fixed = 1'b0;
      fixed_stream = stream_q;
    end

    preferred_next = !stream_q;
    if (next_hit[preferred_next] && !next_hit[!preferred_next]) begin
      preferred_next = !preferred_next;
    end
    preferred_port = !stream_q;
    if (port_hit[preferred_port] && !port_hit[!preferred_port]) begin
      preferred_port = !preferred_port;
    end
  end

  // The other side's request in the next cycle is its next one if it reloads now, and its port
  // request if not. Its reload only picks between the two choices, which are worked out
  // beforehand, as are the request candidates of both streams.
  logic reload_stream;

  assign reload_stream = fixed ? fixed_stream : preferred_next;
  assign stream = (fixed || other_reload) ? reload_stream : preferred_port;

  // Next request
  typedef struct packed {
    spm_cmd_t         cmd;
    logic [WORDS-1:0] word_en;
    request_meta_t    meta;
  } request_t;

  // Words a request group spans past its first one. A row or the bias row never spans more
  // than WORDS words, so only the low address bits decide where it splits, and no adder over
  // the whole address stands in front of the sequencer.
  logic [BLOCK_COUNT_W-1:0] row_words;
  logic [    WORD_LOG2-1:0] row_extra;
  logic [    WORD_LOG2-1:0] bias_extra;

  assign row_words  = half_blocks ? (chunk.blocks + 1'b1) >> 1 : chunk.blocks;
  assign row_extra  = WORD_LOG2'(row_words - 1'b1);
  assign bias_extra = WORD_LOG2'((7'(chunk.bias_addr[4:0]) + 7'(ENTRIES * 4 - 1)) >> 5);

  // One candidate per stream
  request_t [1:0] candidate_request;
  logic     [1:0] candidate_last;
  logic     [1:0] candidate_group_done;
  logic     [1:0] candidate_stream_last;

  for (genvar c = 0; c < 2; c++) begin : g_candidate
    logic [SPM_WADDR_W-1:0] range_first;
    logic [WORD_LOG2:0] range_end;
    logic range_split;
    logic [SPM_WADDR_W-1:0] group_first;
    logic [SPM_WADDR_W-1:0] second_group;
    logic [WORD_LOG2-1:0] low_word;
    logic [WORD_LOG2-1:0] high_word;
    logic group_done;
    request_t request;

    assign candidate_stream_last[c] = stream_advance_done[c] && stream_done[1-c];

    // Word range of the request group
    // A second part never belongs to a chunk's first request, so its group comes from the
    // stream register and not from the chunk queue.
    always_comb begin
      if (phase == FETCH_BIAS) begin
        range_first = chunk.bias_addr[SPM_ADDR_W-1:5];
        range_end = {1'b0, range_first[WORD_LOG2-1:0]} + {1'b0, bias_extra};
        second_group = ((range_first >> WORD_LOG2) << WORD_LOG2) + SPM_WADDR_W'(WORDS);
      end else begin
        range_first = stream_addr[c][SPM_ADDR_W-1:5];
        range_end = {1'b0, range_first[WORD_LOG2-1:0]} + {1'b0, row_extra};
        second_group = ((stream_addr_q[c][SPM_ADDR_W-1:5] >> WORD_LOG2) << WORD_LOG2)
            + SPM_WADDR_W'(WORDS);
      end
      range_split = range_end[WORD_LOG2];
      group_first = (range_first >> WORD_LOG2) << WORD_LOG2;
      low_word = part ? '0 : range_first[WORD_LOG2-1:0];
      high_word = (range_split && !part) ? WORD_LOG2'(WORDS - 1) : range_end[WORD_LOG2-1:0];
    end

    always_comb begin
      request = '0;
      request.cmd.write = 1'b0;
      request.meta.buffer = buffer_q;
      request.meta.row = stream_row[c][ROW_W-1:0];
      request.meta.block = block;
      group_done = !range_split || part;

      unique case (phase)
        FETCH_ROWS, FETCH_BIAS: begin
          request.cmd.addr = part ? second_group : group_first;
          for (int w = 0; w < WORDS; w++) begin
            request.word_en[w] = w >= int'(low_word) && w <= int'(high_word);
          end
          request.meta.kind = (phase == FETCH_BIAS) ? KIND_BIAS : KIND_DATA;
          request.meta.rel = part ? REL_W'(WORDS) - REL_W'(range_first[WORD_LOG2-1:0])
                                  : -REL_W'(range_first[WORD_LOG2-1:0]);
        end
        default: begin
          request.cmd.addr = scale_addr[SPM_ADDR_W-1:5];
          request.word_en[0] = 1'b1;
          request.meta.kind = KIND_SCALE;
          group_done = 1'b1;
        end
      endcase
      request.meta.word_en = request.word_en;

      unique case (phase)
        FETCH_ROWS: candidate_last[c] = SIDE_A && group_done && candidate_stream_last[c];
        FETCH_SCALES:
        candidate_last[c] = !SIDE_A && (block == BLOCK_W'(chunk.blocks - 1'b1)) && !bias_needed;
        default: candidate_last[c] = group_done;
      endcase
      request.meta.last = candidate_last[c];
    end

    assign candidate_request[c] = request;
    assign candidate_group_done[c] = group_done;
  end

  logic     next_valid;
  logic     next_ready;
  logic     next_fire;
  logic     request_last;
  logic     group_done;
  request_t next_request;

  assign next_valid = started_q || (chunk_valid && !taken_q[buffer_q]);
  assign next_fire = next_valid && next_ready;
  assign next_request = candidate_request[stream];
  assign request_last = candidate_last[stream];
  assign group_done = candidate_group_done[stream];
  assign stream_last = candidate_stream_last[stream];

  assign chunk_ready = next_fire && request_last;

  // Request register
  // The port is driven from this register, and the grant only reloads it and advances the
  // sequencer, so no path runs from the chunk queue or the sequencer through the arbiter.
  logic     request_valid;
  logic     request_fire;
  request_t request;

  assign next_ready = !request_valid || spm_opf_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid <= 1'b0;
    end else if (next_ready) begin
      request_valid <= next_valid;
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

  // Bank groups of the row requests, for the other side. The next group is the one this side
  // takes if the other side reloads, which is the only case in which the other side uses it.
  // It comes from the stream registers alone, so it is given only after a chunk's first
  // request. That costs nothing on A, whose chunks start with their scales. A second part sits
  // in the word group after its first part.
  logic               next_rows;
  logic               port_rows;
  logic [GROUP_W-1:0] next_group;
  logic [GROUP_W-1:0] port_group;

  assign next_rows = started_q && phase_q == FETCH_ROWS;
  assign next_group = part_q ? stream_group[reload_stream] + 1'b1 : stream_group[reload_stream];
  assign port_rows = request_valid && request.meta.kind == KIND_DATA;
  assign port_group = request.cmd.addr[WORD_LOG2+:GROUP_W];
  assign fetch_next_valid = next_rows;
  assign fetch_next_group = next_group;
  assign fetch_port_valid = port_rows;
  assign fetch_port_group = port_group;
  assign fetch_reload = next_ready;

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
      part_q <= 1'b0;
      block_q <= '0;
    end else if (next_fire) begin
      started_q <= !request_last;
      phase_q <= phase;
      stream_row_q <= stream_row;
      stream_done_q <= stream_done;
      part_q <= part;
      block_q <= block;
      unique case (phase)
        FETCH_ROWS: begin
          if (!group_done) begin
            part_q <= 1'b1;
          end else begin
            part_q <= 1'b0;
            stream_row_q[stream] <= stream_row[stream] + 7'd2;
            stream_done_q[stream] <= stream_advance_done[stream];
            if (stream_last) begin
              phase_q <= FETCH_SCALES;
            end
          end
        end
        FETCH_SCALES: begin
          block_q <= block + 1'b1;
          if (block == BLOCK_W'(chunk.blocks - 1'b1)) begin
            phase_q <= SIDE_A ? FETCH_ROWS : FETCH_BIAS;
            part_q  <= 1'b0;
          end
        end
        default: begin
          part_q <= 1'b1;
        end
      endcase
      if (request_last) begin
        buffer_q <= !buffer_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (next_fire) begin
      for (int t = 0; t < 2; t++) begin
        stream_addr_q[t] <= (phase == FETCH_ROWS && group_done && stream == 1'(t)) ? stream_next[t]
                                                                                  : stream_addr[t];
      end
      scale_addr_q <= scale_addr;
      if (phase == FETCH_SCALES) begin
        scale_addr_q <= scale_addr + scale_stride;
      end
    end
  end

  // Buffer facts, taken when a chunk starts
  always_ff @(posedge clk) begin
    if (next_fire && first_request) begin
      info_q[buffer_q].half_blocks <= half_blocks;
      info_q[buffer_q].tail_valid <= chunk.tile_last && chunk.k_tail != '0;
      info_q[buffer_q].tail_block <= BLOCK_W'(chunk.blocks - 1'b1);
      info_q[buffer_q].k_tail <= chunk.k_tail;
      info_q[buffer_q].scale_offset <= scale_first_addr[4:0];
    end
  end

  // Requests in flight, one stage per cycle of read latency
  logic [SPM_RD_LATENCY-1:0] meta_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_valid_q <= '0;
    end else begin
      meta_valid_q <= {meta_valid_q[SPM_RD_LATENCY-2:0], request_fire};
    end
  end

  always_ff @(posedge clk) begin
    if (request_fire) begin
      meta_q[0] <= request.meta;
    end
    for (int s = 1; s < SPM_RD_LATENCY; s++) begin
      if (meta_valid_q[s-1]) begin
        meta_q[s] <= meta_q[s-1];
      end
    end
  end

  // Responses
  request_meta_t                  response;
  buffer_info_t                   response_info;
  logic                           response_valid;
  logic          [ENTRY_LOG2-1:0] response_entry;
  logic                           response_upper;

  assign response = meta_q[SPM_RD_LATENCY-1];
  assign response_valid = spm_opf_rsp_valid && meta_valid_q[SPM_RD_LATENCY-1];
  assign response_info = info_q[response.buffer];
  assign response_entry = response.row[ENTRY_LOG2-1:0];
  assign response_upper = SIDE_A && response.row[ENTRY_LOG2];

  // Each staged block picks the response word that holds it, masked past K in the last block
  spm_word_t [CHUNK_BLOCKS-1:0] block_word;
  logic      [CHUNK_BLOCKS-1:0] block_hit;

  always_comb begin
    for (int j = 0; j < CHUNK_BLOCKS; j++) begin
      int word;
      spm_word_t value;
      word = response_info.half_blocks ? (j >> 1) - int'(response.rel) : j - int'(response.rel);
      value = '0;
      block_hit[j] = 1'b0;
      for (int w = 0; w < WORDS; w++) begin
        if (word == w) begin
          block_hit[j] = response.word_en[w];
          value = spm_opf_rsp_rdata[w];
        end
      end
      if (response_info.half_blocks) begin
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
      for (int j = 0; j < CHUNK_BLOCKS; j++) begin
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

    if (response_valid && response.kind == KIND_SCALE) begin
      for (int r = 0; r < ENTRIES; r++) begin
        logic [4:0] low_byte;
        logic [4:0] high_byte;
        low_byte  = response_info.scale_offset + 5'(r);
        high_byte = response_info.scale_offset + 5'(r + ENTRIES);
        stage_scale0[response.buffer][response.block][r] <= spm_opf_rsp_rdata[0][8*low_byte+:8];
        stage_scale1[response.buffer][response.block][r] <= spm_opf_rsp_rdata[0][8*high_byte+:8];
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
