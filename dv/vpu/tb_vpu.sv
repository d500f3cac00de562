// Vector unit bench: plays the cases written by dv/vpu/gen_vectors.py on the small build
module tb_vpu;

  localparam czn_pkg::czn_build_e BUILD = czn_pkg::CZN_BUILD_SMALL;
  localparam int unsigned WORDS = czn_pkg::VPU_PORT_WORDS;
  localparam int unsigned CYCLE_LIMIT = 3_000_000;
  localparam int unsigned JOB_CYCLE_LIMIT = 200_000;
  localparam int unsigned ELEM_WORDS = czn_pkg::build_elem_banks(
      BUILD
  ) * czn_pkg::build_elem_bank_words(
      BUILD
  );

  logic clk;
  logic rst_n;
  int unsigned seed;
  int unsigned checks;
  int unsigned errors;
  int unsigned read_grant_percent;
  int unsigned write_grant_percent;
  int unsigned read_hold;
  int unsigned write_hold;

  logic cmd_vector_job_valid;
  logic vector_cmd_job_ready;
  czn_pkg::job_t cmd_vector_job;
  logic vector_cmd_done_valid;
  logic cmd_vector_done_ready;
  czn_pkg::job_done_t vector_cmd_done;
  logic vpu_rd_spm_req_valid;
  logic spm_vpu_rd_req_ready;
  czn_pkg::spm_cmd_t vpu_rd_spm_req;
  logic [WORDS-1:0] vpu_rd_spm_req_word_en;
  logic spm_vpu_rd_grant;
  logic spm_vpu_rd_rsp_valid;
  czn_pkg::spm_word_t [WORDS-1:0] spm_vpu_rd_rsp_rdata;
  logic vpu_wr_spm_req_valid;
  logic spm_vpu_wr_req_ready;
  czn_pkg::spm_cmd_t vpu_wr_spm_req;
  logic [WORDS-1:0] vpu_wr_spm_req_word_en;
  czn_pkg::spm_word_t [WORDS-1:0] vpu_wr_spm_req_wdata;
  czn_pkg::spm_mask_t [WORDS-1:0] vpu_wr_spm_req_wmask;
  logic spm_vpu_wr_grant;
  logic vpu_busy;

  czn_vpu #(
      .BUILD(BUILD)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cmd_vector_job_valid  (cmd_vector_job_valid),
      .vector_cmd_job_ready  (vector_cmd_job_ready),
      .cmd_vector_job        (cmd_vector_job),
      .vector_cmd_done_valid (vector_cmd_done_valid),
      .cmd_vector_done_ready (cmd_vector_done_ready),
      .vector_cmd_done       (vector_cmd_done),
      .vpu_rd_spm_req_valid  (vpu_rd_spm_req_valid),
      .spm_vpu_rd_req_ready  (spm_vpu_rd_req_ready),
      .vpu_rd_spm_req        (vpu_rd_spm_req),
      .vpu_rd_spm_req_word_en(vpu_rd_spm_req_word_en),
      .spm_vpu_rd_grant      (spm_vpu_rd_grant),
      .spm_vpu_rd_rsp_valid  (spm_vpu_rd_rsp_valid),
      .spm_vpu_rd_rsp_rdata  (spm_vpu_rd_rsp_rdata),
      .vpu_wr_spm_req_valid  (vpu_wr_spm_req_valid),
      .spm_vpu_wr_req_ready  (spm_vpu_wr_req_ready),
      .vpu_wr_spm_req        (vpu_wr_spm_req),
      .vpu_wr_spm_req_word_en(vpu_wr_spm_req_word_en),
      .vpu_wr_spm_req_wdata  (vpu_wr_spm_req_wdata),
      .vpu_wr_spm_req_wmask  (vpu_wr_spm_req_wmask),
      .spm_vpu_wr_grant      (spm_vpu_wr_grant),
      .vpu_busy              (vpu_busy)
  );

  tb_vpu_spm #(
      .ELEM_WORDS(ELEM_WORDS)
  ) u_spm (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .read_grant_percent    (read_grant_percent),
      .write_grant_percent   (write_grant_percent),
      .read_hold             (read_hold),
      .write_hold            (write_hold),
      .seed                  (seed),
      .vpu_rd_spm_req_valid  (vpu_rd_spm_req_valid),
      .spm_vpu_rd_req_ready  (spm_vpu_rd_req_ready),
      .vpu_rd_spm_req        (vpu_rd_spm_req),
      .vpu_rd_spm_req_word_en(vpu_rd_spm_req_word_en),
      .spm_vpu_rd_grant      (spm_vpu_rd_grant),
      .spm_vpu_rd_rsp_valid  (spm_vpu_rd_rsp_valid),
      .spm_vpu_rd_rsp_rdata  (spm_vpu_rd_rsp_rdata),
      .vpu_wr_spm_req_valid  (vpu_wr_spm_req_valid),
      .spm_vpu_wr_req_ready  (spm_vpu_wr_req_ready),
      .vpu_wr_spm_req        (vpu_wr_spm_req),
      .vpu_wr_spm_req_word_en(vpu_wr_spm_req_word_en),
      .vpu_wr_spm_req_wdata  (vpu_wr_spm_req_wdata),
      .vpu_wr_spm_req_wmask  (vpu_wr_spm_req_wmask),
      .spm_vpu_wr_grant      (spm_vpu_wr_grant)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Set after a reset, so that the next job is presented in the first cycle after it
  bit job_at_once;

  // Rate measurement of one job, from the cycle it is taken to its first write request
  longint unsigned cycle;
  bit measure_armed;
  bit measure_running;
  bit measure_done;
  longint unsigned measure_start;
  longint unsigned measure_end;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!measure_armed) begin
      measure_running <= 1'b0;
      measure_done <= 1'b0;
    end else if (!measure_running && !measure_done && cmd_vector_job_valid && vector_cmd_job_ready)
    begin
      measure_start   <= cycle;
      measure_running <= 1'b1;
    end else if (measure_running && vpu_wr_spm_req_valid) begin
      measure_end <= cycle;
      measure_running <= 1'b0;
      measure_done <= 1'b1;
    end
  end

  // Cycles of each measured job by label
  longint unsigned measured_cycles[string];

  // Results per cycle against a target
  task automatic check_rate(string label, int unsigned results, longint unsigned cycles,
                            real target);
    real rate;
    checks++;
    if (cycles == 0) begin
      errors++;
      $error("tb_vpu: rate %s has no cycles to measure", label);
      return;
    end
    rate = real'(results) / real'(cycles);
    $display("tb_vpu: rate %s: %0d results in %0d cycles, %.3f per cycle (target %.3f)", label,
             results, cycles, rate, target);
    if (rate < target) begin
      errors++;
      $error("tb_vpu: rate %s of %.3f per cycle is below the target of %.3f", label, rate, target);
    end
  endtask

  // Ends the measurement of a job and keeps its cycle count
  task automatic take_measurement(string label);
    measure_armed = 1'b0;
    if (!measure_done) begin
      errors++;
      $error("tb_vpu: rate %s has no write request to end the measurement", label);
      measured_cycles[label] = 0;
      return;
    end
    measured_cycles[label] = measure_end - measure_start;
    $display("tb_vpu: job %s took %0d cycles to its first write request", label,
             measure_end - measure_start);
  endtask

  // Reset of the unit and the scratchpad model, released at a falling edge
  task automatic pulse_reset();
    rst_n = 1'b0;
    cmd_vector_job_valid = 1'b0;
    cmd_vector_done_ready = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    job_at_once = 1'b1;
  endtask

  // A job cut short by a reset the given number of cycles after it was taken
  task automatic run_job_reset(czn_pkg::job_t job, int unsigned cycles);
    @(negedge clk);
    cmd_vector_job_valid = 1'b1;
    cmd_vector_job = job;
    do @(posedge clk); while (!vector_cmd_job_ready);
    @(negedge clk);
    cmd_vector_job_valid = 1'b0;
    repeat (cycles) begin
      if (vector_cmd_done_valid)
        $fatal(1, "tb_vpu: job to be reset completed after %0d cycles", cycles);
      @(negedge clk);
    end
    pulse_reset();
  endtask

  // One job: present it, wait for its completion and check the status
  task automatic run_job(czn_pkg::job_t job, logic [7:0] expected_status, string label);
    int unsigned waited;
    if (!job_at_once) @(negedge clk);
    job_at_once = 1'b0;
    cmd_vector_job_valid = 1'b1;
    cmd_vector_job = job;
    do @(posedge clk); while (!vector_cmd_job_ready);
    @(negedge clk);
    cmd_vector_job_valid = 1'b0;
    cmd_vector_job = 'x;
    waited = 0;
    while (!vector_cmd_done_valid) begin
      @(negedge clk);
      waited++;
      if (waited > JOB_CYCLE_LIMIT) $fatal(1, "tb_vpu: %s did not complete", label);
    end
    repeat ($urandom_range(
        0, 3
    )) begin
      if (!vector_cmd_done_valid) $fatal(1, "tb_vpu: done_valid dropped before ready");
      @(negedge clk);
    end
    cmd_vector_done_ready = 1'b1;
    @(posedge clk);
    checks++;
    if (vector_cmd_done.tag != job.tag || 8'(vector_cmd_done.status) != expected_status) begin
      errors++;
      $error("tb_vpu: %s completed with tag %0d status %02h, expected tag %0d status %02h", label,
             vector_cmd_done.tag, vector_cmd_done.status, job.tag, expected_status);
    end
    @(negedge clk);
    cmd_vector_done_ready = 1'b0;
  endtask

  // Case player
  // Coefficient table of the function unit against the reference model's table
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
        $error("tb_vpu: table row %0d is %h, the model's is %h", row, table_coeff,
               model_table[row]);
      end
    end
  endtask

  // The table is combinational, so its check runs beside the cases without taking their time
  initial check_table();

  initial begin
    string path;
    string case_name;
    int file;
    int code;
    string kind;
    int unsigned word;
    czn_pkg::spm_word_t data;
    int unsigned load;
    int unsigned pm_addr;
    int unsigned count;
    int unsigned ucode_addr;
    logic [7:0] status;
    int unsigned params[8];
    czn_pkg::job_t job;
    czn_pkg::vector_body_t body;
    int unsigned tag;
    int unsigned cases;
    bit expected[int unsigned];
    bit ignored[int unsigned];
    int unsigned reset_cycles;
    string line;
    string rate_label;
    int unsigned rate_results;
    real rate_target;
    bit rate_checked;
    string first_label;
    string second_label;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cases=%s", path)) path = "dv/tests/cases/vpu/vpu_small.hex";
    void'($urandom(seed));
    checks = 0;
    errors = 0;
    tag = 0;
    cases = 0;
    read_grant_percent = 70;
    write_grant_percent = 70;
    read_hold = 0;
    write_hold = 0;
    cmd_vector_job_valid = 1'b0;
    cmd_vector_done_ready = 1'b0;
    cmd_vector_job = '0;
    job_at_once = 1'b0;
    reset_cycles = 0;
    measure_armed = 1'b0;
    rate_label = "";

    // Falling edge at 1 ns, so that a random start state is cleared at once
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    file  = $fopen(path, "r");
    if (file == 0) $fatal(1, "tb_vpu: cannot open %s", path);
    while ($fgets(
        line, file
    )) begin
      if (line.len() < 2 || line[0] == "#") continue;
      code = $sscanf(line, "%s", kind);
      case (kind)
        "C": begin
          read_hold = 0;
          write_hold = 0;
          // Two scans, because simulators differ in what $sscanf returns on a short line
          code = $sscanf(line, "C %s %d %d", case_name, read_grant_percent, write_grant_percent);
          if (code != 3) $fatal(1, "tb_vpu: bad case line: %s", line);
          code = $sscanf(
              line,
              "C %s %d %d %d %d",
              case_name,
              read_grant_percent,
              write_grant_percent,
              read_hold,
              write_hold
          );
          if (code != 5) begin
            read_hold  = 0;
            write_hold = 0;
          end
          u_spm.clear();
          expected.delete();
          ignored.delete();
          cases++;
        end
        "M": begin
          code = $sscanf(line, "M %h %h", word, data);
          if (code != 2) $fatal(1, "tb_vpu: bad memory line: %s", line);
          u_spm.poke(word, data);
        end
        "J": begin
          code = $sscanf(
              line,
              "J %d %h %h %h %h %h %h %h %h %h %h %h %h",
              load,
              pm_addr,
              count,
              ucode_addr,
              params[0],
              params[1],
              params[2],
              params[3],
              params[4],
              params[5],
              params[6],
              params[7],
              status
          );
          if (code != 13) $fatal(1, "tb_vpu: bad job line: %s", line);
          body = '0;
          body.load = load[0];
          body.pm_addr = pm_addr[czn_pkg::VPU_PM_ADDR_W-1:0];
          body.count = count[15:0];
          body.ucode_addr = ucode_addr[czn_pkg::SPM_FIELD_W-1:0];
          for (int p = 0; p < 8; p++) body.param[p] = params[p];
          job = '0;
          job.tag = czn_pkg::job_tag_t'(tag);
          job.desc.ctrl.opcode = czn_pkg::OP_VECTOR;
          job.desc.body = body;
          tag++;
          if (reset_cycles != 0) begin
            run_job_reset(job, reset_cycles);
            reset_cycles = 0;
          end else begin
            run_job(job, status, case_name);
          end
          if (rate_label != "") begin
            take_measurement(rate_label);
            if (rate_checked) begin
              check_rate(rate_label, rate_results, measured_cycles[rate_label], rate_target);
            end
            rate_label = "";
          end
        end
        "T": begin
          code = $sscanf(line, "T %s %d %f", rate_label, rate_results, rate_target);
          if (code != 3) $fatal(1, "tb_vpu: bad rate line: %s", line);
          rate_checked  = 1'b1;
          measure_armed = 1'b1;
        end
        "P": begin
          code = $sscanf(line, "P %s", rate_label);
          if (code != 1) $fatal(1, "tb_vpu: bad measure line: %s", line);
          rate_checked  = 1'b0;
          measure_armed = 1'b1;
        end
        "S": begin
          code = $sscanf(
              line,
              "S %s %d %f %s %s",
              rate_label,
              rate_results,
              rate_target,
              first_label,
              second_label
          );
          if (code != 5 || !measured_cycles.exists(
                  first_label
              ) || !measured_cycles.exists(
                  second_label
              )) begin
            $fatal(1, "tb_vpu: bad steady rate line: %s", line);
          end
          check_rate(rate_label, rate_results,
                     measured_cycles[second_label] - measured_cycles[first_label], rate_target);
          rate_label = "";
        end
        "R": begin
          code = $sscanf(line, "R %d", reset_cycles);
          if (code != 1 || reset_cycles == 0) $fatal(1, "tb_vpu: bad reset line: %s", line);
        end
        "D": begin
          code = $sscanf(line, "D %h", word);
          if (code != 1) $fatal(1, "tb_vpu: bad line: %s", line);
          ignored[word] = 1'b1;
        end
        "E": begin
          code = $sscanf(line, "E %h %h", word, data);
          if (code != 2) $fatal(1, "tb_vpu: bad expected line: %s", line);
          expected[word] = 1'b1;
          checks++;
          if (u_spm.peek(word) !== data) begin
            errors++;
            $error("tb_vpu: %s word %0h is %064h, expected %064h", case_name, word, u_spm.peek(word
                   ), data);
          end
        end
        "Z": begin
          foreach (u_spm.written[w]) begin
            if (ignored.exists(w)) continue;
            checks++;
            if (!expected.exists(w)) begin
              errors++;
              $error("tb_vpu: %s wrote word %0h, which the model leaves alone", case_name, w);
            end
          end
        end
        default: $fatal(1, "tb_vpu: unknown line: %s", line);
      endcase
    end
    $fclose(file);

    if (cases == 0) $fatal(1, "tb_vpu: no case in %s", path);
    if (u_spm.protocol_errors != 0) errors += u_spm.protocol_errors;
    if (checks == 0) $fatal(1, "tb_vpu: no checks");
    $display("tb_vpu: %0d cases, %0d read grants, %0d write grants, %0d cycles", cases,
             u_spm.read_grants, u_spm.write_grants, $time / 10);
    $display("tb_vpu: %0d read grants and %0d write grants after a hold at the head",
             u_spm.read_held_grants, u_spm.write_held_grants);
    if (errors != 0) begin
      $display("FAIL vpu seed=%0d checks=%0d errors=%0d", seed, checks, errors);
    end else begin
      $display("PASS vpu seed=%0d checks=%0d", seed, checks);
    end
    $finish;
  end

  // Watchdog
  initial begin
    repeat (CYCLE_LIMIT) @(posedge clk);
    $fatal(1, "tb_vpu: watchdog after %0d cycles", CYCLE_LIMIT);
  end

endmodule
