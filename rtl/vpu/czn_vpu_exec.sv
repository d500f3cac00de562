// Vector register file and lane pipeline of the vector unit.
// Issue hands over at most one lane instruction per cycle, and it goes straight into the
// 32 lanes, which write the result ten cycles later. The register file has a write port for
// the lanes, the load queue, the function unit and the reduction unit, and the scoreboard in
// issue keeps them on different registers.
module czn_vpu_exec
  import czn_vpu_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    // Issue
    input  logic            issue_present,
    input  logic            issue_valid,
    // Reserved instruction bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  instr_t          issue_instr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [31:0] issue_scalar,
    output vreg_t           read_a_data,
    // Lane write
    output logic            lane_write_valid,
    output reg_idx_t        lane_write_rd,
    output logic            pipe_empty,
    // Other write ports
    input  logic            load_write_valid,
    input  reg_idx_t        load_write_rd,
    input  vreg_t           load_write_data,
    input  logic            func_write_valid,
    input  reg_idx_t        func_write_rd,
    input  lanes_t          func_write_data,
    input  logic            reduce_write_valid,
    input  reg_idx_t        reduce_write_rd,
    input  lanes_t          reduce_write_data
);

  localparam int unsigned CTL_STAGES = FMA_STAGES + 1;
  localparam logic [31:0] BF16_PAIR_ONE = 32'h3F80_3F80;
  localparam logic [31:0] BF16_PAIR_SIGN = 32'h8000_8000;

  // Register file
  vreg_t vreg_q[VREGS];
  vreg_t read_b_data;
  vreg_t read_c_data;
  reg_idx_t read_a_index;
  opcode_e op;

  assign op = opcode_e'(issue_instr.op);
  assign read_a_index = (op == OP_VST) ? issue_instr.rd : issue_instr.ra;
  assign read_a_data = vreg_q[read_a_index];
  assign read_b_data = vreg_q[issue_instr.rb];
  assign read_c_data = vreg_q[issue_instr.rc];

  // Lane operands
  uop_t issue_uop;
  lanes_t issue_a;
  lanes_t issue_b;
  lanes_t issue_c;
  logic [31:0] sign_flip;
  logic [31:0] broadcast;
  lanes_t va;
  lanes_t vb;
  lanes_t vc;

  assign va = read_a_data;
  assign vb = read_b_data;
  assign vc = read_c_data;
  assign sign_flip = issue_instr.bf16 ? BF16_PAIR_SIGN : FP32_NEG_ZERO;

  always_comb begin
    broadcast = (op == OP_VBCS) ? issue_scalar : issue_instr.imm;
    if (issue_instr.bf16) begin
      broadcast = {broadcast[15:0], broadcast[15:0]};
    end
  end

  always_comb begin
    issue_uop = '0;
    issue_uop.valid = issue_valid;
    issue_uop.kind = KIND_FMA;
    issue_uop.rd = issue_instr.rd;
    issue_a = va;
    issue_b = vb;
    issue_c = vc;

    case (op)
      OP_VADD, OP_VSUB: begin
        issue_uop.bf16 = issue_instr.bf16;
        for (int unsigned i = 0; i < LANES; i++) begin
          issue_c[i] = vb[i] ^ ((op == OP_VSUB) ? sign_flip : '0);
          issue_b[i] = issue_instr.bf16 ? BF16_PAIR_ONE : FP32_ONE;
        end
      end
      OP_VMUL: begin
        issue_uop.bf16 = issue_instr.bf16;
        for (int unsigned i = 0; i < LANES; i++) begin
          issue_c[i] = sign_flip;
        end
      end
      OP_VFMA: issue_uop.bf16 = issue_instr.bf16;
      OP_VMIN: begin
        issue_uop.kind = KIND_MIN;
        issue_uop.bf16 = issue_instr.bf16;
      end
      OP_VMAX: begin
        issue_uop.kind = KIND_MAX;
        issue_uop.bf16 = issue_instr.bf16;
      end
      OP_VCMPLT: begin
        issue_uop.kind = KIND_CMPLT;
        issue_uop.bf16 = issue_instr.bf16;
      end
      OP_VCMPLE: begin
        issue_uop.kind = KIND_CMPLE;
        issue_uop.bf16 = issue_instr.bf16;
      end
      OP_VCMPEQ: begin
        issue_uop.kind = KIND_CMPEQ;
        issue_uop.bf16 = issue_instr.bf16;
      end
      OP_VSEL: issue_uop.kind = KIND_SEL;
      OP_VBCS, OP_VBCI: begin
        issue_uop.kind = KIND_MOVE;
        for (int unsigned i = 0; i < LANES; i++) begin
          issue_a[i] = broadcast;
        end
      end
      // Lane i rounds the FP32 values of BF16 lanes 2i and 2i + 1, from va for the lower half
      // of the result and from vb (or zero) for the upper half
      OP_VCVTBF: begin
        issue_uop.kind = KIND_CVTBF;
        for (int unsigned i = 0; i < LANES / 2; i++) begin
          issue_a[i] = va[2*i];
          issue_b[i] = va[2*i+1];
          issue_a[LANES/2+i] = issue_instr.bf16 ? vb[2*i] : '0;
          issue_b[LANES/2+i] = issue_instr.bf16 ? vb[2*i+1] : '0;
        end
      end
      OP_VCVTF: begin
        issue_uop.kind = KIND_CANON;
        for (int unsigned i = 0; i < LANES; i++) begin
          issue_a[i] = {read_a_data[16*(LANES*32'(issue_instr.imm[0])+i)+:16], 16'b0};
        end
      end
      default: begin
      end
    endcase
  end

  // Lane pipeline. The operands load whenever a lane instruction waits at issue, so the
  // enable of these wide registers does not wait for the issue decision. The stage-1
  // registers take them only behind a valid control word.
  uop_t [CTL_STAGES-1:0] ctl_q;
  lanes_t pipe_a_q;
  lanes_t pipe_b_q;
  lanes_t pipe_c_q;
  lanes_t lane_result;
  logic [FMA_STAGES-1:0] stage_enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_q <= '0;
    end else begin
      ctl_q[0] <= issue_uop;
      for (int unsigned s = 1; s < CTL_STAGES; s++) begin
        ctl_q[s] <= ctl_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_present) begin
      pipe_a_q <= issue_a;
      pipe_b_q <= issue_b;
      pipe_c_q <= issue_c;
    end
  end

  for (genvar s = 0; s < FMA_STAGES; s++) begin : g_enable
    assign stage_enable[s] = ctl_q[s].valid;
  end

  for (genvar i = 0; i < LANES; i++) begin : g_lane
    czn_vpu_lane u_lane (
        .clk         (clk),
        .stage_enable(stage_enable),
        .kind        (ctl_q[0].kind),
        .bf16        (ctl_q[0].bf16),
        .a           (pipe_a_q[i]),
        .b           (pipe_b_q[i]),
        .c           (pipe_c_q[i]),
        .result      (lane_result[i])
    );
  end

  // Write ports, never two on one register
  assign lane_write_valid = ctl_q[CTL_STAGES-1].valid;
  assign lane_write_rd = ctl_q[CTL_STAGES-1].rd;

  always_ff @(posedge clk) begin
    for (int unsigned r = 0; r < VREGS; r++) begin
      if (lane_write_valid && (lane_write_rd == reg_idx_t'(r))) begin
        vreg_q[r] <= lane_result;
      end else if (load_write_valid && (load_write_rd == reg_idx_t'(r))) begin
        vreg_q[r] <= load_write_data;
      end else if (func_write_valid && (func_write_rd == reg_idx_t'(r))) begin
        vreg_q[r] <= func_write_data;
      end else if (reduce_write_valid && (reduce_write_rd == reg_idx_t'(r))) begin
        vreg_q[r] <= reduce_write_data;
      end
    end
  end

  // Drain detection
  always_comb begin
    pipe_empty = 1'b1;
    for (int unsigned s = 0; s < CTL_STAGES; s++) begin
      if (ctl_q[s].valid) begin
        pipe_empty = 1'b0;
      end
    end
  end

endmodule
