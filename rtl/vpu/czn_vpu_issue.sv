// Program memory, loop control, scalar registers and in-order issue of the vector unit.
// Fetch reads the program memory a cycle ahead of the issue register and takes a loop's back
// edge when it fetches the loop's last instruction, so loops cost no cycle. Fetch waits
// behind a LOOP until it issues, because the loop registers change then. A scoreboard of
// pending vector register writes holds an instruction, and faults stop issue.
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
    // Vector execution
    output logic                                                  exec_valid,
    output instr_t                                                exec_instr,
    output logic                                                  exec_beat,
    output logic               [                      31:0]       exec_scalar,
    output logic               [                      31:0]       exec_count,
    input  logic                                                  exec_seq_busy,
    input  vreg_t                                                 exec_read_a_data,
    input  logic                                                  exec_release_valid,
    input  reg_idx_t                                              exec_release_rd,
    // Memory side
    output logic                                                  load_push_valid,
    input  logic                                                  load_push_ready,
    output load_cmd_t                                             load_push,
    output logic                                                  store_push_valid,
    input  logic                                                  store_push_ready,
    output store_cmd_t                                            store_push,
    input  logic                                                  loads_waiting,
    input  logic                                                  stores_waiting,
    input  logic                                                  load_release_valid,
    input  reg_idx_t                                              load_release_rd
);

  localparam logic [31:0] LAST_VECTOR_ADDR = elem_store_bytes(BUILD) - 32'(VREG_BYTES);
  localparam logic [PC_W-1:0] PM_END = PC_W'(czn_pkg::VPU_PM_DEPTH);
  localparam int unsigned LOOP_LEVELS = 2;

  typedef struct packed {
    logic [PC_W-1:0] start;
    logic [PC_W-1:0] finish;
    logic [31:0]     remaining;
  } loop_t;

  // Program memory
  logic pm_enable;
  logic pm_write;
  logic [PM_WORD_ADDR_W-1:0] pm_addr;
  czn_pkg::spm_word_t pm_rdata;

  logic running_q;
  logic fault_q;
  logic fetch_valid_q;
  logic [PC_W-1:0] fetch_pc_q;
  logic [PC_W-1:0] next_pc;
  logic fetch_read;
  logic fetch_move;
  logic restart;
  logic [PC_W-1:0] restart_pc;
  instr_t fetched_instr;
  logic issue_valid_q;
  instr_t instr_q;
  logic [PC_W-1:0] pc_q;
  logic beat_q;
  logic fire;
  logic hold;

  czn_ram_sp #(
      .WIDTH(czn_pkg::SPM_WORD_W),
      .DEPTH(PM_WORDS)
  ) u_program_memory (
      .clk(clk),
      .enable(pm_enable),
      .write(pm_write),
      .addr(pm_addr),
      .wdata(pm_write_data),
      .rdata(pm_rdata)
  );

  always_comb begin
    pm_write  = pm_write_valid;
    pm_enable = pm_write_valid || run_start || restart || fetch_read;
    if (pm_write_valid) begin
      pm_addr = pm_write_addr;
    end else if (run_start) begin
      pm_addr = run_pm_addr[czn_pkg::VPU_PM_ADDR_W-1:2];
    end else if (restart) begin
      pm_addr = restart_pc[czn_pkg::VPU_PM_ADDR_W-1:2];
    end else begin
      pm_addr = next_pc[czn_pkg::VPU_PM_ADDR_W-1:2];
    end
  end

  // Fetch. The instruction on the memory output moves into the issue register when that is
  // free, and the next one is read in the same cycle.
  assign fetched_instr = pm_rdata[64*fetch_pc_q[1:0]+:64];
  assign fetch_move = running_q && fetch_valid_q && (!issue_valid_q || fire);
  assign fetch_read = fetch_move && !(opcode_e'(fetched_instr.op) inside {OP_LOOP, OP_END});

  // Decode
  instr_t instr;
  opcode_e op;
  logic legal_op;
  logic bf16_allowed;
  logic is_scalar_op;
  logic is_pipe_op;
  logic is_load;
  logic is_store;
  logic uses_va;
  logic uses_vb;
  logic uses_vc;

  assign instr = instr_q;
  assign op = opcode_e'(instr.op);

  always_comb begin
    legal_op = 1'b1;
    bf16_allowed = 1'b0;
    is_scalar_op = 1'b0;
    is_pipe_op = 1'b0;
    is_load = 1'b0;
    is_store = 1'b0;
    uses_va = 1'b0;
    uses_vb = 1'b0;
    uses_vc = 1'b0;
    case (op)
      OP_NOP, OP_END, OP_LOOP: begin
      end
      OP_SLI, OP_SADD, OP_SSUB, OP_SADDI, OP_SSHLI, OP_SSHRI: is_scalar_op = 1'b1;
      OP_VLD: begin
        is_load = 1'b1;
        bf16_allowed = 1'b1;
      end
      OP_VST: begin
        is_store = 1'b1;
        bf16_allowed = 1'b1;
      end
      OP_VADD, OP_VSUB, OP_VMUL: begin
        is_pipe_op = 1'b1;
        bf16_allowed = 1'b1;
        uses_va = 1'b1;
        uses_vb = 1'b1;
      end
      OP_VFMA: begin
        is_pipe_op = 1'b1;
        bf16_allowed = 1'b1;
        uses_va = 1'b1;
        uses_vb = 1'b1;
        uses_vc = 1'b1;
      end
      OP_VMIN, OP_VMAX, OP_VCMPLT, OP_VCMPLE, OP_VCMPEQ: begin
        is_pipe_op = 1'b1;
        uses_va = 1'b1;
        uses_vb = 1'b1;
      end
      OP_VSEL: begin
        is_pipe_op = 1'b1;
        uses_va = 1'b1;
        uses_vb = 1'b1;
        uses_vc = 1'b1;
      end
      OP_VBCS, OP_VBCI: is_pipe_op = 1'b1;
      OP_VCVTBF, OP_VCVTF, OP_VEXP2, OP_VRCP, OP_VRSQRT, OP_VRSUM, OP_VRMAX: begin
        is_pipe_op = 1'b1;
        uses_va = 1'b1;
      end
      default: legal_op = 1'b0;
    endcase
  end

  // Scalar registers
  logic [SREGS-1:0][31:0] sreg_q;
  logic [31:0] scalar_a;
  logic [31:0] scalar_b;
  logic [31:0] scalar_result;
  logic scalar_write;
  reg_idx_t scalar_write_index;

  assign scalar_a = sreg_q[instr.ra];
  assign scalar_b = sreg_q[instr.rb];

  always_comb begin
    scalar_write = fire && (is_scalar_op || is_load || is_store);
    scalar_write_index = (is_load || is_store) ? instr.ra : instr.rd;
    case (op)
      OP_SLI:   scalar_result = instr.imm;
      OP_SADD:  scalar_result = scalar_a + scalar_b;
      OP_SSUB:  scalar_result = scalar_a - scalar_b;
      OP_SSHLI: scalar_result = scalar_a << instr.imm[4:0];
      OP_SSHRI: scalar_result = scalar_a >> instr.imm[4:0];
      default:  scalar_result = scalar_a + instr.imm;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sreg_q <= '0;
    end else if (run_start) begin
      for (int unsigned r = 0; r < SREGS; r++) begin
        sreg_q[r] <= (r < czn_pkg::VPU_PARAMS) ? run_param[r] : '0;
      end
    end else if (scalar_write) begin
      sreg_q[scalar_write_index] <= scalar_result;
    end
  end

  // Loops
  loop_t [LOOP_LEVELS-1:0] loop_q;
  logic [1:0] depth_q;
  loop_t [LOOP_LEVELS-1:0] loop_next;
  logic [1:0] depth_next;
  logic [PC_W-1:0] loop_finish;
  logic loop_illegal;
  logic loop_skip;
  logic [PC_W-1:0] advance_from;

  assign loop_finish = pc_q + PC_W'(instr.imm[LOOP_LEN_W-1:0]);
  assign loop_skip   = scalar_a == '0;

  always_comb begin
    loop_illegal = (instr.imm[LOOP_LEN_W-1:0] == '0) || (loop_finish >= PM_END) ||
        (depth_q == 2'd2) || ((depth_q == 2'd1) && (loop_finish > loop_q[0].finish));
  end

  // Next fetch address and loop state. Fetch advances from the instruction it passes on, and a
  // LOOP that issues advances from the end of its body when it skips it. A skipped loop body
  // counts as executed for an enclosing loop that ends at the same instruction.
  always_comb begin
    loop_next = loop_q;
    depth_next = depth_q;
    advance_from = (fire && (op == OP_LOOP)) ? loop_finish : fetch_pc_q;
    next_pc = advance_from + PC_W'(1);
    if ((depth_q == 2'd2) && (advance_from == loop_q[1].finish)) begin
      if (loop_q[1].remaining > 32'd1) begin
        next_pc = loop_q[1].start;
        loop_next[1].remaining = loop_q[1].remaining - 32'd1;
      end else if (advance_from == loop_q[0].finish) begin
        if (loop_q[0].remaining > 32'd1) begin
          next_pc = loop_q[0].start;
          loop_next[0].remaining = loop_q[0].remaining - 32'd1;
          depth_next = 2'd1;
        end else begin
          depth_next = 2'd0;
        end
      end else begin
        depth_next = 2'd1;
      end
    end else if ((depth_q == 2'd1) && (advance_from == loop_q[0].finish)) begin
      if (loop_q[0].remaining > 32'd1) begin
        next_pc = loop_q[0].start;
        loop_next[0].remaining = loop_q[0].remaining - 32'd1;
      end else begin
        depth_next = 2'd0;
      end
    end
    if (fire && (op == OP_LOOP) && !loop_skip) begin
      loop_next = loop_q;
      loop_next[depth_q[0]].start = pc_q + PC_W'(1);
      loop_next[depth_q[0]].finish = loop_finish;
      loop_next[depth_q[0]].remaining = scalar_a;
      depth_next = depth_q + 2'd1;
    end
  end

  // A LOOP restarts fetch after its body or at its first instruction
  assign restart = fire && (op == OP_LOOP);
  assign restart_pc = loop_skip ? next_pc : pc_q + PC_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      depth_q <= '0;
      loop_q  <= '0;
    end else if (run_start) begin
      depth_q <= '0;
    end else if (restart || fetch_move) begin
      depth_q <= depth_next;
      loop_q  <= loop_next;
    end
  end

  // Scoreboard
  logic [VREGS-1:0] busy_q;
  logic [VREGS-1:0] busy_set;
  logic [VREGS-1:0] busy_clear;
  logic register_hazard;

  always_comb begin
    busy_set   = '0;
    busy_clear = '0;
    if (exec_valid || (fire && is_load)) begin
      busy_set[instr.rd] = 1'b1;
    end
    if (exec_release_valid) begin
      busy_clear[exec_release_rd] = 1'b1;
    end
    if (load_release_valid) begin
      busy_clear[load_release_rd] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      busy_q <= (busy_q & ~busy_clear) | busy_set;
    end
  end

  assign register_hazard = busy_q[instr.rd] || (uses_va && busy_q[instr.ra]) ||
      (uses_vb && busy_q[instr.rb]) || (uses_vc && busy_q[instr.rc]);

  // Faults
  logic address_fault;
  logic fault;
  logic at_instruction;

  assign at_instruction = running_q && issue_valid_q && !fault_q;
  assign address_fault = (is_load || is_store) &&
      ((scalar_a[4:0] != '0) || (scalar_a > LAST_VECTOR_ADDR));
  assign fault = at_instruction && (pc_q[PC_W-1] || !legal_op || (instr.bf16 && !bf16_allowed) ||
      ((op == OP_LOOP) && loop_illegal) || address_fault);

  // Issue
  always_comb begin
    hold = exec_seq_busy;
    if (!beat_q) begin
      if ((is_pipe_op || is_store || is_load) && register_hazard) begin
        hold = 1'b1;
      end
      if (is_load && (stores_waiting || !load_push_ready)) begin
        hold = 1'b1;
      end
      if (is_store && (loads_waiting || !store_push_ready)) begin
        hold = 1'b1;
      end
    end
    fire = at_instruction && !fault && !hold && !(is_pipe_op && instr.bf16 && !beat_q);
  end

  assign exec_valid  = at_instruction && !fault && !hold && is_pipe_op;
  assign exec_instr  = instr;
  assign exec_beat   = beat_q;
  assign exec_scalar = scalar_a;
  assign exec_count  = scalar_b;

  // Run state and the issue register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      fault_q <= 1'b0;
      beat_q <= 1'b0;
      issue_valid_q <= 1'b0;
    end else begin
      if (run_start) begin
        running_q <= 1'b1;
        fault_q <= 1'b0;
        beat_q <= 1'b0;
        issue_valid_q <= 1'b0;
      end else begin
        if (fault) begin
          running_q <= 1'b0;
          fault_q   <= 1'b1;
        end else if (fire && (op == OP_END)) begin
          running_q <= 1'b0;
        end
        if (fire) begin
          beat_q <= 1'b0;
        end else if (exec_valid) begin
          beat_q <= 1'b1;
        end
        if (fetch_move) begin
          issue_valid_q <= 1'b1;
        end else if (fire) begin
          issue_valid_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_move) begin
      instr_q <= fetched_instr;
      pc_q <= fetch_pc_q;
    end
  end

  // Fetch state: the memory output holds the word of fetch_pc_q until the next read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_q <= 1'b0;
      fetch_pc_q <= '0;
    end else if (pm_write) begin
      fetch_valid_q <= 1'b0;
    end else if (run_start) begin
      fetch_valid_q <= 1'b1;
      fetch_pc_q <= PC_W'(run_pm_addr);
    end else if (restart) begin
      fetch_valid_q <= 1'b1;
      fetch_pc_q <= restart_pc;
    end else if (fetch_read) begin
      fetch_valid_q <= 1'b1;
      fetch_pc_q <= next_pc;
    end else if (fetch_move) begin
      fetch_valid_q <= 1'b0;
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
