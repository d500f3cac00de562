// Scratchpad side of the vector unit: load and store queues and program loads.
// A vector request must be aligned to its four words, so a vector at an address that is not a
// multiple of 128 bytes takes two requests with word enables. Each port is driven straight
// from a request register that the scratchpad's registered ready only reloads. Read data
// comes back four cycles after each grant, three after its grant pulse, so the tag of every
// read waits in a small queue until its pulse and then rides a delay line to its data.
module czn_vpu_lsu
  import czn_vpu_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    // Commands from issue
    input  logic                                              load_push_valid,
    output logic                                              load_push_ready,
    input  load_cmd_t                                         load_push,
    input  logic                                              store_push_valid,
    output logic                                              store_push_ready,
    input  store_cmd_t                                        store_push,
    output logic                                              loads_waiting,
    output logic                                              stores_waiting,
    output logic                                              idle,
    // Program load
    input  logic                                              program_start,
    input  czn_pkg::spm_waddr_t                               program_word,
    input  logic                [         PM_WORD_ADDR_W-1:0] program_pm_word,
    input  logic                [           PM_WORD_ADDR_W:0] program_words,
    output logic                                              program_done,
    output logic                                              pm_write_valid,
    output logic                [         PM_WORD_ADDR_W-1:0] pm_write_addr,
    output czn_pkg::spm_word_t                                pm_write_data,
    // Register file writes
    output logic                                              load_write_valid,
    output reg_idx_t                                          load_write_rd,
    output vreg_t                                             load_write_data,
    // Scratchpad read port
    output logic                                              vpu_rd_spm_req_valid,
    input  logic                                              spm_vpu_rd_req_ready,
    output czn_pkg::spm_cmd_t                                 vpu_rd_spm_req,
    output logic                [czn_pkg::VPU_PORT_WORDS-1:0] vpu_rd_spm_req_word_en,
    input  logic                                              spm_vpu_rd_grant,
    // Responses are timed by the tag line off the grant pulse, and the checker compares it
    // with this valid
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                              spm_vpu_rd_rsp_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  czn_pkg::spm_word_t  [czn_pkg::VPU_PORT_WORDS-1:0] spm_vpu_rd_rsp_rdata,
    // Scratchpad write port
    output logic                                              vpu_wr_spm_req_valid,
    input  logic                                              spm_vpu_wr_req_ready,
    output czn_pkg::spm_cmd_t                                 vpu_wr_spm_req,
    output logic                [czn_pkg::VPU_PORT_WORDS-1:0] vpu_wr_spm_req_word_en,
    output czn_pkg::spm_word_t  [czn_pkg::VPU_PORT_WORDS-1:0] vpu_wr_spm_req_wdata,
    output czn_pkg::spm_mask_t  [czn_pkg::VPU_PORT_WORDS-1:0] vpu_wr_spm_req_wmask,
    input  logic                                              spm_vpu_wr_grant
);

  localparam int unsigned WORDS = czn_pkg::VPU_PORT_WORDS;
  localparam int unsigned LATENCY = czn_pkg::SPM_RD_LATENCY;
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned TAG_STAGES = LATENCY - 1;
  localparam int unsigned WORD_BYTES = czn_pkg::SPM_WORD_BYTES;

  // Load queue
  logic load_head_valid;
  logic load_head_pop;
  load_cmd_t load_head;
  logic load_part_q;
  logic load_split;

  czn_fifo #(
      .WIDTH($bits(load_cmd_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_load_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(load_push_valid),
      .push_ready(load_push_ready),
      .push_data (load_push),
      .pop_valid (load_head_valid),
      .pop_ready (load_head_pop),
      .pop_data  (load_head),
      .level     ()
  );

  assign load_split = load_head.offset != 2'd0;

  // Program load counters
  logic program_active_q;
  logic [PM_WORD_ADDR_W:0] program_issued_q;
  logic [PM_WORD_ADDR_W:0] program_written_q;
  logic [PM_WORD_ADDR_W:0] program_words_q;
  czn_pkg::spm_waddr_t program_word_q;
  logic [PM_WORD_ADDR_W-1:0] program_pm_word_q;
  czn_pkg::spm_waddr_t program_next_word;

  assign program_next_word = program_word_q + czn_pkg::spm_waddr_t'(program_issued_q);

  // Read requests
  typedef struct packed {
    czn_pkg::spm_cmd_t cmd;
    logic [WORDS-1:0]  word_en;
  } read_request_t;

  logic read_next_valid;
  read_request_t read_next;
  load_tag_t read_next_tag;
  logic read_valid_q;
  read_request_t read_request_q;
  logic read_push;
  logic read_load;
  logic tag_room;

  always_comb begin
    read_next = '0;
    read_next_tag = '0;
    if (program_active_q) begin
      read_next_valid = program_issued_q != program_words_q;
      read_next.cmd.addr = {program_next_word[czn_pkg::SPM_WADDR_W-1:2], 2'b00};
      read_next.word_en = WORDS'(1) << program_next_word[1:0];
      read_next_tag.part = PART_PROGRAM;
      read_next_tag.offset = program_next_word[1:0];
      read_next_tag.pm_word = program_pm_word_q + PM_WORD_ADDR_W'(program_issued_q);
    end else begin
      read_next_valid = load_head_valid;
      read_next_tag.offset = load_head.offset;
      read_next_tag.rd = load_head.rd;
      read_next_tag.count = load_head.count;
      read_next_tag.bf16 = load_head.bf16;
      if (!load_split) begin
        read_next.cmd.addr = load_head.base;
        read_next.word_en  = '1;
        read_next_tag.part = PART_WHOLE;
      end else if (!load_part_q) begin
        read_next.cmd.addr = load_head.base;
        read_next.word_en  = WORDS'(4'b1111 << load_head.offset);
        read_next_tag.part = PART_FIRST;
      end else begin
        read_next.cmd.addr = load_head.base + czn_pkg::spm_waddr_t'(WORDS);
        read_next.word_en  = WORDS'((4'b0001 << load_head.offset) - 4'b0001);
        read_next_tag.part = PART_SECOND;
      end
    end
  end

  // The register takes the next request when it is empty or pushes this cycle, and only when
  // the tag queue has room, which reserves the response's slot before the push. The load
  // queue and the program counters move with it.
  assign read_push     = read_valid_q && spm_vpu_rd_req_ready;
  assign read_load     = read_next_valid && (!read_valid_q || read_push) && tag_room;
  assign load_head_pop = read_load && !program_active_q && (!load_split || load_part_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else if (read_load || read_push) begin
      read_valid_q <= read_load;
    end
  end

  always_ff @(posedge clk) begin
    if (read_load) begin
      read_request_q <= read_next;
    end
  end

  assign vpu_rd_spm_req_valid = read_valid_q;
  assign vpu_rd_spm_req = read_request_q.cmd;
  assign vpu_rd_spm_req_word_en = read_request_q.word_en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_part_q <= 1'b0;
      program_active_q <= 1'b0;
      program_issued_q <= '0;
      program_written_q <= '0;
      program_words_q <= '0;
    end else begin
      if (read_load && !program_active_q && load_split) begin
        load_part_q <= !load_part_q;
      end
      if (program_start) begin
        program_active_q  <= 1'b1;
        program_issued_q  <= '0;
        program_written_q <= '0;
        program_words_q   <= program_words;
      end else begin
        if (program_done) begin
          program_active_q <= 1'b0;
        end
        if (read_load && program_active_q) begin
          program_issued_q <= program_issued_q + 1'b1;
        end
        if (pm_write_valid) begin
          program_written_q <= program_written_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (program_start) begin
      program_word_q <= program_word;
      program_pm_word_q <= program_pm_word;
    end
  end

  assign program_done = program_active_q && (program_written_q == program_words_q);

  // Tags of reads not yet granted, from the register load to the grant pulse. Reads are
  // granted in push order, so each pulse belongs to the oldest tag.
  logic tags_pending;
  load_tag_t granted_tag;

  czn_fifo #(
      .WIDTH($bits(load_tag_t)),
      .DEPTH(READ_TAG_DEPTH)
  ) u_tag_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(read_load),
      .push_ready(tag_room),
      .push_data (read_next_tag),
      .pop_valid (tags_pending),
      .pop_ready (spm_vpu_rd_grant),
      .pop_data  (granted_tag),
      .level     ()
  );

  // Tags of granted reads, one stage per cycle from the grant pulse to the data
  logic [TAG_STAGES-1:0] tag_valid_q;
  load_tag_t [TAG_STAGES-1:0] tag_q;
  load_tag_t response_tag;
  logic response_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[TAG_STAGES-2:0], spm_vpu_rd_grant};
    end
  end

  always_ff @(posedge clk) begin
    if (spm_vpu_rd_grant) begin
      tag_q[0] <= granted_tag;
    end
    for (int unsigned s = 1; s < TAG_STAGES; s++) begin
      if (tag_valid_q[s-1]) begin
        tag_q[s] <= tag_q[s-1];
      end
    end
  end

  assign response_valid = tag_valid_q[TAG_STAGES-1];
  assign response_tag   = tag_q[TAG_STAGES-1];

  // Response assembly
  czn_pkg::spm_word_t [WORDS-1:0] first_part_q;
  czn_pkg::spm_word_t [WORDS-1:0] vector_words;
  vreg_t tail_mask;

  always_ff @(posedge clk) begin
    if (response_valid && (response_tag.part == PART_FIRST)) begin
      first_part_q <= spm_vpu_rd_rsp_rdata;
    end
  end

  // Vector word k is memory word k + offset, found in the first response or, past the end of
  // the four-word group, in the second
  always_comb begin
    for (int unsigned k = 0; k < WORDS; k++) begin
      logic [1:0] source_word;
      source_word = 2'(k + 32'(response_tag.offset));
      if (response_tag.part != PART_SECOND) begin
        vector_words[k] = spm_vpu_rd_rsp_rdata[k];
      end else if (k < WORDS - 32'(response_tag.offset)) begin
        vector_words[k] = first_part_q[source_word];
      end else begin
        vector_words[k] = spm_vpu_rd_rsp_rdata[source_word];
      end
    end
    for (int unsigned b = 0; b < VREG_BYTES; b++) begin
      tail_mask[8*b+:8] = {8{lane_bytes(response_tag.count, response_tag.bf16) [b]}};
    end
  end

  assign load_write_valid = response_valid &&
      ((response_tag.part == PART_WHOLE) || (response_tag.part == PART_SECOND));
  assign load_write_rd = response_tag.rd;
  assign load_write_data = vector_words & tail_mask;

  assign pm_write_valid = response_valid && (response_tag.part == PART_PROGRAM);
  assign pm_write_addr = response_tag.pm_word;
  assign pm_write_data = spm_vpu_rd_rsp_rdata[response_tag.offset];

  // Store queue
  logic store_head_valid;
  logic store_head_pop;
  store_cmd_t store_head;
  logic store_part_q;
  logic store_split;
  logic store_advance;

  czn_fifo #(
      .WIDTH($bits(store_cmd_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_store_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(store_push_valid),
      .push_ready(store_push_ready),
      .push_data (store_push),
      .pop_valid (store_head_valid),
      .pop_ready (store_head_pop),
      .pop_data  (store_head),
      .level     ()
  );

  assign store_split = store_head.offset != 2'd0;

  // Write requests
  typedef struct packed {
    czn_pkg::spm_cmd_t              cmd;
    logic [WORDS-1:0]               word_en;
    czn_pkg::spm_word_t [WORDS-1:0] wdata;
    czn_pkg::spm_mask_t [WORDS-1:0] wmask;
  } write_request_t;

  logic write_next_valid;
  write_request_t write_next;
  logic write_valid_q;
  write_request_t write_request_q;
  logic write_push;
  logic write_load;

  // Word k of the vector goes to request word k + offset, or to word k + offset - 4 of the
  // second request.
  always_comb begin
    write_next = '0;
    write_next.cmd.write = 1'b1;
    write_next.cmd.addr = store_part_q ? (store_head.base + czn_pkg::spm_waddr_t'(WORDS)) :
        store_head.base;
    for (int unsigned j = 0; j < WORDS; j++) begin
      int unsigned k;
      logic in_part;
      if (!store_part_q) begin
        in_part = j >= 32'(store_head.offset);
        k = j - 32'(store_head.offset);
      end else begin
        in_part = j < 32'(store_head.offset);
        k = j + WORDS - 32'(store_head.offset);
      end
      k = k % WORDS;
      write_next.wdata[j] = store_head.data[czn_pkg::SPM_WORD_W*k+:czn_pkg::SPM_WORD_W];
      write_next.wmask[j] = in_part ? store_head.mask[WORD_BYTES*k+:WORD_BYTES] : '0;
      write_next.word_en[j] = in_part && (write_next.wmask[j] != '0);
    end
  end

  // A request with no byte to write is dropped at once and never enters the register
  assign write_next_valid = store_head_valid && (write_next.word_en != '0);
  assign write_push = write_valid_q && spm_vpu_wr_req_ready;
  assign write_load = write_next_valid && (!write_valid_q || write_push);
  assign store_advance = store_head_valid && (write_load || (write_next.word_en == '0));
  assign store_head_pop = store_advance && (!store_split || store_part_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_part_q <= 1'b0;
    end else if (store_advance && store_split) begin
      store_part_q <= !store_part_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else if (write_load || write_push) begin
      write_valid_q <= write_load;
    end
  end

  always_ff @(posedge clk) begin
    if (write_load) begin
      write_request_q <= write_next;
    end
  end

  assign vpu_wr_spm_req_valid = write_valid_q;
  assign vpu_wr_spm_req = write_request_q.cmd;
  assign vpu_wr_spm_req_word_en = write_request_q.word_en;
  assign vpu_wr_spm_req_wdata = write_request_q.wdata;
  assign vpu_wr_spm_req_wmask = write_request_q.wmask;

  // Writes pushed and not yet granted. At most two wait in the scratchpad's queue and one
  // more awaits its pulse.
  logic [WRITE_COUNT_W-1:0] writes_ungranted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_ungranted_q <= '0;
    end else if (write_push != spm_vpu_wr_grant) begin
      writes_ungranted_q <= write_push ? writes_ungranted_q + 1'b1 : writes_ungranted_q - 1'b1;
    end
  end

  // Status. A load awaits its grant from its queue to its pulse, which the tag queue covers
  // once the load has left the load queue, and a store likewise through its register and
  // the count of ungranted writes.
  assign loads_waiting = load_head_valid || tags_pending;
  assign stores_waiting = store_head_valid || write_valid_q || (writes_ungranted_q != '0);
  assign idle = !loads_waiting && !stores_waiting && (tag_valid_q == '0) && !program_active_q;

endmodule
