// Function and reduction unit bench: plays the records of dv/vpu_func/vectors.hex
module tb_vpu_func;
  import czn_vpu_pkg::*;

  localparam int unsigned MAX_WORDS = 1 << 16;
  localparam int unsigned HEADER_WORDS = 2;
  localparam int unsigned RECORD_WORDS = HEADER_WORDS + 2 * LANES;
  localparam int unsigned CYCLE_LIMIT = 200_000;
  localparam int unsigned STREAM = 64;
  localparam int unsigned FUNC_INTERVAL = 4;
  localparam int unsigned REDUCE_INTERVAL = 8;

  // Phases in file order
  localparam int unsigned PHASE_SPECIAL = 0;
  localparam int unsigned PHASE_RANDOM = 1;
  localparam int unsigned PHASE_REDUCE = 2;
  localparam int unsigned PHASE_STREAM_EXP2 = 3;
  localparam int unsigned PHASE_STREAM_RCP = 4;
  localparam int unsigned PHASE_STREAM_RSQRT = 5;
  localparam int unsigned PHASE_STREAM_REDUCE = 6;
  localparam int unsigned PHASE_RESET = 7;
  localparam int unsigned PHASE_REDUCE_GAPS = 8;
  localparam int unsigned PHASES = 9;

  typedef struct {
    int unsigned record;
    longint unsigned issue_cycle;
  } pending_t;

  logic clk;
  logic rst_n;
  int unsigned seed;
  int unsigned checks;
  int unsigned errors;
  longint unsigned cycle;

  logic [31:0] vectors[MAX_WORDS];
  int unsigned phase_first[PHASES];
  int unsigned phase_count[PHASES];

  logic issue_func_valid;
  logic func_issue_ready;
  func_op_e issue_func_op;
  reg_idx_t issue_func_rd;
  lanes_t issue_func_data;
  logic func_write_valid;
  reg_idx_t func_write_rd;
  lanes_t func_write_data;
  logic func_busy;

  logic issue_reduce_valid;
  logic reduce_issue_ready;
  reduce_op_e issue_reduce_op;
  reg_idx_t issue_reduce_rd;
  lanes_t issue_reduce_data;
  logic [31:0] issue_reduce_count;
  logic reduce_write_valid;
  reg_idx_t reduce_write_rd;
  lanes_t reduce_write_data;
  logic reduce_busy;

  czn_vpu_func u_func (
      .clk             (clk),
      .rst_n           (rst_n),
      .issue_func_valid(issue_func_valid),
      .func_issue_ready(func_issue_ready),
      .issue_func_op   (issue_func_op),
      .issue_func_rd   (issue_func_rd),
      .issue_func_data (issue_func_data),
      .func_write_valid(func_write_valid),
      .func_write_rd   (func_write_rd),
      .func_write_data (func_write_data),
      .func_busy       (func_busy)
  );

  czn_vpu_reduce u_reduce (
      .clk               (clk),
      .rst_n             (rst_n),
      .issue_reduce_valid(issue_reduce_valid),
      .reduce_issue_ready(reduce_issue_ready),
      .issue_reduce_op   (issue_reduce_op),
      .issue_reduce_rd   (issue_reduce_rd),
      .issue_reduce_data (issue_reduce_data),
      .issue_reduce_count(issue_reduce_count),
      .reduce_write_valid(reduce_write_valid),
      .reduce_write_rd   (reduce_write_rd),
      .reduce_write_data (reduce_write_data),
      .reduce_busy       (reduce_busy)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      $display("ERROR cycle limit of %0d reached", CYCLE_LIMIT);
      $display("FAIL vpu_func seed=%0d checks=%0d", seed, checks);
      $finish;
    end
  end

  // Record fields
  function automatic int unsigned base_of(int unsigned record);
    return 1 + PHASES + record * RECORD_WORDS;
  endfunction

  function automatic logic [3:0] op_of(int unsigned record);
    return vectors[base_of(record)][7:4];
  endfunction

  function automatic reg_idx_t rd_of(int unsigned record);
    return vectors[base_of(record)][3:0];
  endfunction

  function automatic lanes_t lanes_of(int unsigned record, int unsigned offset);
    lanes_t lanes;
    for (int lane = 0; lane < LANES; lane++) begin
      lanes[lane] = vectors[base_of(record)+offset+lane];
    end
    return lanes;
  endfunction

  function automatic lanes_t noise();
    lanes_t lanes;
    for (int lane = 0; lane < LANES; lane++) begin
      lanes[lane] = $urandom;
    end
    return lanes;
  endfunction

  // Scoreboards and write monitors
  pending_t func_expected[$];
  pending_t reduce_expected[$];
  longint unsigned func_write_cycles[$];
  longint unsigned reduce_write_cycles[$];
  longint unsigned func_latency;
  longint unsigned reduce_latency;

  task automatic compare(string unit, int unsigned record, reg_idx_t rd, lanes_t data);
    lanes_t expected;
    lanes_t operand;
    expected = lanes_of(record, HEADER_WORDS + LANES);
    operand  = lanes_of(record, HEADER_WORDS);
    checks++;
    if (rd != rd_of(record)) begin
      errors++;
      $display("ERROR %s record %0d: rd %0d, expected %0d", unit, record, rd, rd_of(record));
    end
    for (int lane = 0; lane < LANES; lane++) begin
      checks++;
      if (data[lane] !== expected[lane]) begin
        errors++;
        $display("ERROR %s record %0d op %0d lane %0d: input %08h result %08h, expected %08h",
                 unit, record, op_of(record), lane, operand[lane], data[lane], expected[lane]);
      end
    end
  endtask

  always @(posedge clk) begin
    pending_t pending;
    if (rst_n && func_write_valid) begin
      if (func_expected.size() == 0) begin
        errors++;
        $display("ERROR function unit wrote v%0d with nothing in flight", func_write_rd);
      end else begin
        pending = func_expected.pop_front();
        func_latency = cycle - pending.issue_cycle;
        func_write_cycles.push_back(cycle);
        compare("func", pending.record, func_write_rd, func_write_data);
      end
    end
    if (rst_n && reduce_write_valid) begin
      if (reduce_expected.size() == 0) begin
        errors++;
        $display("ERROR reduction unit wrote v%0d with nothing in flight", reduce_write_rd);
      end else begin
        pending = reduce_expected.pop_front();
        reduce_latency = cycle - pending.issue_cycle;
        reduce_write_cycles.push_back(cycle);
        compare("reduce", pending.record, reduce_write_rd, reduce_write_data);
      end
    end
  end

  // Drivers. Inputs change on the falling edge, and the operand lines carry noise whenever
  // no instruction is offered, because the units may load them while they are ready.
  task automatic idle_func();
    issue_func_valid = 1'b0;
    issue_func_op = func_op_e'($urandom_range(2, 0));
    issue_func_rd = reg_idx_t'($urandom);
    issue_func_data = noise();
  endtask

  task automatic idle_reduce();
    issue_reduce_valid = 1'b0;
    issue_reduce_op = reduce_op_e'($urandom_range(1, 0));
    issue_reduce_rd = reg_idx_t'($urandom);
    issue_reduce_data = noise();
    issue_reduce_count = $urandom;
  endtask

  task automatic play_func(int unsigned first, int unsigned count, int unsigned max_gap);
    for (int unsigned record = first; record < first + count; record++) begin
      repeat ($urandom_range(max_gap, 0)) @(negedge clk);
      while (!func_issue_ready) @(negedge clk);
      issue_func_valid = 1'b1;
      issue_func_op = func_op_e'(op_of(record));
      issue_func_rd = rd_of(record);
      issue_func_data = lanes_of(record, HEADER_WORDS);
      func_expected.push_back('{record: record, issue_cycle: cycle});
      @(negedge clk);
      idle_func();
    end
  endtask

  task automatic play_reduce(int unsigned first, int unsigned count, int unsigned max_gap);
    for (int unsigned record = first; record < first + count; record++) begin
      repeat ($urandom_range(max_gap, 0)) @(negedge clk);
      while (!reduce_issue_ready) @(negedge clk);
      issue_reduce_valid = 1'b1;
      issue_reduce_op = reduce_op_e'(op_of(record));
      issue_reduce_rd = rd_of(record);
      issue_reduce_data = lanes_of(record, HEADER_WORDS);
      issue_reduce_count = vectors[base_of(record)+1];
      reduce_expected.push_back('{record: record, issue_cycle: cycle});
      @(negedge clk);
      idle_reduce();
    end
  endtask

  task automatic drain();
    int unsigned waited;
    waited = 0;
    while ((func_expected.size() != 0) || (reduce_expected.size() != 0) || func_busy ||
           reduce_busy) begin
      @(negedge clk);
      waited++;
      if (waited > 1000) begin
        errors++;
        $display("ERROR units did not drain: %0d function and %0d reductions outstanding",
                 func_expected.size(), reduce_expected.size());
        func_expected.delete();
        reduce_expected.delete();
        break;
      end
    end
  endtask

  // Rate between the first and the last write of a stream
  task automatic check_rate(string name, longint unsigned write_cycles[$], int unsigned results,
                            int unsigned interval);
    longint unsigned span;
    real rate;
    checks++;
    if (write_cycles.size() != STREAM) begin
      errors++;
      $display("ERROR %s stream: %0d writes, expected %0d", name, write_cycles.size(), STREAM);
      return;
    end
    span = write_cycles[STREAM-1] - write_cycles[0];
    rate = real'(results * (STREAM - 1)) / real'(span);
    $display("RATE %s: %0d writes over %0d cycles between first and last, %0.3f per cycle", name,
             STREAM, span, rate);
    if (span > longint'(interval * (STREAM - 1))) begin
      errors++;
      $display("ERROR %s stream took %0d cycles between first and last write, at most %0d", name,
               span, interval * (STREAM - 1));
    end
  endtask

  task automatic func_stream(string name, int unsigned phase);
    func_write_cycles.delete();
    play_func(phase_first[phase], phase_count[phase], 0);
    drain();
    check_rate(name, func_write_cycles, LANES, FUNC_INTERVAL);
    $display("LATENCY %s: %0d cycles from issue to write", name, func_latency);
  endtask

  // Pairs of reductions, the second offered 1, 2, 3 and more cycles after the first is taken.
  // The unit takes it at gap 8 or later but never at 9 or 10, which it holds to 11.
  task automatic reduce_gaps(int unsigned phase);
    longint unsigned first_cycle;
    int unsigned gap;
    int unsigned expected_gap;
    for (int unsigned pair = 0; pair < phase_count[phase] / 2; pair++) begin
      gap = pair + 1;
      play_reduce(phase_first[phase] + 2 * pair, 1, 0);
      first_cycle = reduce_expected[$].issue_cycle;
      repeat (gap - 1) @(negedge clk);
      play_reduce(phase_first[phase] + 2 * pair + 1, 1, 0);

      if (gap < REDUCE_INTERVAL) begin
        expected_gap = REDUCE_INTERVAL;
      end else if ((gap == REDUCE_INTERVAL + 1) || (gap == REDUCE_INTERVAL + 2)) begin
        expected_gap = REDUCE_INTERVAL + 3;
      end else begin
        expected_gap = gap;
      end
      checks++;
      if (reduce_expected[$].issue_cycle - first_cycle != expected_gap) begin
        errors++;
        $display("ERROR reduction offered at gap %0d taken at gap %0d, expected %0d", gap,
                 reduce_expected[$].issue_cycle - first_cycle, expected_gap);
      end
      drain();
    end
  endtask

  // Coefficient table against the reference model's table
  localparam int unsigned TABLE_ROWS = 1 << czn_vpu_func_pkg::TABLE_ADDR_W;

  logic [95:0] model_table[TABLE_ROWS];
  czn_vpu_func_pkg::func_table_addr_t table_addr;
  czn_vpu_func_pkg::func_coeff_t table_coeff;

  czn_vpu_func_table u_table (
      .table_addr (table_addr),
      .table_coeff(table_coeff)
  );

  task automatic check_table();
    $readmemh("dv/vpu_func/table.hex", model_table);
    for (int unsigned row = 0; row < TABLE_ROWS; row++) begin
      table_addr = czn_vpu_func_pkg::func_table_addr_t'(row);
      #1;
      checks++;
      if ($isunknown(
              model_table[row]
          ) || (table_coeff.c0 != $bits(
              table_coeff.c0
          )'(model_table[row][95:64])) || (table_coeff.c1 != $bits(
              table_coeff.c1
          )'(model_table[row][63:32])) || (table_coeff.c2 != $bits(
              table_coeff.c2
          )'(model_table[row][31:0]))) begin
        errors++;
        $display("ERROR table row %0d: %h, model %h", row, table_coeff, model_table[row]);
      end
    end
  endtask

  initial begin
    string path;
    int unsigned total;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("vectors=%s", path)) path = "dv/vpu_func/vectors.hex";
    void'($urandom(seed));
    checks = 0;
    errors = 0;
    cycle  = 0;
    $readmemh(path, vectors);
    if ($isunknown(vectors[0]) || (vectors[0] != PHASES)) begin
      $display("ERROR cannot read %0d phases from %s", PHASES, path);
      $display("FAIL vpu_func seed=%0d checks=0", seed);
      $finish;
    end
    total = 0;
    for (int phase = 0; phase < PHASES; phase++) begin
      phase_first[phase] = total;
      phase_count[phase] = vectors[1+phase];
      total += phase_count[phase];
    end

    rst_n = 1'b0;
    idle_func();
    idle_reduce();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    check_table();

    // Special values, then random instructions with gaps, both units at once
    play_func(phase_first[PHASE_SPECIAL], phase_count[PHASE_SPECIAL], 2);
    fork
      play_func(phase_first[PHASE_RANDOM], phase_count[PHASE_RANDOM], 3);
      play_reduce(phase_first[PHASE_REDUCE], phase_count[PHASE_REDUCE], 6);
    join
    drain();

    // Streams of independent instructions
    func_stream("VEXP2", PHASE_STREAM_EXP2);
    func_stream("VRCP", PHASE_STREAM_RCP);
    func_stream("VRSQRT", PHASE_STREAM_RSQRT);
    reduce_write_cycles.delete();
    play_reduce(phase_first[PHASE_STREAM_REDUCE], phase_count[PHASE_STREAM_REDUCE], 0);
    drain();
    check_rate("VRSUM/VRMAX", reduce_write_cycles, 1, REDUCE_INTERVAL);
    $display("LATENCY VRSUM/VRMAX: %0d cycles from issue to write", reduce_latency);

    // Two reductions at every gap up to the length of the schedule
    reduce_gaps(PHASE_REDUCE_GAPS);

    // Reset with both units busy, then one instruction each in the first cycle after it
    fork
      play_func(phase_first[PHASE_RESET], 4, 0);
      play_reduce(phase_first[PHASE_RESET] + 4, 3, 0);
      begin
        repeat (9 + $urandom_range(12, 0)) @(posedge clk);
        #2;
        rst_n = 1'b0;
      end
    join_any
    wait (!rst_n);
    disable fork;
    func_expected.delete();
    reduce_expected.delete();
    idle_func();
    idle_reduce();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    checks++;
    if (!func_issue_ready || !reduce_issue_ready || func_busy || reduce_busy) begin
      errors++;
      $display("ERROR units not idle and ready after reset");
    end
    fork
      play_func(phase_first[PHASE_RESET] + 7, 1, 0);
      play_reduce(phase_first[PHASE_RESET] + 8, 1, 0);
    join
    drain();

    repeat (50) @(negedge clk);
    if (errors == 0) begin
      $display("PASS vpu_func seed=%0d checks=%0d", seed, checks);
    end else begin
      $display("FAIL vpu_func seed=%0d checks=%0d errors=%0d", seed, checks, errors);
    end
    $finish;
  end

endmodule
