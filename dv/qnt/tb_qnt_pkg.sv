// Quantizer bench: jobs and expected words read from the generated vector file
package tb_qnt_pkg;

  import czn_pkg::*;

  localparam int unsigned KIND_RANDOM = 0;
  localparam int unsigned KIND_RATE = 1;
  localparam int unsigned ROLE_BOTH = 1;
  localparam int unsigned ROLE_ROW = 2;
  localparam int unsigned ROLE_COL = 3;

  class qnt_case;
    int unsigned index;
    int unsigned kind;
    int unsigned group;
    int unsigned role;
    int unsigned delay;
    int unsigned read_delay;
    int unsigned batch;
    status_e status;
    quant_body_t body;
    spm_word_t source[int unsigned];
    spm_mask_t expect_mask[int unsigned];
    spm_word_t expect_data[int unsigned];
  endclass

  // Returns the number of problems found. A file that cannot be read counts as one.
  function automatic int unsigned read_cases(string path, ref qnt_case cases[$]);
    int fd;
    string line;
    int unsigned problems;
    int fields;
    int unsigned kind;
    int unsigned values[27];
    int unsigned word;
    logic [31:0] mask;
    spm_word_t data;
    qnt_case current;

    problems = 0;
    current = null;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("tb_qnt: cannot open %s", path);
      return 1;
    end

    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      fields = $sscanf(line, "%h", kind);
      if (fields != 1) kind = 0;

      case (kind)
        1: begin
          fields = $sscanf(
              line,
              "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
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
              values[13],
              values[14],
              values[15],
              values[16],
              values[17],
              values[18],
              values[19],
              values[20],
              values[21],
              values[22],
              values[23],
              values[24],
              values[25],
              values[26]
          );
          if (fields != 28) begin
            problems++;
            continue;
          end
          current = new();
          current.index = values[0];
          current.kind = values[1];
          current.group = values[2];
          current.role = values[3];
          current.delay = values[4];
          current.read_delay = values[5];
          current.batch = values[6];
          current.status = status_e'(values[7]);
          current.body = '0;
          current.body.src_addr = SPM_FIELD_W'(values[8]);
          current.body.src_stride = SPM_FIELD_W'(values[9]);
          current.body.m = 16'(values[10]);
          current.body.row_addr = SPM_FIELD_W'(values[11]);
          current.body.row_stride = SPM_FIELD_W'(values[12]);
          current.body.n = 16'(values[13]);
          current.body.row_scale_addr = SPM_FIELD_W'(values[14]);
          current.body.row_scale_stride = SPM_FIELD_W'(values[15]);
          current.body.src_bf16 = values[16][0];
          current.body.fmt = 3'(values[17]);
          current.body.row_en = values[18][0];
          current.body.col_en = values[19][0];
          current.body.col_addr = SPM_FIELD_W'(values[20]);
          current.body.col_stride = SPM_FIELD_W'(values[21]);
          current.body.col_scale_addr = SPM_FIELD_W'(values[22]);
          current.body.col_scale_stride = SPM_FIELD_W'(values[23]);
          current.body.prune = values[24][0];
          current.body.meta_addr = SPM_FIELD_W'(values[25]);
          current.body.meta_stride = META_STRIDE_W'(values[26]);
          cases.push_back(current);
        end
        2: begin
          fields = $sscanf(line, "%h %h %h", kind, word, data);
          if (fields != 3 || current == null) begin
            problems++;
            continue;
          end
          current.source[word] = data;
        end
        3: begin
          fields = $sscanf(line, "%h %h %h %h", kind, word, mask, data);
          if (fields != 4 || current == null) begin
            problems++;
            continue;
          end
          current.expect_mask[word] = mask;
          current.expect_data[word] = data;
        end
        default: problems++;
      endcase
    end
    $fclose(fd);
    if (cases.size() == 0) begin
      problems++;
    end
    return problems;
  endfunction

endpackage
