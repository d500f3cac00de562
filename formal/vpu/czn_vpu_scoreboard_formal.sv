// Formal harness of the vector unit's issue stage and register-file write ports
module czn_vpu_scoreboard_formal
  import czn_vpu_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        run_start,
    input logic     [czn_pkg::VPU_PM_ADDR_W-1:0]       run_pm_addr,
    input logic     [   czn_pkg::VPU_PARAMS-1:0][31:0] run_param,
    input logic                                        pm_write_valid,
    input logic     [        PM_WORD_ADDR_W-1:0]       pm_write_addr,
    input logic                                        func_issue_ready,
    input logic                                        reduce_issue_ready,
    input logic                                        load_push_ready,
    input logic                                        store_push_ready,
    input logic                                        loads_waiting,
    input logic                                        stores_waiting,
    input logic     [                       3:0]       write_valid,
    input reg_idx_t [                       3:0]       write_rd
);

  localparam int unsigned PORTS = 4;

  logic started_q;
  logic exec_valid;
  instr_t exec_instr;
  logic issue_func_valid;
  reg_idx_t issue_func_rd;
  logic issue_reduce_valid;
  reg_idx_t issue_reduce_rd;
  logic load_push_valid;
  load_cmd_t load_push;

  /* verilator lint_off UNUSEDSIGNAL */
  logic run_active;
  logic run_fault;
  logic scalar_busy;
  logic exec_present;
  logic [31:0] exec_scalar;
  func_op_e issue_func_op;
  reduce_op_e issue_reduce_op;
  logic [31:0] issue_reduce_count;
  logic store_push_valid;
  store_cmd_t store_push;
  /* verilator lint_on UNUSEDSIGNAL */

  czn_vpu_issue #(
      .BUILD(czn_pkg::CZN_BUILD_SMALL)
  ) u_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .run_start         (run_start),
      .run_pm_addr       (run_pm_addr),
      .run_param         (run_param),
      .run_active        (run_active),
      .run_fault         (run_fault),
      .pm_write_valid    (pm_write_valid),
      .pm_write_addr     (pm_write_addr),
      .pm_write_data     ('0),
      .scalar_busy       (scalar_busy),
      .exec_present      (exec_present),
      .exec_valid        (exec_valid),
      .exec_instr        (exec_instr),
      .exec_scalar       (exec_scalar),
      .exec_read_a_data  ('0),
      .lane_write_valid  (write_valid[0]),
      .lane_write_rd     (write_rd[0]),
      .issue_func_valid  (issue_func_valid),
      .func_issue_ready  (func_issue_ready),
      .issue_func_op     (issue_func_op),
      .issue_func_rd     (issue_func_rd),
      .func_write_valid  (write_valid[2]),
      .func_write_rd     (write_rd[2]),
      .issue_reduce_valid(issue_reduce_valid),
      .reduce_issue_ready(reduce_issue_ready),
      .issue_reduce_op   (issue_reduce_op),
      .issue_reduce_rd   (issue_reduce_rd),
      .issue_reduce_count(issue_reduce_count),
      .reduce_write_valid(write_valid[3]),
      .reduce_write_rd   (write_rd[3]),
      .load_push_valid   (load_push_valid),
      .load_push_ready   (load_push_ready),
      .load_push         (load_push),
      .store_push_valid  (store_push_valid),
      .store_push_ready  (store_push_ready),
      .store_push        (store_push),
      .loads_waiting     (loads_waiting),
      .stores_waiting    (stores_waiting),
      .load_write_valid  (write_valid[1]),
      .load_write_rd     (write_rd[1])
  );

  czn_vpu_chk u_vpu_chk (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cmd_vector_job_valid  (1'b0),
      .vector_cmd_job_ready  (1'b0),
      .cmd_vector_job        ('0),
      .vector_cmd_done_valid (1'b0),
      .cmd_vector_done_ready (1'b0),
      .vector_cmd_done       ('0),
      .vpu_rd_spm_req_valid  (1'b0),
      .spm_vpu_rd_req_ready  (1'b0),
      .vpu_rd_spm_req        ('0),
      .vpu_rd_spm_req_word_en('0),
      .spm_vpu_rd_rsp_valid  (1'b0),
      .vpu_wr_spm_req_valid  (1'b0),
      .spm_vpu_wr_req_ready  (1'b0),
      .vpu_wr_spm_req        ('0),
      .vpu_wr_spm_req_word_en('0),
      .vpu_wr_spm_req_wdata  ('0),
      .vpu_wr_spm_req_wmask  ('0),
      .vpu_busy              (1'b0),
      .response_expected     (1'b0),
      .loads_waiting         (loads_waiting),
      .stores_waiting        (stores_waiting),
      .pending_q             (u_issue.pending_q),
      .pending_set           (u_issue.pending_set),
      .pending_clear         (u_issue.pending_clear),
      .lane_write_valid      (write_valid[0]),
      .lane_write_rd         (write_rd[0]),
      .load_write_valid      (write_valid[1]),
      .load_write_rd         (write_rd[1]),
      .func_write_valid      (write_valid[2]),
      .func_write_rd         (write_rd[2]),
      .reduce_write_valid    (write_valid[3]),
      .reduce_write_rd       (write_rd[3]),
      .issue_fire            (u_issue.fire),
      .issue_register_hazard (u_issue.touches_pending),
      .issue_scalar_hazard   (u_issue.scalar_hazard),
      .issue_fault_q         (u_issue.fault_q),
      .issue_func_valid      (issue_func_valid),
      .func_issue_ready      (func_issue_ready),
      .func_busy             (1'b0),
      .issue_reduce_valid    (issue_reduce_valid),
      .reduce_issue_ready    (reduce_issue_ready),
      .reduce_busy           (1'b0),
      .pipe_empty            (1'b1),
      .lsu_idle              (1'b1),
      .scalar_busy           (scalar_busy),
      .pm_write_valid        (pm_write_valid),
      .program_active        (1'b0),
      .sreg_q                (u_issue.sreg_q),
      .sreg_zero_q           (u_issue.sreg_zero_q)
  );

  // Write units
  // Each unit writes only registers issued to it and not yet written, at most one a cycle, in
  // any order and after any delay. Port 0 is the lane pipe, 1 the loads, 2 the function unit
  // and 3 the reduction unit.
  logic [PORTS-1:0] issue_valid;
  reg_idx_t [PORTS-1:0] issue_rd;
  logic [PORTS-1:0][VREGS-1:0] owed_q;

  assign issue_valid = {issue_reduce_valid, issue_func_valid, load_push_valid, exec_valid};
  assign issue_rd = {issue_reduce_rd, issue_func_rd, load_push.rd, exec_instr.rd};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        for (int r = 0; r < VREGS; r++) begin
          if (issue_valid[p] && (issue_rd[p] == REG_IDX_W'(r))) begin
            owed_q[p][r] <= 1'b1;
          end else if (write_valid[p] && (write_rd[p] == REG_IDX_W'(r))) begin
            owed_q[p][r] <= 1'b0;
          end
        end
      end
    end
  end

  // Assumptions
  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    for (int p = 0; p < PORTS; p++) begin
      if (rst_n && write_valid[p]) begin
        assume (owed_q[p][write_rd[p]]);
      end
    end
  end

  // Induction lemmas
  // The registers owed by the four units are apart, and together they are the pending bits.
  logic [VREGS-1:0] owed_any;
  logic owed_apart;

  always_comb begin
    owed_any   = '0;
    owed_apart = 1'b1;
    for (int p = 0; p < PORTS; p++) begin
      owed_apart = owed_apart && ((owed_any & owed_q[p]) == '0);
      owed_any   = owed_any | owed_q[p];
    end
  end

  always_comb begin
    if (started_q && rst_n) begin
      lemma_owed_apart : assert (owed_apart);
      lemma_owed_pending : assert (owed_any == u_issue.pending_q);
    end
  end

  // Reached
  always_comb begin
    if (started_q && rst_n) begin
      cover_four_writes : cover ((&write_valid) && (u_issue.pending_set != '0));
    end
  end

endmodule
