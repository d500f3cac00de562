// Vector unit: a small in-order processor with 32 FP32 lanes for softmax, normalization,
// activations and optimizer updates. A job either copies a program from the scratchpad into
// the program memory or runs one from a start address with eight parameters in s0 to s7. The
// job completes once END or a fault has stopped issue and the lanes, the function unit, the
// reduction unit and the memory side have drained.
module czn_vpu
  import czn_vpu_pkg::*;
#(
    parameter czn_pkg::czn_build_e BUILD = czn_pkg::CZN_BUILD_SMALL
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    // Jobs
    input  logic                                             cmd_vector_job_valid,
    output logic                                             vector_cmd_job_ready,
    input  czn_pkg::job_t                                    cmd_vector_job,
    output logic                                             vector_cmd_done_valid,
    input  logic                                             cmd_vector_done_ready,
    output czn_pkg::job_done_t                               vector_cmd_done,
    // Scratchpad read port
    output logic                                             vpu_rd_spm_req_valid,
    input  logic                                             spm_vpu_rd_req_ready,
    output czn_pkg::spm_cmd_t                                vpu_rd_spm_req,
    output logic               [czn_pkg::VPU_PORT_WORDS-1:0] vpu_rd_spm_req_word_en,
    input  logic                                             spm_vpu_rd_grant,
    input  logic                                             spm_vpu_rd_rsp_valid,
    input  czn_pkg::spm_word_t [czn_pkg::VPU_PORT_WORDS-1:0] spm_vpu_rd_rsp_rdata,
    // Scratchpad write port
    output logic                                             vpu_wr_spm_req_valid,
    input  logic                                             spm_vpu_wr_req_ready,
    output czn_pkg::spm_cmd_t                                vpu_wr_spm_req,
    output logic               [czn_pkg::VPU_PORT_WORDS-1:0] vpu_wr_spm_req_word_en,
    output czn_pkg::spm_word_t [czn_pkg::VPU_PORT_WORDS-1:0] vpu_wr_spm_req_wdata,
    output czn_pkg::spm_mask_t [czn_pkg::VPU_PORT_WORDS-1:0] vpu_wr_spm_req_wmask,
    input  logic                                             spm_vpu_wr_grant,
    output logic                                             vpu_busy
);

  typedef enum logic [2:0] {
    JOB_IDLE,
    JOB_DECODE,
    JOB_PROGRAM,
    JOB_RUN,
    JOB_DRAIN,
    JOB_DONE
  } job_state_e;

  localparam logic [31:0] ELEM_BYTES = elem_store_bytes(BUILD);
  localparam logic [31:0] PM_DEPTH = 32'(czn_pkg::VPU_PM_DEPTH);

  // Job state
  logic active_q;
  job_state_e state_q;
  czn_pkg::job_tag_t tag_q;
  // Reserved descriptor fields are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  czn_pkg::vector_body_t body_q;
  /* verilator lint_on UNUSEDSIGNAL */
  czn_pkg::status_e status_q;
  logic job_accept;

  // No job is taken in reset or in the cycle it is released
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign vector_cmd_job_ready = active_q && (state_q == JOB_IDLE);
  assign job_accept = cmd_vector_job_valid && vector_cmd_job_ready;

  // Program load checks
  logic [31:0] program_words;
  logic program_invalid;

  assign program_words = (32'(body_q.count) + 32'd3) >> 2;
  assign program_invalid = (body_q.count == '0) || (body_q.pm_addr[1:0] != 2'b00) ||
      ((32'(body_q.pm_addr) + 32'(body_q.count)) > PM_DEPTH) ||
      (body_q.ucode_addr[4:0] != '0) ||
      ((32'(body_q.ucode_addr) + (program_words << 5)) > ELEM_BYTES);

  // Unit status
  logic run_start;
  logic run_active;
  logic run_fault;
  logic program_start;
  logic program_done;
  logic pipe_empty;
  logic lsu_idle;
  logic scalar_busy;
  logic func_busy;
  logic reduce_busy;

  assign run_start = (state_q == JOB_DECODE) && !body_q.load;
  assign program_start = (state_q == JOB_DECODE) && body_q.load && !program_invalid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= JOB_IDLE;
      status_q <= czn_pkg::STATUS_OK;
    end else begin
      case (state_q)
        JOB_IDLE: begin
          if (job_accept) begin
            state_q <= JOB_DECODE;
          end
        end
        JOB_DECODE: begin
          if (!body_q.load) begin
            state_q <= JOB_RUN;
          end else if (program_invalid) begin
            state_q  <= JOB_DONE;
            status_q <= czn_pkg::STATUS_INVALID;
          end else begin
            state_q <= JOB_PROGRAM;
          end
        end
        JOB_PROGRAM: begin
          if (program_done) begin
            state_q  <= JOB_DONE;
            status_q <= czn_pkg::STATUS_OK;
          end
        end
        JOB_RUN: begin
          if (!run_active) begin
            state_q <= JOB_DRAIN;
          end
        end
        JOB_DRAIN: begin
          if (pipe_empty && lsu_idle && !scalar_busy && !func_busy && !reduce_busy) begin
            state_q  <= JOB_DONE;
            status_q <= run_fault ? czn_pkg::STATUS_VPU_FAULT : czn_pkg::STATUS_OK;
          end
        end
        default: begin
          if (cmd_vector_done_ready) begin
            state_q <= JOB_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (job_accept) begin
      tag_q  <= cmd_vector_job.tag;
      body_q <= czn_pkg::vector_body_t'(cmd_vector_job.desc.body);
    end
  end

  assign vector_cmd_done_valid = state_q == JOB_DONE;
  assign vector_cmd_done.tag = tag_q;
  assign vector_cmd_done.status = status_q;
  assign vpu_busy = state_q != JOB_IDLE;

  // Issue, lanes and memory side
  logic exec_present;
  logic exec_valid;
  instr_t exec_instr;
  logic [31:0] exec_scalar;
  vreg_t exec_read_a_data;
  logic lane_write_valid;
  reg_idx_t lane_write_rd;
  logic issue_func_valid;
  logic func_issue_ready;
  func_op_e issue_func_op;
  reg_idx_t issue_func_rd;
  logic func_write_valid;
  reg_idx_t func_write_rd;
  lanes_t func_write_data;
  logic issue_reduce_valid;
  logic reduce_issue_ready;
  reduce_op_e issue_reduce_op;
  reg_idx_t issue_reduce_rd;
  logic [31:0] issue_reduce_count;
  logic reduce_write_valid;
  reg_idx_t reduce_write_rd;
  lanes_t reduce_write_data;
  logic load_push_valid;
  logic load_push_ready;
  load_cmd_t load_push;
  logic store_push_valid;
  logic store_push_ready;
  store_cmd_t store_push;
  logic loads_waiting;
  logic stores_waiting;
  logic load_write_valid;
  reg_idx_t load_write_rd;
  vreg_t load_write_data;
  logic pm_write_valid;
  logic [PM_WORD_ADDR_W-1:0] pm_write_addr;
  czn_pkg::spm_word_t pm_write_data;

  czn_vpu_issue #(
      .BUILD(BUILD)
  ) u_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .run_start         (run_start),
      .run_pm_addr       (body_q.pm_addr),
      .run_param         (body_q.param),
      .run_active        (run_active),
      .run_fault         (run_fault),
      .pm_write_valid    (pm_write_valid),
      .pm_write_addr     (pm_write_addr),
      .pm_write_data     (pm_write_data),
      .scalar_busy       (scalar_busy),
      .exec_present      (exec_present),
      .exec_valid        (exec_valid),
      .exec_instr        (exec_instr),
      .exec_scalar       (exec_scalar),
      .exec_read_a_data  (exec_read_a_data),
      .lane_write_valid  (lane_write_valid),
      .lane_write_rd     (lane_write_rd),
      .issue_func_valid  (issue_func_valid),
      .func_issue_ready  (func_issue_ready),
      .issue_func_op     (issue_func_op),
      .issue_func_rd     (issue_func_rd),
      .func_write_valid  (func_write_valid),
      .func_write_rd     (func_write_rd),
      .issue_reduce_valid(issue_reduce_valid),
      .reduce_issue_ready(reduce_issue_ready),
      .issue_reduce_op   (issue_reduce_op),
      .issue_reduce_rd   (issue_reduce_rd),
      .issue_reduce_count(issue_reduce_count),
      .reduce_write_valid(reduce_write_valid),
      .reduce_write_rd   (reduce_write_rd),
      .load_push_valid   (load_push_valid),
      .load_push_ready   (load_push_ready),
      .load_push         (load_push),
      .store_push_valid  (store_push_valid),
      .store_push_ready  (store_push_ready),
      .store_push        (store_push),
      .loads_waiting     (loads_waiting),
      .stores_waiting    (stores_waiting),
      .load_write_valid  (load_write_valid),
      .load_write_rd     (load_write_rd)
  );

  czn_vpu_exec u_exec (
      .clk               (clk),
      .rst_n             (rst_n),
      .issue_present     (exec_present),
      .issue_valid       (exec_valid),
      .issue_instr       (exec_instr),
      .issue_scalar      (exec_scalar),
      .read_a_data       (exec_read_a_data),
      .lane_write_valid  (lane_write_valid),
      .lane_write_rd     (lane_write_rd),
      .pipe_empty        (pipe_empty),
      .load_write_valid  (load_write_valid),
      .load_write_rd     (load_write_rd),
      .load_write_data   (load_write_data),
      .func_write_valid  (func_write_valid),
      .func_write_rd     (func_write_rd),
      .func_write_data   (func_write_data),
      .reduce_write_valid(reduce_write_valid),
      .reduce_write_rd   (reduce_write_rd),
      .reduce_write_data (reduce_write_data)
  );

  czn_vpu_func u_func (
      .clk             (clk),
      .rst_n           (rst_n),
      .issue_func_valid(issue_func_valid),
      .func_issue_ready(func_issue_ready),
      .issue_func_op   (issue_func_op),
      .issue_func_rd   (issue_func_rd),
      .issue_func_data (lanes_t'(exec_read_a_data)),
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
      .issue_reduce_count(issue_reduce_count),
      .issue_reduce_data (lanes_t'(exec_read_a_data)),
      .reduce_write_valid(reduce_write_valid),
      .reduce_write_rd   (reduce_write_rd),
      .reduce_write_data (reduce_write_data),
      .reduce_busy       (reduce_busy)
  );

  czn_vpu_lsu u_lsu (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .load_push_valid       (load_push_valid),
      .load_push_ready       (load_push_ready),
      .load_push             (load_push),
      .store_push_valid      (store_push_valid),
      .store_push_ready      (store_push_ready),
      .store_push            (store_push),
      .loads_waiting         (loads_waiting),
      .stores_waiting        (stores_waiting),
      .idle                  (lsu_idle),
      .program_start         (program_start),
      .program_word          (czn_pkg::spm_waddr_t'(body_q.ucode_addr >> 5)),
      .program_pm_word       (body_q.pm_addr[czn_pkg::VPU_PM_ADDR_W-1:2]),
      .program_words         ((PM_WORD_ADDR_W + 1)'(program_words)),
      .program_done          (program_done),
      .pm_write_valid        (pm_write_valid),
      .pm_write_addr         (pm_write_addr),
      .pm_write_data         (pm_write_data),
      .load_write_valid      (load_write_valid),
      .load_write_rd         (load_write_rd),
      .load_write_data       (load_write_data),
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

endmodule
