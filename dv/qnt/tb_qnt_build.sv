// One build of the quantizer against a behavioural scratchpad
module tb_qnt_build
  import czn_pkg::*;
  import tb_qnt_pkg::*;
#(
    parameter czn_pkg::czn_build_e BUILD = czn_pkg::CZN_BUILD_SMALL,
    parameter string PATH = ""
) (
    input  logic        clk,
    input  int unsigned seed,
    output logic        finished,
    output int unsigned checks,
    output int unsigned errors
);

  localparam int unsigned ELEM_WORDS = build_elem_banks(BUILD) * build_elem_bank_words(BUILD);
  localparam int unsigned SCALE_WORDS = SCALE_BANKS * build_scale_bank_words(BUILD);
  localparam int unsigned LATENCY = SPM_RD_LATENCY;
  localparam int unsigned JOB_CYCLES = 60000;
  localparam int unsigned SCALE_FLAG = 32'h8000;

  logic rst_n;

  logic cmd_quant_job_valid;
  logic quant_cmd_job_ready;
  job_t cmd_quant_job;
  logic quant_cmd_done_valid;
  logic cmd_quant_done_ready;
  job_done_t quant_cmd_done;
  logic qnt_rd_spm_req_valid;
  logic spm_qnt_rd_req_ready;
  logic spm_qnt_rd_grant;
  spm_cmd_t qnt_rd_spm_req;
  logic [QNT_RD_WORDS-1:0] qnt_rd_spm_req_word_en;
  logic spm_qnt_rd_rsp_valid;
  spm_word_t [QNT_RD_WORDS-1:0] spm_qnt_rd_rsp_rdata;
  logic qnt_row_wr_spm_req_valid;
  logic spm_qnt_row_wr_req_ready;
  logic spm_qnt_row_wr_grant;
  spm_cmd_t qnt_row_wr_spm_req;
  logic [0:0] qnt_row_wr_spm_req_word_en;
  spm_word_t [0:0] qnt_row_wr_spm_req_wdata;
  spm_mask_t [0:0] qnt_row_wr_spm_req_wmask;
  logic qnt_row_wr_spm_req_scale_en;
  spm_waddr_t qnt_row_wr_spm_req_scale_addr;
  spm_word_t qnt_row_wr_spm_req_scale_wdata;
  logic qnt_col_wr_spm_req_valid;
  logic spm_qnt_col_wr_req_ready;
  logic spm_qnt_col_wr_grant;
  spm_cmd_t qnt_col_wr_spm_req;
  logic [0:0] qnt_col_wr_spm_req_word_en;
  spm_word_t [0:0] qnt_col_wr_spm_req_wdata;
  spm_mask_t [0:0] qnt_col_wr_spm_req_wmask;
  logic qnt_col_wr_spm_req_scale_en;
  spm_waddr_t qnt_col_wr_spm_req_scale_addr;
  spm_word_t qnt_col_wr_spm_req_scale_wdata;
  logic qnt_busy;

  czn_qnt #(
      .BUILD(BUILD)
  ) u_dut (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .cmd_quant_job_valid           (cmd_quant_job_valid),
      .quant_cmd_job_ready           (quant_cmd_job_ready),
      .cmd_quant_job                 (cmd_quant_job),
      .quant_cmd_done_valid          (quant_cmd_done_valid),
      .cmd_quant_done_ready          (cmd_quant_done_ready),
      .quant_cmd_done                (quant_cmd_done),
      .qnt_rd_spm_req_valid          (qnt_rd_spm_req_valid),
      .spm_qnt_rd_req_ready          (spm_qnt_rd_req_ready),
      .spm_qnt_rd_grant              (spm_qnt_rd_grant),
      .qnt_rd_spm_req                (qnt_rd_spm_req),
      .qnt_rd_spm_req_word_en        (qnt_rd_spm_req_word_en),
      .spm_qnt_rd_rsp_valid          (spm_qnt_rd_rsp_valid),
      .spm_qnt_rd_rsp_rdata          (spm_qnt_rd_rsp_rdata),
      .qnt_row_wr_spm_req_valid      (qnt_row_wr_spm_req_valid),
      .spm_qnt_row_wr_req_ready      (spm_qnt_row_wr_req_ready),
      .spm_qnt_row_wr_grant          (spm_qnt_row_wr_grant),
      .qnt_row_wr_spm_req            (qnt_row_wr_spm_req),
      .qnt_row_wr_spm_req_word_en    (qnt_row_wr_spm_req_word_en),
      .qnt_row_wr_spm_req_wdata      (qnt_row_wr_spm_req_wdata),
      .qnt_row_wr_spm_req_wmask      (qnt_row_wr_spm_req_wmask),
      .qnt_row_wr_spm_req_scale_en   (qnt_row_wr_spm_req_scale_en),
      .qnt_row_wr_spm_req_scale_addr (qnt_row_wr_spm_req_scale_addr),
      .qnt_row_wr_spm_req_scale_wdata(qnt_row_wr_spm_req_scale_wdata),
      .qnt_col_wr_spm_req_valid      (qnt_col_wr_spm_req_valid),
      .spm_qnt_col_wr_req_ready      (spm_qnt_col_wr_req_ready),
      .spm_qnt_col_wr_grant          (spm_qnt_col_wr_grant),
      .qnt_col_wr_spm_req            (qnt_col_wr_spm_req),
      .qnt_col_wr_spm_req_word_en    (qnt_col_wr_spm_req_word_en),
      .qnt_col_wr_spm_req_wdata      (qnt_col_wr_spm_req_wdata),
      .qnt_col_wr_spm_req_wmask      (qnt_col_wr_spm_req_wmask),
      .qnt_col_wr_spm_req_scale_en   (qnt_col_wr_spm_req_scale_en),
      .qnt_col_wr_spm_req_scale_addr (qnt_col_wr_spm_req_scale_addr),
      .qnt_col_wr_spm_req_scale_wdata(qnt_col_wr_spm_req_scale_wdata),
      .qnt_busy                      (qnt_busy)
  );

  // Scratchpad image of the running job
  spm_word_t mem[int unsigned];
  spm_mask_t written[int unsigned];
  logic [LATENCY-1:0] rsp_valid_q;
  spm_word_t [LATENCY-1:0][QNT_RD_WORDS-1:0] rsp_data_q;
  int unsigned delay;
  int unsigned read_delay;
  longint unsigned cycle;
  int unsigned reads;
  int unsigned writes;
  longint unsigned first_read;
  longint unsigned last_read;
  int unsigned read_row_meets;
  int unsigned read_col_meets;
  int unsigned row_col_meets;
  string name;

  function automatic int unsigned canonical(spm_waddr_t waddr);
    int unsigned word;
    word = 32'(waddr);
    if ((word & SCALE_FLAG) != 0) begin
      return SCALE_FLAG | (word & (SCALE_WORDS - 1));
    end
    return word & (ELEM_WORDS - 1);
  endfunction

  function automatic int unsigned bank_of(spm_waddr_t waddr);
    int unsigned word;
    word = canonical(waddr);
    if ((word & SCALE_FLAG) != 0) begin
      return build_elem_banks(BUILD) + (word % SCALE_BANKS);
    end
    return word % build_elem_banks(BUILD);
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("tb_qnt %s: %s", name, message);
  endfunction

  function automatic void check(logic condition, string message);
    checks++;
    if (!condition) begin
      fail(message);
    end
  endfunction

  function automatic void apply_write(string port, spm_cmd_t request, logic [0:0] word_en,
                                      spm_word_t data, spm_mask_t mask);
    int unsigned key;
    key = canonical(request.addr);
    check(request.write && word_en == 1'b1, $sformatf("%s port: not a one-word write", port));
    if (!mem.exists(key)) begin
      mem[key] = '0;
    end
    if (!written.exists(key)) begin
      written[key] = '0;
    end
    for (int byte_index = 0; byte_index < SPM_WORD_BYTES; byte_index++) begin
      if (mask[byte_index]) begin
        if (written[key][byte_index]) begin
          fail($sformatf("%s port wrote byte %0d of word %h twice", port, byte_index, key));
        end
        written[key][byte_index]  = 1'b1;
        mem[key][8*byte_index+:8] = data[8*byte_index+:8];
      end
    end
    writes++;
  endfunction

  // Scratchpad ports. Each port pushes into a two-entry request queue whose ready is a
  // register. A head request is granted with the probability of the case in each cycle, its
  // grant pulse follows in the next cycle, and read data comes exactly four cycles after the
  // grant. Writes take effect at their grant.
  localparam int unsigned QUEUE_DEPTH = 2;

  typedef struct {
    spm_cmd_t   cmd;
    logic [0:0] word_en;
    spm_word_t  data;
    spm_mask_t  mask;
    logic       scale_en;
    spm_waddr_t scale_addr;
    spm_word_t  scale_data;
  } write_t;

  spm_cmd_t read_queue[$];
  write_t row_queue[$];
  write_t col_queue[$];
  int unsigned queue_full_cycles;

  always @(negedge clk) begin
    cycle++;
    cmd_quant_done_ready <= ($urandom_range(99) >= delay);
  end

  assign spm_qnt_rd_rsp_valid = rsp_valid_q[LATENCY-1];
  assign spm_qnt_rd_rsp_rdata = rsp_data_q[LATENCY-1];

  function automatic void grant_write(string port, write_t write);
    apply_write(port, write.cmd, write.word_en, write.data, write.mask);
    check((canonical(write.cmd.addr) & SCALE_FLAG) == 0, $sformatf(
          "%s port: element word addressed in the scale store", port));
    if (write.scale_en) begin
      check((canonical(write.scale_addr) & SCALE_FLAG) != 0, $sformatf(
            "%s port: scale word addressed in the element store", port));
      apply_write($sformatf("%s scale", port), '{write: 1'b1, addr: write.scale_addr}, 1'b1,
                  write.scale_data, '1);
    end
  endfunction

  function automatic write_t write_of(spm_cmd_t cmd, logic [0:0] word_en, spm_word_t data,
                                      spm_mask_t mask, logic scale_en, spm_waddr_t scale_addr,
                                      spm_word_t scale_data);
    write_t write;
    write.cmd = cmd;
    write.word_en = word_en;
    write.data = data;
    write.mask = mask;
    write.scale_en = scale_en;
    write.scale_addr = scale_addr;
    write.scale_data = scale_data;
    return write;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= '0;
      spm_qnt_rd_req_ready <= 1'b0;
      spm_qnt_row_wr_req_ready <= 1'b0;
      spm_qnt_col_wr_req_ready <= 1'b0;
      spm_qnt_rd_grant <= 1'b0;
      spm_qnt_row_wr_grant <= 1'b0;
      spm_qnt_col_wr_grant <= 1'b0;
      read_queue.delete();
      row_queue.delete();
      col_queue.delete();
    end else begin
      spm_word_t [QNT_RD_WORDS-1:0] pair;
      logic read_grant;
      logic row_grant;
      logic col_grant;
      int unsigned read_pair;
      int unsigned row_bank;
      int unsigned col_bank;
      int unsigned row_scale_bank;
      int unsigned col_scale_bank;
      logic writes_meet;
      pair = 'x;

      // Grants of this cycle, among the requests queued at its start
      read_grant = (read_queue.size() != 0) && ($urandom_range(99) >= read_delay);
      row_grant = (row_queue.size() != 0) && ($urandom_range(99) >= delay);
      col_grant = (col_queue.size() != 0) && ($urandom_range(99) >= delay);

      // Bank meetings among the heads granted together
      if (read_grant) read_pair = bank_of(read_queue[0].addr) >> 1;
      if (row_grant) begin
        row_bank = bank_of(row_queue[0].cmd.addr);
        row_scale_bank = bank_of(row_queue[0].scale_addr);
      end
      if (col_grant) begin
        col_bank = bank_of(col_queue[0].cmd.addr);
        col_scale_bank = bank_of(col_queue[0].scale_addr);
      end
      if (read_grant && row_grant && (row_bank >> 1) == read_pair) read_row_meets++;
      if (read_grant && col_grant && (col_bank >> 1) == read_pair) read_col_meets++;
      if (row_grant && col_grant) begin
        writes_meet = (row_bank == col_bank) || (row_queue[0].scale_en && col_queue[0].scale_en &&
            (row_scale_bank == col_scale_bank));
        if (writes_meet) row_col_meets++;
      end

      if (read_grant) begin
        spm_cmd_t read;
        read = read_queue.pop_front();
        for (int word = 0; word < QNT_RD_WORDS; word++) begin
          int unsigned key;
          key = canonical(read.addr + spm_waddr_t'(word));
          if (mem.exists(key)) begin
            pair[word] = mem[key];
          end else begin
            fail($sformatf("read of word %h outside the source", key));
          end
        end
        if (reads == 0) begin
          first_read = cycle;
        end
        last_read = cycle;
        reads++;
      end
      rsp_valid_q <= {rsp_valid_q[LATENCY-2:0], read_grant};
      rsp_data_q  <= {rsp_data_q[LATENCY-2:0], pair};
      if (row_grant) grant_write("row", row_queue.pop_front());
      if (col_grant) grant_write("col", col_queue.pop_front());
      spm_qnt_rd_grant <= read_grant;
      spm_qnt_row_wr_grant <= row_grant;
      spm_qnt_col_wr_grant <= col_grant;

      // Pushes of this cycle
      if (qnt_rd_spm_req_valid && spm_qnt_rd_req_ready) begin
        check(
            !qnt_rd_spm_req.write && qnt_rd_spm_req_word_en == '1 &&
                  qnt_rd_spm_req.addr[0] == 1'b0 && (canonical(
            qnt_rd_spm_req.addr) & SCALE_FLAG) == 0, "read is not an aligned element-store pair");
        read_queue.push_back(qnt_rd_spm_req);
      end
      if (qnt_row_wr_spm_req_valid && spm_qnt_row_wr_req_ready) begin
        row_queue.push_back(write_of(
                            qnt_row_wr_spm_req,
                            qnt_row_wr_spm_req_word_en,
                            qnt_row_wr_spm_req_wdata[0],
                            qnt_row_wr_spm_req_wmask[0],
                            qnt_row_wr_spm_req_scale_en,
                            qnt_row_wr_spm_req_scale_addr,
                            qnt_row_wr_spm_req_scale_wdata
                            ));
      end
      if (qnt_col_wr_spm_req_valid && spm_qnt_col_wr_req_ready) begin
        col_queue.push_back(write_of(
                            qnt_col_wr_spm_req,
                            qnt_col_wr_spm_req_word_en,
                            qnt_col_wr_spm_req_wdata[0],
                            qnt_col_wr_spm_req_wmask[0],
                            qnt_col_wr_spm_req_scale_en,
                            qnt_col_wr_spm_req_scale_addr,
                            qnt_col_wr_spm_req_scale_wdata
                            ));
      end

      // Ready for the next cycle: the queue has room
      spm_qnt_rd_req_ready <= (read_queue.size() < QUEUE_DEPTH);
      spm_qnt_row_wr_req_ready <= (row_queue.size() < QUEUE_DEPTH);
      spm_qnt_col_wr_req_ready <= (col_queue.size() < QUEUE_DEPTH);
      if (read_queue.size() == QUEUE_DEPTH || row_queue.size() == QUEUE_DEPTH ||
          col_queue.size() == QUEUE_DEPTH) begin
        queue_full_cycles++;
      end
    end
  end

  // Bytes of the last runs of a group, by byte address
  logic [7:0] both_bytes [longint unsigned];
  logic [7:0] row_bytes  [longint unsigned];
  logic [7:0] col_bytes  [longint unsigned];
  logic [7:0] union_bytes[longint unsigned];

  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) begin
      @(posedge clk);
      check(
          !quant_cmd_job_ready && !quant_cmd_done_valid && !qnt_rd_spm_req_valid &&
                !qnt_row_wr_spm_req_valid && !qnt_col_wr_spm_req_valid,
          "an output is active in reset");
    end
    release_reset();
  endtask

  // Release just after an edge, as a reset synchronizer does, and look at that cycle
  task automatic release_reset();
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    #1;
    check(
        !quant_cmd_job_ready && !quant_cmd_done_valid && !qnt_rd_spm_req_valid &&
              !qnt_row_wr_spm_req_valid && !qnt_col_wr_spm_req_valid,
        "an output is active in the cycle reset is released");
  endtask

  task automatic load(qnt_case c);
    mem.delete();
    written.delete();
    foreach (c.source[word]) begin
      mem[word] = c.source[word];
    end
    delay = c.delay;
    read_delay = c.read_delay;
    reads = 0;
    writes = 0;
    read_row_meets = 0;
    read_col_meets = 0;
    row_col_meets = 0;
  endtask

  // Presents the job until it is taken
  task automatic issue(qnt_case c, job_tag_t tag);
    @(negedge clk);
    cmd_quant_job_valid = 1'b1;
    cmd_quant_job = '0;
    cmd_quant_job.tag = tag;
    cmd_quant_job.desc.ctrl.opcode = OP_QUANT;
    cmd_quant_job.desc.body = c.body;
    do begin
      @(posedge clk);
    end while (!quant_cmd_job_ready);
    @(negedge clk);
    cmd_quant_job_valid = 1'b0;
    cmd_quant_job = 'x;
  endtask

  // Waits for the next completion and checks it
  task automatic await_done(job_tag_t tag, status_e status);
    int unsigned waited;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > JOB_CYCLES) begin
        $fatal(1, "tb_qnt %s: job did not complete", name);
      end
    end while (!(quant_cmd_done_valid && cmd_quant_done_ready));
    check(quant_cmd_done.tag == tag && quant_cmd_done.status == status, $sformatf(
          "done tag %h status %h, expected %h %h",
          quant_cmd_done.tag,
          quant_cmd_done.status,
          tag,
          status
          ));
  endtask

  // Every expected byte of the jobs, and nothing else
  function automatic void compare(qnt_case jobs[$]);
    spm_mask_t expect_mask[int unsigned];
    spm_word_t expect_data[int unsigned];
    foreach (jobs[index]) begin
      foreach (jobs[index].expect_mask[word]) begin
        expect_mask[word] = jobs[index].expect_mask[word];
        expect_data[word] = jobs[index].expect_data[word];
      end
    end
    foreach (expect_mask[word]) begin
      for (int byte_index = 0; byte_index < SPM_WORD_BYTES; byte_index++) begin
        if (expect_mask[word][byte_index]) begin
          checks++;
          if (!written.exists(word) || !written[word][byte_index]) begin
            fail($sformatf("byte %0d of word %h not written", byte_index, word));
          end else if (mem[word][8*byte_index+:8] !== expect_data[word][8*byte_index+:8]) begin
            fail($sformatf(
                 "byte %0d of word %h is %h, expected %h",
                 byte_index,
                 word,
                 mem[word][8*byte_index+:8],
                 expect_data[word][8*byte_index+:8]
                 ));
          end
        end
      end
    end
    foreach (written[word]) begin
      spm_mask_t allowed;
      allowed = expect_mask.exists(word) ? expect_mask[word] : '0;
      check((written[word] & ~allowed) == '0, $sformatf(
            "word %h written outside the outputs (mask %h)", word, written[word]));
    end
  endfunction

  function automatic logic [7:0] read_byte(longint unsigned address);
    int unsigned key;
    key = canonical(spm_waddr_t'(address >> $clog2(SPM_WORD_BYTES)));
    if (!mem.exists(key)) begin
      return 'x;
    end
    return mem[key][8*(address%SPM_WORD_BYTES)+:8];
  endfunction

  // Whether a code lies in the top binade of its format, the binade of 2^emax
  function automatic logic top_binade(logic [2:0] fmt, logic [7:0] code);
    case (fmt)
      3'd0, 3'd1: return code[6:0] >= 7'h78;
      3'd2: return code[4:0] >= 5'h18;
      3'd3: return code[4:0] >= 5'h1C;
      3'd4: return code[2:0] >= 3'h6;
      default: return (code[7] ? 9'd256 - 9'(code) : 9'(code)) >= 9'd64;
    endcase
  endfunction

  // The largest element of every written block lands in the top binade, unless
  // its scale is 0x00 (zero or clamped block) or 0xFF (NaN or infinity). Pruning
  // always keeps a block's largest element, so compressed rows hold it too.
  function automatic void check_top_binade(qnt_case c);
    quant_body_t body;
    int unsigned block_bytes;
    int unsigned elements;
    int unsigned lines[2];
    int unsigned blocks[2];
    body = c.body;
    block_bytes = (body.fmt == 3'd4) ? 16 : 32;
    lines = '{body.m, body.n};
    blocks = '{(body.n + 31) / 32, (body.m + 31) / 32};
    for (int axis = 0; axis < 2; axis++) begin
      if ((axis == 0) ? !body.row_en : !body.col_en) continue;
      for (int line = 0; line < lines[axis]; line++) begin
        for (int block = 0; block < blocks[axis]; block++) begin
          longint unsigned base;
          longint unsigned scale_address;
          logic [7:0] scale;
          logic found;
          elements = (axis == 0 && body.prune) ? 16 : 32;
          if (axis == 0) begin
            base = body.row_addr + line * body.row_stride + block * block_bytes * elements / 32;
            scale_address = body.row_scale_addr + block * body.row_scale_stride + line;
          end else begin
            base = body.col_addr + line * body.col_stride + block * block_bytes;
            scale_address = body.col_scale_addr + block * body.col_scale_stride + line;
          end
          // Outputs alias within their own store, also when the walk carries into bit 20
          base = base & ~longint'(SPM_SCALE_BASE);
          scale_address = scale_address | longint'(SPM_SCALE_BASE);
          scale = read_byte(scale_address);
          if (scale == 8'h00 || scale == 8'hFF) continue;
          found = 1'b0;
          for (int element = 0; element < elements; element++) begin
            logic [7:0] code;
            if (body.fmt == 3'd4) begin
              code = read_byte(base + element / 2) >> (4 * (element % 2));
            end else begin
              code = read_byte(base + element);
            end
            found |= top_binade(body.fmt, code);
          end
          check(found, $sformatf(
                "%s %0d block %0d: no element in the top binade, scale %h",
                axis == 0 ? "row" : "column",
                line,
                block,
                scale
                ));
        end
      end
    end
  endfunction

  task automatic run(qnt_case c);
    job_tag_t tag;
    real rate;
    qnt_case jobs[$];

    name = $sformatf("case %0d", c.index);
    load(c);
    tag = job_tag_t'($urandom);
    issue(c, tag);
    await_done(tag, c.status);
    check(!qnt_rd_spm_req_valid && !qnt_row_wr_spm_req_valid && !qnt_col_wr_spm_req_valid,
          "a request is pending at completion");
    check(read_queue.size() == 0 && row_queue.size() == 0 && col_queue.size() == 0,
          "a request waits in a scratchpad queue at completion");
    #1;
    jobs.push_back(c);
    compare(jobs);
    if (c.status != STATUS_OK || (!c.body.row_en && !c.body.col_en)) begin
      check(reads == 0 && writes == 0, "a job without work made accesses");
    end else begin
      check_top_binade(c);
    end

    // One pass on both axes against two single-axis passes
    if (c.group != 0) begin
      logic [7:0] run_bytes[longint unsigned];
      foreach (written[word]) begin
        for (int byte_index = 0; byte_index < SPM_WORD_BYTES; byte_index++) begin
          if (written[word][byte_index]) begin
            run_bytes[longint'(word) * SPM_WORD_BYTES + longint'(byte_index)] = mem[word][8*byte_index+:8];
          end
        end
      end
      case (c.role)
        ROLE_BOTH: both_bytes = run_bytes;
        ROLE_ROW:  row_bytes = run_bytes;
        default:   col_bytes = run_bytes;
      endcase
      if (c.role == ROLE_COL) begin
        int unsigned matched;
        matched = 0;
        union_bytes = row_bytes;
        foreach (col_bytes[address]) begin
          union_bytes[address] = col_bytes[address];
        end
        check(union_bytes.size() == both_bytes.size(), $sformatf(
              "group %0d: %0d bytes in one pass, %0d in two",
              c.group,
              both_bytes.size(),
              union_bytes.size()
              ));
        foreach (both_bytes[address]) begin
          if (union_bytes.exists(address) && union_bytes[address] === both_bytes[address]) begin
            matched++;
          end
        end
        check(matched == both_bytes.size() && matched > 0, $sformatf(
              "group %0d: %0d of %0d bytes of the one-pass run match",
              c.group,
              matched,
              both_bytes.size()
              ));
        $display("tb_qnt %s: group %0d, one pass equals two passes on %0d bytes", name, c.group,
                 matched);
      end
    end

    // Source pairs per cycle at full grant rate. A tile takes the most cycles of its reads and of
    // either write port, and pruned rows add four metadata words to a tile's 32 blocks.
    if (c.kind == KIND_RATE) begin
      int unsigned tiles;
      int unsigned tile_cycles;
      longint unsigned bound;
      elem_fmt_e format;
      // The coverage build takes name() of an enum variable only, not of a cast
      format = elem_fmt_e'(c.body.fmt);
      tiles = ((c.body.m + 31) / 32) * ((c.body.n + 31) / 32);
      tile_cycles = c.body.src_bf16 ? 32 : 64;
      if (c.body.row_en && c.body.prune && tile_cycles < 36) tile_cycles = 36;
      bound = longint'(tiles) * tile_cycles;
      rate = real'(reads) / real'(last_read - first_read + 1);
      $display(
          "tb_qnt %s: %s source, %s, row %0d col %0d prune %0d: %0d pairs in %0d cycles, %.4f per cycle, %0d cycles a tile",
          name, c.body.src_bf16 ? "BF16" : "FP32", format.name(), c.body.row_en,
          c.body.col_en, c.body.prune, reads, last_read - first_read + 1, rate,
          (last_read - first_read + 1) / tiles);
      check(last_read - first_read + 1 <= bound, $sformatf(
            "source rate %.4f pairs per cycle is below the target of %.4f", rate,
            real'(reads) / real'(bound)));
      // Every head is granted at once here, so the queues' picks must keep all three apart
      $display("tb_qnt %s: bank meetings read-row %0d, read-col %0d, row-col %0d", name,
               read_row_meets, read_col_meets, row_col_meets);
      check(read_row_meets == 0 && read_col_meets == 0 && row_col_meets == 0, $sformatf(
            "ports met on a bank (read-row %0d, read-col %0d, row-col %0d)",
            read_row_meets,
            read_col_meets,
            row_col_meets
            ));
    end
  endtask

  // Reset while a job runs, then the same job again
  task automatic reset_in_traffic(qnt_case c, int unsigned after);
    name = $sformatf("case %0d with reset", c.index);
    load(c);
    issue(c, '0);
    repeat (after) @(posedge clk);
    apply_reset(1 + after % 3);
    run(c);
  endtask

  // Jobs issued back to back while earlier ones still run, completions in order
  task automatic run_batch(qnt_case jobs[$]);
    job_tag_t tags[$];
    name = $sformatf("batch %0d", jobs[0].batch);
    load(jobs[0]);
    foreach (jobs[index]) begin
      foreach (jobs[index].source[word]) begin
        mem[word] = jobs[index].source[word];
      end
      tags.push_back(job_tag_t'(index + $urandom_range(7) * 8));
    end
    fork
      begin
        foreach (jobs[index]) begin
          issue(jobs[index], tags[index]);
        end
      end
      begin
        foreach (jobs[index]) begin
          await_done(tags[index], jobs[index].status);
        end
      end
    join
    #1;
    compare(jobs);
    $display("tb_qnt %s: %0d jobs, %0d pairs in %0d cycles from the first read to the last", name,
             jobs.size(), reads, last_read - first_read + 1);
    $display("tb_qnt %s: bank meetings read-row %0d, read-col %0d, row-col %0d", name,
             read_row_meets, read_col_meets, row_col_meets);
  endtask

  initial begin
    qnt_case cases[$];
    int unsigned problems;
    int unsigned longest;
    int unsigned pruned;

    finished = 1'b0;
    checks = 0;
    errors = 0;
    cycle = 0;
    delay = 0;
    read_delay = 0;
    queue_full_cycles = 0;
    name = "setup";
    cmd_quant_job_valid = 1'b0;
    cmd_quant_job = 'x;
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;

    problems = read_cases(PATH, cases);
    check(problems == 0, $sformatf("%0d problems in %s", problems, PATH));
    repeat (3) @(posedge clk);
    release_reset();

    for (int index = 0; index < cases.size(); index++) begin
      if (cases[index].batch == 0) begin
        run(cases[index]);
      end else begin
        qnt_case jobs[$];
        int unsigned batch;
        batch = cases[index].batch;
        jobs.delete();
        while (index < cases.size() && cases[index].batch == batch) begin
          jobs.push_back(cases[index]);
          index++;
        end
        index--;
        run_batch(jobs);
      end
    end

    // The last dense rate case and the last pruned one with rows, reset at a point drawn from
    // the seed
    longest = 0;
    pruned = 0;
    foreach (cases[index]) begin
      if (cases[index].kind == KIND_RATE && !cases[index].body.prune) longest = index;
      if (cases[index].kind == KIND_RATE && cases[index].body.prune && cases[index].body.row_en) begin
        pruned = index;
      end
    end
    reset_in_traffic(cases[longest], 50 + seed % 400);
    reset_in_traffic(cases[pruned], 50 + seed % 400);

    check(queue_full_cycles > 0, "no request queue was ever full");
    $display(
        "tb_qnt %s build: %0d cases, %0d checks, %0d errors, %0d cycles with a full request queue",
        BUILD.name(), cases.size(), checks, errors, queue_full_cycles);
    finished = 1'b1;
  end

endmodule
