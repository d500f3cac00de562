// Tile cases and random numbers for the accumulator bench
package tb_acc_pkg;

  // xorshift32, so that a seed gives the same run in every simulator
  class acc_random;
    int unsigned state;

    function new(int unsigned seed);
      state = seed ^ 32'h9E37_79B9;
      if (state == 0) state = 32'h1234_5678;
      void'(next());
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int unsigned below(int unsigned limit);
      return (limit == 0) ? 0 : next() % limit;
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // One tile: descriptor, bias, block results in issue order, expected outputs
  class acc_case;
    int unsigned                                             grid;
    czn_pkg::acc_tile_t                                      desc;
    logic                 [czn_pkg::TILE_COLS_MAX-1:0][31:0] bias;
    int unsigned                                             blocks;
    bit                                                      int8;
    bit                                                      slow;
    bit                                                      fast;
    czn_pkg::dpe_result_t                                    results       [];
    int unsigned                                             expected_row  [$ ];
    int unsigned                                             expected_col  [$ ];
    logic                 [                      31:0]       expected_value[$ ];

    function new(int unsigned grid);
      this.grid = grid;
      desc = '0;
      bias = '0;
    endfunction

    function int unsigned index(int unsigned block, int unsigned slot, int unsigned row,
                                int unsigned column, int unsigned pipe);
      return (((block * 4 + slot) * grid + row) * grid + column) * 2 + pipe;
    endfunction
  endclass

  // Reads a vector file written by gen_vectors.py. Returns the number of
  // problems found, and a file that can't be read counts as one.
  function automatic int unsigned read_cases(string path, int unsigned grid, ref acc_case cases[$]);
    int fd;
    string line;
    int unsigned problems;
    int unsigned line_number;
    acc_case current;
    int fields;
    int unsigned kind;
    int unsigned values[14];
    logic [czn_pkg::DPE_SUM_W-1:0] sum;
    logic [czn_pkg::DPE_EXP_W-1:0] exp;

    problems = 0;
    line_number = 0;
    current = null;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("tb_acc: cannot open %s", path);
      return 1;
    end

    while ($fgets(
        line, fd
    ) > 0) begin
      line_number++;
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      fields = $sscanf(line, "%h", kind);
      if (fields != 1) kind = 0;

      case (kind)
        1: begin
          fields = $sscanf(
              line,
              "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
              kind,
              values[0],
              values[1],
              values[2],
              values[3],
              values[4],
              values[5],
              values[6],
              values[7],
              values[8],
              values[9],
              values[10],
              values[11],
              values[12],
              values[13]
          );
          if (fields != 15) begin
            problems++;
            continue;
          end
          current = new(grid);
          current.desc.job_tag = czn_pkg::job_tag_t'(values[0]);
          current.desc.job_last = values[1][0];
          current.desc.c_addr = czn_pkg::SPM_FIELD_W'(values[2]);
          current.desc.c_stride = czn_pkg::SPM_FIELD_W'(values[3]);
          current.desc.rows = 6'(values[4]);
          current.desc.cols = 6'(values[5]);
          current.desc.out_bf16 = values[6][0];
          current.desc.dual = values[7][0];
          current.desc.bias_en = values[8][0];
          current.blocks = values[9];
          current.int8 = values[10][0];
          current.slow = values[11][0];
          current.desc.sparse = values[12][0];
          current.fast = values[13][0];
          current.results = new[current.blocks * 4 * grid * grid * 2];
          foreach (current.results[position]) current.results[position] = '0;
          cases.push_back(current);
        end
        2: begin
          fields = $sscanf(line, "%h %h %h", kind, values[0], values[1]);
          if (fields != 3 || current == null || values[0] >= czn_pkg::TILE_COLS_MAX) begin
            problems++;
            continue;
          end
          current.bias[values[0]] = values[1];
        end
        3: begin
          fields = $sscanf(
              line,
              "%h %h %h %h %h %h %h %h %h %h %h",
              kind,
              values[0],
              values[1],
              values[2],
              values[3],
              values[4],
              values[5],
              values[6],
              values[7],
              sum,
              exp
          );
          if (fields != 11 || current == null || values[0] >= current.blocks || values[1] > 3
              || values[2] >= grid || values[3] >= grid || values[4] > 1) begin
            problems++;
            continue;
          end
          begin
            czn_pkg::dpe_result_t result;
            result = '0;
            result.valid = 1'b1;
            result.slot = 2'(values[1]);
            result.first = (values[0] == 0);
            result.last = (values[0] == current.blocks - 1);
            result.nan = values[5][0];
            result.infinite = values[6][0];
            result.infinite_neg = values[7][0];
            result.total = sum;
            result.exp = exp;
            current.results[current.index(values[0], values[1], values[2], values[3], values[4])] =
                result;
          end
        end
        4: begin
          fields = $sscanf(line, "%h %h %h %h", kind, values[0], values[1], values[2]);
          if (fields != 4 || current == null) begin
            problems++;
            continue;
          end
          current.expected_row.push_back(values[0]);
          current.expected_col.push_back(values[1]);
          current.expected_value.push_back(values[2]);
        end
        default: begin
          $error("tb_acc: %s line %0d not understood", path, line_number);
          problems++;
        end
      endcase
    end
    $fclose(fd);
    if (cases.size() == 0) problems++;
    return problems;
  endfunction

endpackage
