// Accumulator bench for one build: opf and dpe driver, scratchpad and cmd models
module tb_acc_bench
  import tb_acc_pkg::*;
#(
    parameter czn_pkg::czn_build_e BUILD = czn_pkg::CZN_BUILD_SMALL
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        finished,
    output int unsigned checks,
    output int unsigned errors
);

  localparam int unsigned GRID = czn_pkg::build_grid(BUILD);
  localparam int unsigned WORDS = czn_pkg::build_wide_port_words(BUILD);
  localparam int unsigned WORD_BYTES = czn_pkg::SPM_WORD_BYTES;
  localparam int unsigned ADDR_MASK = (1 << czn_pkg::SPM_ADDR_W) - 1;
  localparam string NAME = (BUILD == czn_pkg::CZN_BUILD_LARGE) ? "large" : "small";
  // Cycles from a tile's last result to its credit, besides one per write request:
  // normalize 2, loop 3, buffer 1, sequencer 1, row read 1, request register 1
  localparam int unsigned TURNAROUND_LATENCY = 9;

  czn_pkg::dpe_result_t [                  GRID-1:0][GRID-1:0][1:0] dpe_acc_result;
  logic                                                             opf_acc_tile_valid;
  logic                                                             acc_opf_tile_ready;
  czn_pkg::acc_tile_t                                               opf_acc_tile;
  logic                 [czn_pkg::TILE_COLS_MAX-1:0][    31:0]      opf_acc_tile_bias;
  logic                                                             acc_opf_credit;
  logic                                                             acc_wr_spm_req_valid;
  logic                                                             spm_acc_wr_req_ready;
  logic                                                             spm_acc_wr_grant;
  czn_pkg::spm_cmd_t                                                acc_wr_spm_req;
  logic                 [                 WORDS-1:0]                acc_wr_spm_req_word_en;
  czn_pkg::spm_word_t   [                 WORDS-1:0]                acc_wr_spm_req_wdata;
  czn_pkg::spm_mask_t   [                 WORDS-1:0]                acc_wr_spm_req_wmask;
  logic                                                             acc_cmd_done_valid;
  logic                                                             cmd_acc_done_ready;
  czn_pkg::job_done_t                                               acc_cmd_done;
  logic                                                             acc_busy;

  czn_acc #(
      .BUILD(BUILD)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .dpe_acc_result        (dpe_acc_result),
      .opf_acc_tile_valid    (opf_acc_tile_valid),
      .acc_opf_tile_ready    (acc_opf_tile_ready),
      .opf_acc_tile          (opf_acc_tile),
      .opf_acc_tile_bias     (opf_acc_tile_bias),
      .acc_opf_credit        (acc_opf_credit),
      .acc_wr_spm_req_valid  (acc_wr_spm_req_valid),
      .spm_acc_wr_req_ready  (spm_acc_wr_req_ready),
      .spm_acc_wr_grant      (spm_acc_wr_grant),
      .acc_wr_spm_req        (acc_wr_spm_req),
      .acc_wr_spm_req_word_en(acc_wr_spm_req_word_en),
      .acc_wr_spm_req_wdata  (acc_wr_spm_req_wdata),
      .acc_wr_spm_req_wmask  (acc_wr_spm_req_wmask),
      .acc_cmd_done_valid    (acc_cmd_done_valid),
      .cmd_acc_done_ready    (cmd_acc_done_ready),
      .acc_cmd_done          (acc_cmd_done),
      .acc_busy              (acc_busy)
  );

  // Cases and the expected scratchpad image
  acc_case                 cases               [ $];
  int unsigned             seed;
  bit                      loaded;
  logic              [7:0] expected_byte       [int unsigned];
  int unsigned             byte_owner          [int unsigned];
  bit                      byte_written        [int unsigned];
  int unsigned             bytes_left          [];
  int unsigned             oldest_open;
  int unsigned             job_end             [ $];
  czn_pkg::job_tag_t       job_tag_expected    [ $];
  int unsigned             dones_seen;
  bit                      done_due;

  // Flow state shared by the processes
  int unsigned             tiles_accepted;
  int                      credits;
  int unsigned             credit_stall_cycles;
  int unsigned             grant_percent;
  int unsigned             done_percent;
  acc_random               spm_random;
  acc_random               cmd_random;

  // Write-back turnaround of the fast tiles
  int unsigned             bench_cycle;
  int unsigned             credits_returned;
  int unsigned             last_beat_cycle     [];
  int unsigned             credit_cycle        [];

  task automatic fail(string message);
    errors++;
    $error("tb_acc %s: %s", NAME, message);
  endtask

  task automatic check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endtask

  // Load
  initial begin
    string directory;
    string path;
    int unsigned problems;

    finished = 1'b0;
    checks = 0;
    errors = 0;
    loaded = 1'b0;
    dones_seen = 0;
    done_due = 1'b0;
    oldest_open = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("acc_cases=%s", directory)) directory = "dv/tests/cases/acc";
    path = {directory, "/acc_", NAME, ".hex"};
    problems = read_cases(path, GRID, cases);
    if (problems != 0) $fatal(1, "tb_acc %s: %0d problems reading %s", NAME, problems, path);

    bytes_left = new[cases.size()];
    last_beat_cycle = new[cases.size()];
    credit_cycle = new[cases.size()];
    foreach (cases[tile]) begin
      automatic acc_case current = cases[tile];
      automatic int unsigned esize = current.desc.out_bf16 ? 2 : 4;

      // Every engine pipe has a result in every slot of every block
      foreach (current.results[position]) begin
        automatic bit pipe_one = (position % 2) == 1;
        if (current.results[position].valid != (!pipe_one || current.desc.dual
            || current.desc.sparse)) begin
          $fatal(1, "tb_acc %s: tile %0d has no result at %0d", NAME, tile, position);
        end
      end
      if (current.expected_value.size() != current.desc.rows * current.desc.cols) begin
        $fatal(1, "tb_acc %s: tile %0d has %0d expected outputs", NAME, tile,
               current.expected_value.size());
      end

      bytes_left[tile] = 0;
      foreach (current.expected_value[output_index]) begin
        automatic int unsigned row = current.expected_row[output_index];
        automatic int unsigned column = current.expected_col[output_index];
        int unsigned element;
        element = int'(current.desc.c_addr) + row * int'(current.desc.c_stride) + column * esize;
        for (int unsigned byte_index = 0; byte_index < esize; byte_index++) begin
          automatic int unsigned address = (element + byte_index) & ADDR_MASK;
          if (expected_byte.exists(address)) begin
            $fatal(1, "tb_acc %s: tiles overlap at byte %0h", NAME, address);
          end
          expected_byte[address] = current.expected_value[output_index][8*byte_index+:8];
          byte_owner[address] = tile;
          bytes_left[tile]++;
        end
      end
      if (current.desc.job_last) begin
        job_end.push_back(tile);
        job_tag_expected.push_back(current.desc.job_tag);
      end
    end
    $display("tb_acc %s: %0d tiles, %0d bytes, %0d jobs from %s", NAME, cases.size(),
             expected_byte.num(), job_end.size(), path);
    loaded = 1'b1;
  end

  // Inputs change and outputs are sampled at the falling edge, so the bench
  // never races the design's flops in any simulator. Nothing is sampled
  // before the first reset has been released, and a release counts only after
  // rst_n has been seen low, because from a random start the first drive of
  // rst_n can itself be a rising edge at time 0.
  bit reset_done;

  initial begin
    reset_done = 1'b0;
    @(negedge rst_n);
    @(posedge rst_n);
    reset_done = 1'b1;
  end

  initial begin
    bench_cycle = 0;
    forever begin
      @(posedge clk);
      bench_cycle++;
    end
  end

  // Tile FIFO, as opf pushes it
  initial begin
    acc_random random;
    opf_acc_tile_valid = 1'b0;
    opf_acc_tile = '0;
    opf_acc_tile_bias = '0;
    tiles_accepted = 0;
    wait (loaded);
    random = new(seed * 3 + 1);
    @(negedge clk iff reset_done);
    foreach (cases[tile]) begin
      repeat (random.below(4)) @(negedge clk);
      opf_acc_tile_valid = 1'b1;
      opf_acc_tile = cases[tile].desc;
      opf_acc_tile_bias = cases[tile].bias;
      // Words past the tile's own columns carry noise, which must not reach any result
      for (
          int column = cases[tile].desc.sparse ? 4 * GRID : 2 * GRID;
          column < czn_pkg::TILE_COLS_MAX;
          column++
      ) begin
        opf_acc_tile_bias[column] = random.next();
      end
      while (!acc_opf_tile_ready) @(negedge clk);
      @(posedge clk);
      tiles_accepted++;
      @(negedge clk);
      opf_acc_tile_valid = 1'b0;
      opf_acc_tile = czn_pkg::acc_tile_t'({random.next(), random.next(), random.next()});
    end
  end

  // Block results, as the grid delivers them, a tile starting only on a credit
  task automatic drive_cycle(input czn_pkg::dpe_result_t [GRID-1:0][GRID-1:0][1:0] value);
    @(negedge clk);
    dpe_acc_result = value;
  endtask

  function automatic czn_pkg::dpe_result_t [GRID-1:0][GRID-1:0][1:0] idle_beat(acc_random random);
    czn_pkg::dpe_result_t [GRID-1:0][GRID-1:0][1:0] beat;
    for (int row = 0; row < GRID; row++) begin
      for (int column = 0; column < GRID; column++) begin
        for (int pipe = 0; pipe < 2; pipe++) begin
          beat[row][column][pipe] = czn_pkg::dpe_result_t'({
            random.next(), random.next(), random.next()
          });
          beat[row][column][pipe].valid = 1'b0;
        end
      end
    end
    return beat;
  endfunction

  initial begin
    acc_random   random;
    int unsigned bubble_percent;
    for (int row = 0; row < GRID; row++) begin
      for (int column = 0; column < GRID; column++) begin
        dpe_acc_result[row][column] = '0;
      end
    end
    credits = 2;
    credit_stall_cycles = 0;
    grant_percent = 80;
    done_percent = 70;
    wait (loaded);
    random = new(seed * 5 + 2);
    @(posedge clk iff reset_done);
    foreach (cases[tile]) begin
      automatic acc_case current = cases[tile];

      // Wait for the descriptor and a credit, and a fast tile for both credits
      while (tiles_accepted <= tile || credits == 0 || (current.fast && credits != 2)) begin
        if (credits == 0 && current.slow) credit_stall_cycles++;
        drive_cycle(idle_beat(random));
      end
      credits--;
      grant_percent  = current.slow ? 8 : 30 + random.below(71);
      done_percent   = random.chance(50) ? 5 : 50 + random.below(51);
      bubble_percent = random.chance(50) ? 0 : random.below(40);
      if (current.fast) begin
        grant_percent  = 100;
        done_percent   = 100;
        bubble_percent = 0;
      end

      // Slots 0 to 3 of every block, one slot every four cycles for MXINT8 pairs
      for (int unsigned block = 0; block < current.blocks; block++) begin
        for (int unsigned slot = 0; slot < 4; slot++) begin
          czn_pkg::dpe_result_t [GRID-1:0][GRID-1:0][1:0] beat;
          if (random.chance(bubble_percent)) begin
            repeat (1 + random.below(3)) drive_cycle(idle_beat(random));
          end
          beat = idle_beat(random);
          for (int unsigned row = 0; row < GRID; row++) begin
            for (int unsigned column = 0; column < GRID; column++) begin
              for (int unsigned pipe = 0; pipe < 2; pipe++) begin
                czn_pkg::dpe_result_t result;
                result = current.results[current.index(block, slot, row, column, pipe)];
                if (result.valid) begin
                  result.tile = czn_pkg::TILE_TAG_W'(tile % 2);
                  beat[row][column][pipe] = result;
                end
              end
            end
          end
          drive_cycle(beat);
          if (block == current.blocks - 1 && slot == 3) last_beat_cycle[tile] = bench_cycle;
          if (current.int8) repeat (3) drive_cycle(idle_beat(random));
        end
      end
    end
    forever drive_cycle(idle_beat(random));
  end

  always @(negedge clk) begin
    if (reset_done && rst_n && acc_opf_credit) begin
      // Buffers are freed in tile order
      if (credits_returned < cases.size()) credit_cycle[credits_returned] = bench_cycle;
      credits_returned++;
      credits++;
      check(credits <= 2, $sformatf("credit count %0d above 2", credits));
    end
  end

  // Scratchpad write port: a two-entry request queue with a registered ready, a random wait
  // at its head, the grant pulse in the cycle after the grant. Every written byte is checked
  // at its grant.
  typedef struct {
    czn_pkg::spm_cmd_t              cmd;
    logic [WORDS-1:0]               word_en;
    czn_pkg::spm_word_t [WORDS-1:0] wdata;
    czn_pkg::spm_mask_t [WORDS-1:0] wmask;
  } write_t;

  localparam int unsigned QUEUE_DEPTH = 2;

  write_t      write_queue       [$];
  bit          granted_last;
  int unsigned done_due_cycles;
  int unsigned queue_full_cycles;

  task automatic record_write(write_t write);
    for (int unsigned word = 0; word < WORDS; word++) begin
      for (int unsigned byte_index = 0; byte_index < WORD_BYTES; byte_index++) begin
        int unsigned address;
        if (!write.word_en[word] || !write.wmask[word][byte_index]) continue;
        address = ((int'(write.cmd.addr) + word) * WORD_BYTES + byte_index) & ADDR_MASK;
        checks++;
        if (!expected_byte.exists(address)) begin
          fail($sformatf("byte %0h written outside every tile", address));
          continue;
        end
        if (byte_owner[address] != oldest_open && byte_owner[address] != oldest_open + 1) begin
          fail($sformatf(
               "byte %0h of tile %0d written while tile %0d is open",
               address,
               byte_owner[address],
               oldest_open
               ));
        end
        if (byte_written.exists(address)) begin
          fail($sformatf("byte %0h written twice", address));
          continue;
        end
        if (write.wdata[word][8*byte_index+:8] !== expected_byte[address]) begin
          fail($sformatf(
               "byte %0h of tile %0d is %02h, expected %02h",
               address,
               byte_owner[address],
               write.wdata[word][8*byte_index+:8],
               expected_byte[address]
               ));
        end
        byte_written[address] = 1'b1;
        bytes_left[byte_owner[address]]--;
        if (bytes_left[byte_owner[address]] == 0 && cases[byte_owner[address]].desc.job_last) begin
          done_due = 1'b1;
        end
      end
    end
    while (oldest_open < cases.size() && bytes_left[oldest_open] == 0) oldest_open++;
  endtask

  initial begin
    spm_acc_wr_req_ready = 1'b0;
    spm_acc_wr_grant     = 1'b0;
    cmd_acc_done_ready   = 1'b0;
    granted_last         = 1'b0;
    done_due_cycles      = 0;
    queue_full_cycles    = 0;
    wait (loaded);
    spm_random = new(seed * 7 + 3);
    cmd_random = new(seed * 11 + 4);
  end

  // Each falling edge sets the queue's outputs for this cycle from its state at the cycle's
  // start, then records the grant and the push that the coming edge makes.
  always @(negedge clk) begin
    if (!rst_n) begin
      write_queue.delete();
      granted_last = 1'b0;
      spm_acc_wr_req_ready = 1'b0;
      spm_acc_wr_grant = 1'b0;
    end else if (loaded && reset_done) begin
      spm_acc_wr_grant = granted_last;
      spm_acc_wr_req_ready = (write_queue.size() < QUEUE_DEPTH);
      cmd_acc_done_ready = cmd_random.chance(done_percent);
      if (!spm_acc_wr_req_ready) queue_full_cycles++;

      // The done follows the grant pulse of the job's last write by one cycle
      if (done_due_cycles != 0) begin
        done_due_cycles--;
        if (done_due_cycles == 0) begin
          check(acc_cmd_done_valid, "no done in the cycle after the job's last grant pulse");
        end else begin
          check(!acc_cmd_done_valid, "done before the grant pulse of the job's last write");
        end
      end

      // Only a request that was queued at the cycle's start can be granted
      granted_last = 1'b0;
      if (write_queue.size() != 0 && spm_random.chance(grant_percent)) begin
        done_due = 1'b0;
        record_write(write_queue.pop_front());
        granted_last = 1'b1;
        if (done_due) done_due_cycles = 2;
      end

      if (acc_wr_spm_req_valid && spm_acc_wr_req_ready) begin
        write_t write;
        write.cmd = acc_wr_spm_req;
        write.word_en = acc_wr_spm_req_word_en;
        write.wdata = acc_wr_spm_req_wdata;
        write.wmask = acc_wr_spm_req_wmask;
        write_queue.push_back(write);
      end
      if (acc_cmd_done_valid && cmd_acc_done_ready) begin
        if (dones_seen >= job_end.size()) begin
          fail("done with no job left");
        end else begin
          check(acc_cmd_done.tag == job_tag_expected[dones_seen], $sformatf(
                "done for job %0d, expected %0d", acc_cmd_done.tag, job_tag_expected[dones_seen]));
          check(acc_cmd_done.status == czn_pkg::STATUS_OK, "done status not OK");
          check(oldest_open > job_end[dones_seen], $sformatf(
                "done for job %0d before its writes", acc_cmd_done.tag));
          dones_seen++;
        end
      end
    end
  end

  // Requests of a tile, counted from its descriptor, and its turnaround against them
  task automatic check_turnaround(int unsigned tile);
    automatic czn_pkg::acc_tile_t desc = cases[tile].desc;
    automatic int unsigned group_bytes = WORDS * WORD_BYTES;
    automatic int unsigned row_bytes = desc.cols * (desc.out_bf16 ? 2 : 4);
    automatic int unsigned requests = 0;
    automatic int unsigned turnaround = credit_cycle[tile] - last_beat_cycle[tile];
    for (int unsigned row = 0; row < desc.rows; row++) begin
      automatic int unsigned start = int'(desc.c_addr) + row * int'(desc.c_stride);
      requests += (start + row_bytes - 1) / group_bytes - start / group_bytes + 1;
    end
    $display(
        "tb_acc %s: %0s tile %0d x %0d, %0s, %0d write requests, %0d cycles from its last result to its credit",
        NAME, desc.sparse ? "sparse" : "dense", desc.rows, desc.cols,
        desc.out_bf16 ? "BF16" : "FP32", requests, turnaround);
    check(credits_returned > tile && turnaround <= requests + TURNAROUND_LATENCY, $sformatf(
          "tile %0d took %0d cycles from its last result to its credit, over %0d + %0d",
          tile,
          turnaround,
          requests,
          TURNAROUND_LATENCY
          ));
  endtask

  // End of run
  initial begin
    wait (loaded);
    wait (dones_seen == job_end.size() && oldest_open == cases.size());
    repeat (20) @(posedge clk);
    check(!acc_busy, "busy after the last job");
    check(credits == 2, $sformatf("%0d credits after the last job", credits));
    check(!acc_wr_spm_req_valid && !acc_cmd_done_valid, "requests after the last job");
    foreach (expected_byte[address]) begin
      check(byte_written.exists(address), $sformatf("byte %0h never written", address));
    end
    check(write_queue.size() == 0 && !spm_acc_wr_grant, "writes left in the request queue");
    check(credit_stall_cycles > 0, "one-block tiles never waited for a credit");
    foreach (cases[tile]) begin
      if (cases[tile].fast) check_turnaround(tile);
    end
    check(queue_full_cycles > 0, "the request queue was never full");
    $display(
        "tb_acc %s: %0d checks, %0d errors, %0d cycles of one-block tiles waiting for a credit, %0d with the request queue full",
        NAME, checks, errors, credit_stall_cycles, queue_full_cycles);
    finished = 1'b1;
  end

endmodule
