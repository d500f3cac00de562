// Scalar registers and in-order issue of the vector unit, behind the fetch stage that holds the
// program memory and the loop registers. A pending bit per vector register holds an
// instruction that touches a register still to be written, scalar results are written a cycle
// after issue, and faults stop issue.
module czn_vpu_issue
  import czn_vpu_pkg::*;
#(
    parameter czn_pkg::czn_build_e BUILD = czn_pkg::CZN_BUILD_SMALL
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    // Run control
    input  logic                                                  run_start,
    input  logic               [czn_pkg::VPU_PM_ADDR_W-1:0]       run_pm_addr,
    input  logic               [   czn_pkg::VPU_PARAMS-1:0][31:0] run_param,
    output logic                                                  run_active,
    output logic                                                  run_fault,
    // Program memory writes of a program load
    input  logic                                                  pm_write_valid,
    input  logic               [        PM_WORD_ADDR_W-1:0]       pm_write_addr,
    input  czn_pkg::spm_word_t                                    pm_write_data,
    output logic                                                  scalar_busy,
    // Lanes
    output logic                                                  exec_present,
    output logic                                                  exec_valid,
    output instr_t                                                exec_instr,
    output logic               [                      31:0]       exec_scalar,
    input  vreg_t                                                 exec_read_a_data,
    input  logic                                                  lane_write_valid,
    input  reg_idx_t                                              lane_write_rd,
    // Function unit
    output logic                                                  issue_func_valid,
    input  logic                                                  func_issue_ready,
    output func_op_e                                              issue_func_op,
    output reg_idx_t                                              issue_func_rd,
    input  logic                                                  func_write_valid,
    input  reg_idx_t                                              func_write_rd,
    // Reduction unit
    output logic                                                  issue_reduce_valid,
    input  logic                                                  reduce_issue_ready,
    output reduce_op_e                                            issue_reduce_op,
    output reg_idx_t                                              issue_reduce_rd,
    output logic               [                      31:0]       issue_reduce_count,
    input  logic                                                  reduce_write_valid,
    input  reg_idx_t                                              reduce_write_rd,
    // Memory side
    output logic                                                  load_push_valid,
    input  logic                                                  load_push_ready,
    output load_cmd_t                                             load_push,
    output logic                                                  store_push_valid,
    input  logic                                                  store_push_ready,
    output store_cmd_t                                            store_push,
    input  logic                                                  loads_waiting,
    input  logic                                                  stores_waiting,
    input  logic                                                  load_write_valid,
    input  reg_idx_t                                              load_write_rd
);

  localparam logic [31:0] LAST_VECTOR_ADDR = elem_store_bytes(BUILD) - 32'(VREG_BYTES);
  localparam logic [PC_W-1:0] PM_END = PC_W'(czn_pkg::VPU_PM_DEPTH);

  logic running_q;
  logic fault_q;
  logic issue_valid;
  instr_t instr;
  logic [PC_W-1:0] pc;
  logic [PC_W-1:0] loop_finish;
  logic loop_at_end;
  logic [1:0] loop_depth;
  logic [PC_W-1:0] outer_finish;
  logic loop_issue;
  logic loop_skip;
  logic [31:0] scalar_a;
  logic at_instruction;
  logic fault;
  logic fire;
  logic hold;

  czn_vpu_fetch u_fetch (
      .clk              (clk),
      .rst_n            (rst_n),
      .run_start        (run_start),
      .run_pm_addr      (run_pm_addr),
      .running          (running_q),
      .pm_write_valid   (pm_write_valid),
      .pm_write_addr    (pm_write_addr),
      .pm_write_data    (pm_write_data),
      .issue_valid      (issue_valid),
      .issue_instr      (instr),
      .issue_pc         (pc),
      .issue_loop_finish(loop_finish),
      .issue_loop_at_end(loop_at_end),
      .issue_fire       (fire),
      .loop_issue       (loop_issue),
      .loop_skip        (loop_skip),
      .loop_count       (scalar_a),
      .loop_depth       (loop_depth),
      .loop_outer_finish(outer_finish)
  );

  // Decode
  opcode_e op;
  logic legal_op;
  logic bf16_allowed;
  logic is_scalar_op;
  logic is_lane_op;
  logic is_func;
  logic is_reduce;
  logic is_load;
  logic is_store;
  logic uses_va;
  logic uses_vb;
  logic uses_vc;
  logic uses_sa;
  logic uses_sb;

  assign op = opcode_e'(instr.op);

  always_comb begin
    legal_op = 1'b1;
    bf16_allowed = 1'b0;
    is_scalar_op = 1'b0;
    is_lane_op = 1'b0;
    is_func = 1'b0;
    is_reduce = 1'b0;
    is_load = 1'b0;
    is_store = 1'b0;
    uses_va = 1'b0;
    uses_vb = 1'b0;
    uses_vc = 1'b0;
    uses_sa = 1'b0;
    uses_sb = 1'b0;
    case (op)
      OP_NOP, OP_END: begin
      end
      OP_LOOP: uses_sa = 1'b1;
      OP_SLI:  is_scalar_op = 1'b1;
      OP_SADD, OP_SSUB: begin
        is_scalar_op = 1'b1;
        uses_sa = 1'b1;
        uses_sb = 1'b1;
      end
      OP_SADDI, OP_SSHLI, OP_SSHRI: begin
        is_scalar_op = 1'b1;
        uses_sa = 1'b1;
      end
      OP_VLD: begin
        is_load = 1'b1;
        bf16_allowed = 1'b1;
        uses_sa = 1'b1;
        uses_sb = 1'b1;
      end
      OP_VST: begin
        is_store = 1'b1;
        bf16_allowed = 1'b1;
        uses_sa = 1'b1;
        uses_sb = 1'b1;
      end
      OP_VADD, OP_VSUB, OP_VMUL, OP_VMIN, OP_VMAX, OP_VCMPLT, OP_VCMPLE, OP_VCMPEQ: begin
        is_lane_op = 1'b1;
        bf16_allowed = 1'b1;
        uses_va = 1'b1;
        uses_vb = 1'b1;
      end
      OP_VFMA, OP_VSEL: begin
        is_lane_op = 1'b1;
        bf16_allowed = 1'b1;
        uses_va = 1'b1;
        uses_vb = 1'b1;
        uses_vc = 1'b1;
      end
      OP_VBCS: begin
        is_lane_op = 1'b1;
        bf16_allowed = 1'b1;
        uses_sa = 1'b1;
      end
      OP_VBCI: begin
        is_lane_op   = 1'b1;
        bf16_allowed = 1'b1;
      end
      OP_VCVTBF: begin
        is_lane_op = 1'b1;
        bf16_allowed = 1'b1;
        uses_va = 1'b1;
        uses_vb = instr.bf16;
      end
      OP_VCVTF: begin
        is_lane_op = 1'b1;
        uses_va = 1'b1;
      end
      OP_VEXP2, OP_VRCP, OP_VRSQRT: begin
        is_func = 1'b1;
        uses_va = 1'b1;
      end
      OP_VRSUM, OP_VRMAX: begin
        is_reduce = 1'b1;
        uses_va   = 1'b1;
        uses_sb   = 1'b1;
      end
      default: legal_op = 1'b0;
    endcase
  end

  // Scalar registers. Results are computed and written in the scalar stage, a cycle after
  // issue, so that the adder is not behind the issue decision. An instruction that reads the
  // register the stage is about to write waits a cycle.
  typedef struct packed {
    opcode_e     op;
    reg_idx_t    index;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] imm;
    logic [31:0] augend;
    logic [31:0] addend;
  } scalar_stage_t;

  logic [SREGS-1:0][31:0] sreg_q;
  logic [SREGS-1:0] sreg_zero_q;
  logic [31:0] scalar_b;
  logic scalar_valid_q;
  scalar_stage_t scalar_q;
  logic [31:0] scalar_result;
  logic scalar_zero;
  logic [31:0] scalar_augend;
  logic [31:0] scalar_addend;
  logic [31:0] scalar_sum;
  logic scalar_hazard;

  assign scalar_a = sreg_q[instr.ra];
  assign scalar_b = sreg_q[instr.rb];
  assign scalar_hazard = scalar_valid_q && ((uses_sa && (instr.ra == scalar_q.index)) ||
      (uses_sb && (instr.rb == scalar_q.index)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scalar_valid_q <= 1'b0;
    end else begin
      scalar_valid_q <= !run_start && fire && (is_scalar_op || is_load || is_store);
    end
  end

  always_ff @(posedge clk) begin
    if (at_instruction) begin
      scalar_q.op <= op;
      scalar_q.index <= (is_load || is_store) ? instr.ra : instr.rd;
      scalar_q.a <= scalar_a;
      scalar_q.b <= scalar_b;
      scalar_q.imm <= instr.imm;
      scalar_q.augend <= (op == OP_SSUB) ? ~scalar_a : scalar_a;
      scalar_q.addend <= (op inside {OP_SADD, OP_SSUB}) ? scalar_b : instr.imm;
    end
  end

  // One carry-select adder for every scalar sum, because synthesis builds a plain 32-bit add
  // as a ripple chain. A difference a - b is taken as ~(~a + b), with its operands chosen at
  // issue so that no opcode decode sits in front of the adder.
  assign scalar_augend = scalar_q.augend;
  assign scalar_addend = scalar_q.addend;

  czn_vpu_adder #(
      .WIDTH  (32),
      .SEGMENT(8)
  ) u_scalar_adder (
      .augend(scalar_augend),
      .addend(scalar_addend),
      .sum   (scalar_sum)
  );

  always_comb begin
    case (scalar_q.op)
      OP_SLI:   scalar_result = scalar_q.imm;
      OP_SADD:  scalar_result = scalar_sum;
      OP_SSUB:  scalar_result = ~scalar_sum;
      OP_SSHLI: scalar_result = scalar_q.a << scalar_q.imm[4:0];
      OP_SSHRI: scalar_result = scalar_q.a >> scalar_q.imm[4:0];
      default:  scalar_result = scalar_sum;
    endcase
  end

  // Zero test of the scalar result without waiting for its carries. A sum a + b is zero
  // exactly when a ^ b equals (a | b) shifted up by one, which is the carry every bit needs.
  function automatic logic sum_is_zero(logic [31:0] a, logic [31:0] b);
    return (a ^ b) == {a[30:0] | b[30:0], 1'b0};
  endfunction

  always_comb begin
    case (scalar_q.op)
      OP_SLI:   scalar_zero = (scalar_q.imm == '0);
      OP_SADD:  scalar_zero = sum_is_zero(scalar_q.a, scalar_q.b);
      OP_SSUB:  scalar_zero = (scalar_q.a == scalar_q.b);
      OP_SSHLI: scalar_zero = ((scalar_q.a & (32'hFFFF_FFFF >> scalar_q.imm[4:0])) == '0);
      OP_SSHRI: scalar_zero = ((scalar_q.a & (32'hFFFF_FFFF << scalar_q.imm[4:0])) == '0);
      default:  scalar_zero = sum_is_zero(scalar_q.a, scalar_q.imm);
    endcase
  end

  // A zero flag per scalar register is written with the register, so that a LOOP tests its
  // count with a one-bit read instead of a 32-bit compare behind the register read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sreg_q <= '0;
      sreg_zero_q <= '1;
    end else if (run_start) begin
      for (int unsigned r = 0; r < SREGS; r++) begin
        sreg_q[r] <= (r < czn_pkg::VPU_PARAMS) ? run_param[r] : '0;
        sreg_zero_q[r] <= (r < czn_pkg::VPU_PARAMS) ? (run_param[r] == '0) : 1'b1;
      end
    end else if (scalar_valid_q) begin
      sreg_q[scalar_q.index] <= scalar_result;
      sreg_zero_q[scalar_q.index] <= scalar_zero;
    end
  end

  assign scalar_busy = scalar_valid_q;

  // Loops
  logic loop_illegal;

  assign loop_skip = sreg_zero_q[instr.ra];

  // A LOOP issues exactly when fire does for it. The loop registers take this narrow form
  // because fire also waits on the address checks and unit readies of other instructions.
  assign loop_issue = at_instruction && (op == OP_LOOP) && !pc[PC_W-1] && !instr.bf16 &&
      !loop_illegal && !(scalar_valid_q && (instr.ra == scalar_q.index));

  always_comb begin
    loop_illegal = (instr.imm[LOOP_LEN_W-1:0] == '0) || (loop_finish >= PM_END) ||
        (loop_depth == 2'd2) || ((loop_depth == 2'd1) && (loop_finish > outer_finish)) ||
        loop_at_end;
  end

  // Pending writes. A bit clears on the clock edge that writes the register, so a reader
  // issues in the cycle after the write.
  logic [VREGS-1:0] pending_q;
  logic [VREGS-1:0] pending_set;
  logic [VREGS-1:0] pending_clear;
  logic register_hazard;
  logic touches_pending;
  logic writes_vreg;

  assign writes_vreg = is_lane_op || is_load || is_func || is_reduce;

  always_comb begin
    pending_set   = '0;
    pending_clear = '0;
    if (fire && writes_vreg) begin
      pending_set[instr.rd] = 1'b1;
    end
    if (lane_write_valid) begin
      pending_clear[lane_write_rd] = 1'b1;
    end
    if (load_write_valid) begin
      pending_clear[load_write_rd] = 1'b1;
    end
    if (func_write_valid) begin
      pending_clear[func_write_rd] = 1'b1;
    end
    if (reduce_write_valid) begin
      pending_clear[reduce_write_rd] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= (pending_q & ~pending_clear) | pending_set;
    end
  end

  // The destination counts too (a store's rd is its source), so at most one write per
  // register is in flight
  assign register_hazard = pending_q[instr.rd] || (uses_va && pending_q[instr.ra]) ||
      (uses_vb && pending_q[instr.rb]) || (uses_vc && pending_q[instr.rc]);
  assign touches_pending = (writes_vreg || is_store) && register_hazard;

  // Faults
  logic address_fault;

  assign at_instruction = running_q && issue_valid && !fault_q;
  assign address_fault = (is_load || is_store) &&
      ((scalar_a[4:0] != '0) || (scalar_a > LAST_VECTOR_ADDR));
  assign fault = at_instruction && (pc[PC_W-1] || !legal_op || (instr.bf16 && !bf16_allowed) ||
      ((op == OP_LOOP) && loop_illegal) || address_fault);

  // Issue
  always_comb begin
    hold = scalar_hazard || touches_pending;
    if (is_load && (stores_waiting || !load_push_ready)) begin
      hold = 1'b1;
    end
    if (is_store && (loads_waiting || !store_push_ready)) begin
      hold = 1'b1;
    end
    if (is_func && !func_issue_ready) begin
      hold = 1'b1;
    end
    if (is_reduce && !reduce_issue_ready) begin
      hold = 1'b1;
    end
    fire = at_instruction && !fault && !hold;
  end

  assign exec_present = at_instruction && is_lane_op;
  assign exec_valid = fire && is_lane_op;
  assign exec_instr = instr;
  assign exec_scalar = scalar_a;

  assign issue_func_valid = fire && is_func;
  assign issue_func_rd = instr.rd;
  always_comb begin
    case (op)
      OP_VRCP:   issue_func_op = FUNC_RCP;
      OP_VRSQRT: issue_func_op = FUNC_RSQRT;
      default:   issue_func_op = FUNC_EXP2;
    endcase
  end

  assign issue_reduce_valid = fire && is_reduce;
  assign issue_reduce_op = (op == OP_VRMAX) ? REDUCE_MAX : REDUCE_SUM;
  assign issue_reduce_rd = instr.rd;
  assign issue_reduce_count = scalar_b;

  // Run state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      fault_q   <= 1'b0;
    end else if (run_start) begin
      running_q <= 1'b1;
      fault_q   <= 1'b0;
    end else if (fault) begin
      running_q <= 1'b0;
      fault_q   <= 1'b1;
    end else if (fire && (op == OP_END)) begin
      running_q <= 1'b0;
    end
  end

  assign run_active = running_q;
  assign run_fault  = fault_q;

  // Memory commands
  czn_pkg::spm_waddr_t vector_word;

  assign vector_word = czn_pkg::spm_waddr_t'(scalar_a >> 5);

  always_comb begin
    load_push_valid = fire && is_load;
    load_push.base = {vector_word[czn_pkg::SPM_WADDR_W-1:2], 2'b00};
    load_push.offset = vector_word[1:0];
    load_push.rd = instr.rd;
    load_push.count = scalar_b;
    load_push.bf16 = instr.bf16;
    store_push_valid = fire && is_store;
    store_push.base = load_push.base;
    store_push.offset = vector_word[1:0];
    store_push.mask = lane_bytes(scalar_b, instr.bf16);
    store_push.data = exec_read_a_data;
  end

endmodule
