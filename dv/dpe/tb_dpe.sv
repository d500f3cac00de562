// Dot-product grids of both builds against reference-model vectors
module tb_dpe;
  import czn_pkg::*;

  localparam int unsigned LATENCY = 4;
  localparam int unsigned VECTOR_GRID = 4;
  localparam int unsigned SMALL_GRID = build_grid(CZN_BUILD_SMALL);
  localparam int unsigned LARGE_GRID = build_grid(CZN_BUILD_LARGE);
  localparam int unsigned MAX_BEATS = 2048;
  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam int unsigned PASSES = 2;
  localparam int unsigned SPARSE_SEED_BASE = 101;
  localparam int unsigned MAX_PRINTED_ERRORS = 500;

  typedef struct packed {
    logic                        nan;
    logic infinite;
    logic                        inf_neg;
    logic signed [DPE_EXP_W-1:0] exp;
    logic signed [DPE_SUM_W-1:0] sum;
  } expect_t;

  typedef struct {
    elem_fmt_e  fmt_a;
    elem_fmt_e  fmt_b;
    logic       dual;
    logic       sparse;
    opnd_bus_t  a_bus[VECTOR_GRID];
    opnd_bus_t  b_bus[VECTOR_GRID];
    opnd_meta_t b_meta[VECTOR_GRID];
    expect_t    result[VECTOR_GRID][VECTOR_GRID][2];
  } beat_t;

  typedef struct packed {
    logic [1:0]            slot;
    logic                  first;
    logic                  last;
    logic [TILE_TAG_W-1:0] tile;
  } tag_t;

  logic                                              clk;
  logic                                              rst_n;
  int unsigned                                       seed;
  int unsigned                                       cycle;
  int unsigned                                       checks;
  int unsigned                                       errors;
  int unsigned                                       results_checked;
  int unsigned                                       int8_bubbles;
  int unsigned                                       resets_in_traffic;
  int unsigned                                       sparse_beats;
  int unsigned                                       sparse_after_dense;
  int unsigned                                       dense_after_sparse;
  int unsigned                                       last_issue_cycle;
  logic                                              last_issue_sparse;

  beat_t                                             beats              [MAX_BEATS];
  int unsigned                                       beat_count;

  // Issue cycle of each outstanding beat, in order
  int unsigned                                       due_cycle          [        $];
  int unsigned                                       due_beat           [        $];
  tag_t                                              due_tag            [        $];

  opnd_bus_t   [SMALL_GRID-1:0]                      small_a_bus;
  opnd_bus_t   [SMALL_GRID-1:0]                      small_b_bus;
  opnd_bus_t   [LARGE_GRID-1:0]                      large_a_bus;
  opnd_bus_t   [LARGE_GRID-1:0]                      large_b_bus;
  opnd_meta_t  [SMALL_GRID-1:0]                      small_b_meta;
  opnd_meta_t  [LARGE_GRID-1:0]                      large_b_meta;
  grid_ctrl_t                                        ctrl;
  dpe_result_t [SMALL_GRID-1:0][SMALL_GRID-1:0][1:0] small_result;
  dpe_result_t [LARGE_GRID-1:0][LARGE_GRID-1:0][1:0] large_result;
  logic                                              small_busy;
  logic                                              large_busy;

  initial clk = 1'b0;
  always #5 clk = !clk;

  czn_dpe_grid #(
      .BUILD(CZN_BUILD_SMALL)
  ) u_small (
      .clk           (clk),
      .rst_n         (rst_n),
      .opf_dpe_a_bus (small_a_bus),
      .opf_dpe_b_bus (small_b_bus),
      .opf_dpe_b_meta(small_b_meta),
      .opf_dpe_ctrl  (ctrl),
      .dpe_acc_result(small_result),
      .dpe_busy      (small_busy)
  );

  czn_dpe_grid #(
      .BUILD(CZN_BUILD_LARGE)
  ) u_large (
      .clk           (clk),
      .rst_n         (rst_n),
      .opf_dpe_a_bus (large_a_bus),
      .opf_dpe_b_bus (large_b_bus),
      .opf_dpe_b_meta(large_b_meta),
      .opf_dpe_ctrl  (ctrl),
      .dpe_acc_result(large_result),
      .dpe_busy      (large_busy)
  );

  // The large grid sees the four vector rows rotated in its upper half, so a row or column
  // wired to the wrong bus gets the wrong block.
  function automatic int unsigned vector_index(int unsigned index);
    return (index + index / VECTOR_GRID) % VECTOR_GRID;
  endfunction

  // A grid that gets a whole mode wrong fails every engine, so only the first errors are printed
  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_PRINTED_ERRORS) begin
      $error("%s", message);
    end else if (errors == MAX_PRINTED_ERRORS + 1) begin
      $display("tb_dpe: further errors are counted but not printed");
    end
  endfunction

  // Vector file
  task automatic read_vectors(string path);
    int                           fd;
    string                        line;
    string                        tag;
    int                           fields;
    int unsigned                  rows;
    int unsigned                  cols;
    int unsigned                  results;
    int unsigned                  metas;
    int unsigned                  line_number;
    int                           fmt_a;
    int                           fmt_b;
    int                           dual;
    int                           sparse;
    logic        [           7:0] scale0;
    logic        [           7:0] scale1;
    logic        [SPM_WORD_W-1:0] data;
    meta_word_t                   meta0;
    meta_word_t                   meta1;
    int                           dual_valid;
    int                           flag        [6];
    logic        [ DPE_EXP_W-1:0] exp0;
    logic        [ DPE_EXP_W-1:0] exp1;
    logic        [ DPE_SUM_W+1:0] sum0;
    logic        [ DPE_SUM_W+1:0] sum1;
    int                           index;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "tb_dpe: cannot open %s", path);
    end
    beat_count = 0;
    line_number = 0;
    rows = VECTOR_GRID;
    cols = VECTOR_GRID;
    results = VECTOR_GRID * VECTOR_GRID;
    metas = 0;
    sparse_beats = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      line_number++;
      if (line.len() < 2 || line[0] == "#") begin
        continue;
      end
      fields = $sscanf(line, "%s", tag);
      if (tag == "beat") begin
        if (rows != VECTOR_GRID || cols != VECTOR_GRID || results != VECTOR_GRID * VECTOR_GRID
            || (beat_count != 0 && beats[beat_count-1].sparse && metas != VECTOR_GRID)) begin
          $fatal(1, "tb_dpe: beat before line %0d is incomplete", line_number);
        end
        if (beat_count == MAX_BEATS) begin
          $fatal(1, "tb_dpe: more than %0d beats", MAX_BEATS);
        end
        // Dense files have no sparse field. Verilator's $sscanf gives -1 rather than the count
        // of converted fields when a line ends early, so the optional field is read apart.
        fields = $sscanf(line, "%s %d %d %d", tag, fmt_a, fmt_b, dual);
        if ($sscanf(line, "%s %d %d %d %d", tag, fmt_a, fmt_b, dual, sparse) != 5) begin
          sparse = 0;
        end
        if (fields != 4 || (dual != 0 && sparse != 0)) begin
          $fatal(1, "tb_dpe: line %0d: bad beat line", line_number);
        end
        beat_count++;
        beats[beat_count-1].fmt_a  = elem_fmt_e'(fmt_a);
        beats[beat_count-1].fmt_b  = elem_fmt_e'(fmt_b);
        beats[beat_count-1].dual   = dual[0];
        beats[beat_count-1].sparse = sparse[0];
        for (int j = 0; j < VECTOR_GRID; j++) begin
          beats[beat_count-1].b_meta[j] = '0;
        end
        if (sparse != 0) begin
          sparse_beats++;
        end
        rows = 0;
        cols = 0;
        results = 0;
        metas = 0;
      end else if (tag == "a" || tag == "b") begin
        fields = $sscanf(line, "%s %h %h %h", tag, scale1, scale0, data);
        if (fields != 4 || beat_count == 0) begin
          $fatal(1, "tb_dpe: line %0d: bad operand line", line_number);
        end
        if (tag == "a") begin
          if (rows == VECTOR_GRID) $fatal(1, "tb_dpe: line %0d: extra row", line_number);
          beats[beat_count-1].a_bus[rows] = '{data: data, scale1: scale1, scale0: scale0};
          rows++;
        end else begin
          if (cols == VECTOR_GRID) $fatal(1, "tb_dpe: line %0d: extra column", line_number);
          beats[beat_count-1].b_bus[cols] = '{data: data, scale1: scale1, scale0: scale0};
          cols++;
        end
      end else if (tag == "m") begin
        fields = $sscanf(line, "%s %h %h", tag, meta1, meta0);
        if (fields != 3 || beat_count == 0 || !beats[beat_count-1].sparse || metas == VECTOR_GRID) begin
          $fatal(1, "tb_dpe: line %0d: bad metadata line", line_number);
        end
        beats[beat_count-1].b_meta[metas] = '{meta1, meta0};
        metas++;
      end else if (tag == "r") begin
        fields = $sscanf(
            line,
            "%s %d %d %d %d %h %h %d %d %d %h %h",
            tag,
            dual_valid,
            flag[0],
            flag[1],
            flag[2],
            exp0,
            sum0,
            flag[3],
            flag[4],
            flag[5],
            exp1,
            sum1
        );
        if (fields != 12 || beat_count == 0 || results == VECTOR_GRID * VECTOR_GRID) begin
          $fatal(1, "tb_dpe: line %0d: bad result line", line_number);
        end
        index = int'(results);
        beats[beat_count-1].result[index/VECTOR_GRID][index%VECTOR_GRID][0] = '{
            nan: flag[0][0],
            infinite : flag[1][0],
            inf_neg: flag[2][0],
            exp: exp0,
            sum: sum0[DPE_SUM_W-1:0]
        };
        beats[beat_count-1].result[index/VECTOR_GRID][index%VECTOR_GRID][1] = '{
            nan: flag[3][0],
            infinite : flag[4][0],
            inf_neg: flag[5][0],
            exp: exp1,
            sum: sum1[DPE_SUM_W-1:0]
        };
        if (dual_valid != int'(beats[beat_count-1].dual || beats[beat_count-1].sparse)) begin
          $fatal(1, "tb_dpe: line %0d: result disagrees with its beat", line_number);
        end
        results++;
      end else begin
        $fatal(1, "tb_dpe: line %0d: unknown line '%s'", line_number, tag);
      end
    end
    $fclose(fd);
    if (rows != VECTOR_GRID || cols != VECTOR_GRID || results != VECTOR_GRID * VECTOR_GRID
        || (beat_count != 0 && beats[beat_count-1].sparse && metas != VECTOR_GRID)) begin
      $fatal(1, "tb_dpe: last beat is incomplete");
    end
    if (beat_count == 0) begin
      $fatal(1, "tb_dpe: no beats in %s", path);
    end
  endtask

  // Result check
  function automatic void check_result(string grid, int unsigned i, int unsigned j, int pipe,
                                       dpe_result_t got, expect_t want, tag_t tag,
                                       int unsigned beat);
    string kind;
    kind = beats[beat].sparse ? "sparse beat" : "beat";
    checks++;
    if (!got.valid) begin
      fail($sformatf("%s (%0d,%0d) pipe %0d %s %0d: no result", grid, i, j, pipe, kind, beat));
      return;
    end
    if (got.nan !== want.nan || got.infinite !== want.infinite || got.infinite_neg !== want.inf_neg
        || got.exp !== want.exp || got.total !== want.sum || got.slot !== tag.slot
        || got.first !== tag.first || got.last !== tag.last || got.tile !== tag.tile) begin
      fail($sformatf(
           "%s (%0d,%0d) pipe %0d %s %0d %s x %s: got nan %0b inf %0b neg %0b exp %0d sum %0h tag %p, expected nan %0b inf %0b neg %0b exp %0d sum %0h tag %p",
           grid,
           i,
           j,
           pipe,
           kind,
           beat,
           beats[beat].fmt_a.name(),
           beats[beat].fmt_b.name(),
           got.nan,
           got.infinite,
           got.infinite_neg,
           got.exp,
           got.total,
           {
             got.slot, got.first, got.last, got.tile
           },
           want.nan,
           want.infinite,
           want.inf_neg,
           want.exp,
           want.sum,
           tag
           ));
    end
  endfunction

  function automatic void check_idle(string grid, int unsigned i, int unsigned j,
                                     dpe_result_t [1:0] got);
    checks++;
    if (got[0].valid !== 1'b0 || got[1].valid !== 1'b0) begin
      fail($sformatf("%s (%0d,%0d): unexpected result at cycle %0d", grid, i, j, cycle));
    end
  endfunction

  // Monitor: every result appears exactly LATENCY cycles after its issuing bus cycle
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_dpe: watchdog expired after %0d cycles", cycle);
    end
    if (!rst_n) begin
      checks++;
      if (small_result[0][0][0].valid !== 1'b0 || large_result[0][0][0].valid !== 1'b0
          || small_busy !== 1'b0 || large_busy !== 1'b0) begin
        fail("result or busy asserted in reset");
      end
    end else if (due_cycle.size() != 0 && due_cycle[0] + LATENCY + 1 == cycle) begin
      int unsigned beat;
      tag_t tag;
      beat = due_beat.pop_front();
      tag  = due_tag.pop_front();
      void'(due_cycle.pop_front());
      for (int i = 0; i < SMALL_GRID; i++) begin
        for (int j = 0; j < SMALL_GRID; j++) begin
          check_result("small", i, j, 0, small_result[i][j][0], beats[beat].result[i][j][0], tag,
                       beat);
          if (beats[beat].dual || beats[beat].sparse) begin
            check_result("small", i, j, 1, small_result[i][j][1], beats[beat].result[i][j][1], tag,
                         beat);
          end else begin
            checks++;
            if (small_result[i][j][1].valid !== 1'b0) begin
              fail($sformatf("small (%0d,%0d): pipe 1 result of a dense beat", i, j));
            end
          end
        end
      end
      for (int i = 0; i < LARGE_GRID; i++) begin
        for (int j = 0; j < LARGE_GRID; j++) begin
          int unsigned vi;
          int unsigned vj;
          vi = vector_index(i);
          vj = vector_index(j);
          check_result("large", i, j, 0, large_result[i][j][0], beats[beat].result[vi][vj][0], tag,
                       beat);
          if (beats[beat].dual || beats[beat].sparse) begin
            check_result("large", i, j, 1, large_result[i][j][1], beats[beat].result[vi][vj][1],
                         tag, beat);
          end else begin
            checks++;
            if (large_result[i][j][1].valid !== 1'b0) begin
              fail($sformatf("large (%0d,%0d): pipe 1 result of a dense beat", i, j));
            end
          end
        end
      end
      results_checked++;
    end else begin
      for (int i = 0; i < SMALL_GRID; i++) begin
        for (int j = 0; j < SMALL_GRID; j++) begin
          check_idle("small", i, j, small_result[i][j]);
        end
      end
      for (int i = 0; i < LARGE_GRID; i++) begin
        for (int j = 0; j < LARGE_GRID; j++) begin
          check_idle("large", i, j, large_result[i][j]);
        end
      end
    end
  end

  // Driver
  task automatic drive_idle();
    ctrl.valid <= 1'b0;
    ctrl.phase <= 2'(($urandom));
    ctrl.slot  <= 2'($urandom);
    @(posedge clk);
  endtask

  task automatic drive_beat(int unsigned beat, logic [1:0] slot);
    tag_t tag;
    logic int8_pair;
    int unsigned phases;

    tag.slot = slot;
    tag.first = 1'($urandom);
    tag.last = 1'($urandom);
    tag.tile = TILE_TAG_W'($urandom);
    int8_pair = beats[beat].fmt_a == FMT_INT8 || beats[beat].fmt_b == FMT_INT8;
    phases = int8_pair ? 4 : 1;

    for (int i = 0; i < SMALL_GRID; i++) begin
      small_a_bus[i]  <= beats[beat].a_bus[i];
      small_b_bus[i]  <= beats[beat].b_bus[i];
      small_b_meta[i] <= beats[beat].b_meta[i];
    end
    for (int i = 0; i < LARGE_GRID; i++) begin
      large_a_bus[i]  <= beats[beat].a_bus[vector_index(i)];
      large_b_bus[i]  <= beats[beat].b_bus[vector_index(i)];
      large_b_meta[i] <= beats[beat].b_meta[vector_index(i)];
    end

    // Mode changes from one control word to the next
    if (cycle == last_issue_cycle + 1 && last_issue_sparse != beats[beat].sparse) begin
      if (beats[beat].sparse) sparse_after_dense++;
      else dense_after_sparse++;
    end

    for (int phase = 0; phase < phases; phase++) begin
      ctrl.valid  <= 1'b1;
      ctrl.slot   <= tag.slot;
      ctrl.phase  <= 2'(phase);
      ctrl.first  <= tag.first;
      ctrl.last   <= tag.last;
      ctrl.dual   <= beats[beat].dual;
      ctrl.sparse <= beats[beat].sparse;
      ctrl.fmt_a  <= beats[beat].fmt_a;
      ctrl.fmt_b  <= beats[beat].fmt_b;
      ctrl.tile   <= tag.tile;
      if (phase == phases - 1) begin
        due_cycle.push_back(cycle);
        due_beat.push_back(beat);
        due_tag.push_back(tag);
      end
      last_issue_cycle  = cycle;
      last_issue_sparse = beats[beat].sparse;
      @(posedge clk);

      // A bubble between phases leaves the partial sum waiting
      if (phase != phases - 1 && $urandom_range(15) == 0) begin
        int8_bubbles++;
        drive_idle();
      end
    end
  endtask

  // Results due after this edge are abandoned, and the oldest of their beats is returned so
  // that the traffic resumes from it.
  task automatic apply_reset(int unsigned cycles, output int unsigned resume_beat,
                             input int unsigned next_beat);
    resume_beat = next_beat;
    while (due_cycle.size() != 0 && due_cycle[$] + LATENCY + 1 > cycle) begin
      resume_beat = due_beat[$];
      void'(due_cycle.pop_back());
      void'(due_beat.pop_back());
      void'(due_tag.pop_back());
    end
    ctrl.valid <= 1'b0;
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  initial begin
    string path;
    int unsigned reset_beat;
    int unsigned beat;
    int unsigned slot;
    int unsigned issued;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    process::self().srandom(seed);
    // Seeds from SPARSE_SEED_BASE run the sparse vectors, so that a seed list entry selects them
    if (!$value$plusargs("vectors=%s", path)) begin
      path = seed >= SPARSE_SEED_BASE ? "dv/tests/cases/dpe/vectors_sparse.hex"
          : "dv/tests/cases/dpe/vectors.hex";
    end
    cycle = 0;
    checks = 0;
    errors = 0;
    results_checked = 0;
    int8_bubbles = 0;
    resets_in_traffic = 0;
    sparse_after_dense = 0;
    dense_after_sparse = 0;
    last_issue_cycle = 0;
    last_issue_sparse = 1'b0;
    issued = 0;
    read_vectors(path);

    ctrl = '0;
    small_a_bus = '0;
    small_b_bus = '0;
    large_a_bus = '0;
    large_b_bus = '0;
    small_b_meta = '0;
    large_b_meta = '0;

    // The grids start from random state, so reset must arrive as an edge.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Every beat twice, back to back with the slot interleave and random bubbles. One
    // reset lands in the middle of the traffic, and the next block follows it at once.
    reset_beat = $urandom_range(beat_count / 4, beat_count - 1);
    for (int pass = 0; pass < PASSES; pass++) begin
      beat = 0;
      slot = 0;
      while (beat < beat_count) begin
        if (pass == 0 && beat == reset_beat && resets_in_traffic == 0) begin
          apply_reset($urandom_range(1, 3), beat, beat);
          resets_in_traffic++;
        end
        drive_beat(beat, 2'(slot));
        issued++;
        slot = (slot + 1) % 4;
        beat++;
        if ($urandom_range(7) == 0) begin
          repeat ($urandom_range(1, 3)) drive_idle();
        end
      end
    end

    // Drain
    ctrl.valid <= 1'b0;
    repeat (LATENCY + 3) @(posedge clk);

    checks++;
    if (due_cycle.size() != 0) begin
      fail($sformatf("%0d beats never checked", due_cycle.size()));
    end
    checks++;
    if (results_checked < PASSES * beat_count || resets_in_traffic != 1 || int8_bubbles == 0) begin
      fail($sformatf(
           "coverage: %0d results of %0d beats, %0d resets, %0d phase bubbles",
           results_checked,
           beat_count,
           resets_in_traffic,
           int8_bubbles
           ));
    end

    if (sparse_beats != 0) begin
      checks++;
      if (sparse_after_dense == 0 || dense_after_sparse == 0) begin
        fail($sformatf(
             "coverage: %0d sparse blocks straight after dense ones, %0d dense after sparse",
             sparse_after_dense,
             dense_after_sparse
             ));
      end
    end

    $display(
        "tb_dpe: %0d beats (%0d sparse), %0d block results checked per engine, %0d phase bubbles",
        beat_count, sparse_beats, results_checked, int8_bubbles);
    $display("tb_dpe: %0d sparse blocks straight after dense ones, %0d dense after sparse",
             sparse_after_dense, dense_after_sparse);
    if (errors == 0 && checks > 0) begin
      $display("PASS dpe seed=%0d checks=%0d", seed, checks);
    end else begin
      $display("FAIL dpe seed=%0d checks=%0d errors=%0d", seed, checks, errors);
    end
    $finish;
  end

endmodule
