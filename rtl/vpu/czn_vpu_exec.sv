// Vector register file, lane pipeline and step sequencer of the vector unit.
// Issue hands over one vector instruction per cycle. Single-step instructions go straight into
// the 32-lane pipeline, which writes its result a fixed number of cycles later, and BF16
// instructions take two beats. exp2, 1/x, 1/sqrt(x) and the reductions hold issue while the
// sequencer prepares each lane and runs their steps one after the other through the same lanes.
module czn_vpu_exec
  import czn_vpu_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    // Issue
    input  logic            issue_valid,
    // Reserved instruction bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  instr_t          issue_instr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            issue_beat,
    input  logic     [31:0] issue_scalar,
    input  logic     [31:0] issue_count,
    output logic            seq_busy,
    output vreg_t           read_a_data,
    // Scoreboard release
    output logic            vreg_release_valid,
    output reg_idx_t        vreg_release_rd,
    output logic            pipe_empty,
    // Load data
    input  logic            load_write_valid,
    input  reg_idx_t        load_write_rd,
    input  vreg_t           load_write_data
);

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_NORMALIZE,
    SEQ_PREP,
    SEQ_SEND,
    SEQ_WAIT
  } seq_state_e;

  localparam int unsigned CTL_STAGES = FMA_STAGES + 1;

  // Register file
  vreg_t vreg_q[VREGS];
  vreg_t read_b_data;
  vreg_t read_c_data;
  reg_idx_t read_a_index;

  assign read_a_index = (opcode_e'(issue_instr.op) == OP_VST) ? issue_instr.rd : issue_instr.ra;
  assign read_a_data  = vreg_q[read_a_index];
  assign read_b_data  = vreg_q[issue_instr.rb];
  assign read_c_data  = vreg_q[issue_instr.rc];

  // Single-step operands
  uop_t issue_uop;
  lanes_t issue_a;
  lanes_t issue_b;
  lanes_t issue_c;
  logic issue_sequenced;
  seq_op_e issue_seq_op;

  function automatic logic [31:0] fp32_lane(vreg_t value, int unsigned lane);
    return value[32*lane+:32];
  endfunction

  function automatic logic [31:0] bf16_lane(vreg_t value, int unsigned lane);
    return {value[16*lane+:16], 16'b0};
  endfunction

  always_comb begin
    issue_uop = '0;
    issue_uop.kind = KIND_FMA;
    issue_uop.dest = DEST_VREG;
    issue_uop.mode = WRITE_FULL;
    issue_uop.rd = issue_instr.rd;
    issue_uop.last = 1'b1;
    issue_sequenced = 1'b0;
    issue_seq_op = SEQ_RSUM;
    for (int unsigned i = 0; i < LANES; i++) begin
      if (issue_instr.bf16) begin
        issue_a[i] = bf16_lane(read_a_data, LANES * 32'(issue_beat) + i);
        issue_b[i] = bf16_lane(read_b_data, LANES * 32'(issue_beat) + i);
        issue_c[i] = bf16_lane(read_c_data, LANES * 32'(issue_beat) + i);
      end else begin
        issue_a[i] = fp32_lane(read_a_data, i);
        issue_b[i] = fp32_lane(read_b_data, i);
        issue_c[i] = fp32_lane(read_c_data, i);
      end
    end

    case (opcode_e'(issue_instr.op))
      OP_VADD, OP_VSUB: begin
        for (int unsigned i = 0; i < LANES; i++) begin
          issue_c[i] = issue_b[i] ^ {opcode_e'(issue_instr.op) == OP_VSUB, 31'b0};
          issue_b[i] = FP32_ONE;
        end
      end
      OP_VMUL: begin
        for (int unsigned i = 0; i < LANES; i++) begin
          issue_c[i] = FP32_NEG_ZERO;
        end
      end
      OP_VMIN:   issue_uop.kind = KIND_MIN;
      OP_VMAX:   issue_uop.kind = KIND_MAX;
      OP_VCMPLT: issue_uop.kind = KIND_CMPLT;
      OP_VCMPLE: issue_uop.kind = KIND_CMPLE;
      OP_VCMPEQ: issue_uop.kind = KIND_CMPEQ;
      OP_VSEL:   issue_uop.kind = KIND_SEL;
      OP_VBCS, OP_VBCI: begin
        issue_uop.kind = KIND_MOVE;
        for (int unsigned i = 0; i < LANES; i++) begin
          issue_a[i] = (opcode_e'(issue_instr.op) == OP_VBCS) ? issue_scalar : issue_instr.imm;
        end
      end
      OP_VCVTBF: begin
        issue_uop.bf16 = 1'b1;
        issue_uop.mode = WRITE_PACK_LOW;
        for (int unsigned i = 0; i < LANES; i++) begin
          issue_b[i] = FP32_ONE;
          issue_c[i] = FP32_NEG_ZERO;
        end
      end
      OP_VCVTF: begin
        issue_uop.kind = KIND_CANON;
        for (int unsigned i = 0; i < LANES; i++) begin
          issue_a[i] = bf16_lane(read_a_data, LANES * 32'(issue_instr.imm[0]) + i);
        end
      end
      OP_VEXP2: begin
        issue_sequenced = 1'b1;
        issue_seq_op = SEQ_EXP2;
      end
      OP_VRCP: begin
        issue_sequenced = 1'b1;
        issue_seq_op = SEQ_RCP;
      end
      OP_VRSQRT: begin
        issue_sequenced = 1'b1;
        issue_seq_op = SEQ_RSQRT;
      end
      OP_VRSUM: begin
        issue_sequenced = 1'b1;
        issue_seq_op = SEQ_RSUM;
      end
      OP_VRMAX: begin
        issue_sequenced = 1'b1;
        issue_seq_op = SEQ_RMAX;
      end
      default: begin
      end
    endcase

    if (issue_instr.bf16) begin
      issue_uop.bf16 = 1'b1;
      issue_uop.mode = issue_beat ? WRITE_HALF_HIGH : WRITE_HALF_LOW;
      issue_uop.last = issue_beat;
    end
    issue_uop.valid = issue_valid && !issue_sequenced;
  end

  // Sequencer state
  seq_state_e seq_state_q;
  seq_op_e seq_op_q;
  reg_idx_t seq_rd_q;
  logic [3:0] seq_step_q;
  logic [31:0] seq_count_q;
  lanes_t seq_source_q;
  logic [3:0] seq_steps;
  seq_step_t seq_plan;
  logic seq_start;
  logic seq_step_done;

  lanes_t lane_argument_q;
  lanes_t lane_temp0_q;
  lanes_t lane_temp1_q;
  scale_t [LANES-1:0] lane_scale_q;
  logic [LANES-1:0] lane_negate_q;
  logic [LANES-1:0] lane_special_q;
  lanes_t lane_special_value_q;

  assign seq_start = issue_valid && issue_sequenced;
  assign seq_busy  = seq_state_q != SEQ_IDLE;

  czn_vpu_seq u_seq (
      .op   (seq_op_q),
      .step (seq_step_q),
      .steps(seq_steps),
      .plan (seq_plan)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state_q <= SEQ_IDLE;
      seq_step_q  <= '0;
    end else begin
      case (seq_state_q)
        SEQ_IDLE: begin
          if (seq_start) begin
            seq_state_q <= SEQ_NORMALIZE;
          end
        end
        SEQ_NORMALIZE: begin
          seq_state_q <= SEQ_PREP;
        end
        SEQ_PREP: begin
          seq_state_q <= SEQ_SEND;
          seq_step_q  <= '0;
        end
        SEQ_SEND: begin
          seq_state_q <= SEQ_WAIT;
        end
        default: begin
          if (seq_step_done) begin
            if (seq_step_q == seq_steps - 4'd1) begin
              seq_state_q <= SEQ_IDLE;
            end else begin
              seq_state_q <= SEQ_SEND;
              seq_step_q  <= seq_step_q + 4'd1;
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (seq_start) begin
      seq_op_q <= issue_seq_op;
      seq_rd_q <= issue_instr.rd;
      seq_count_q <= issue_count;
      for (int unsigned i = 0; i < LANES; i++) begin
        seq_source_q[i] <= fp32_lane(read_a_data, i);
      end
    end
  end

  // Lane preparation
  lanes_t prep_argument;
  lanes_t prep_seed;
  scale_t [LANES-1:0] prep_scale;
  logic [LANES-1:0] prep_negate;
  logic [LANES-1:0] prep_special;
  lanes_t prep_special_value;

  normal_t [LANES-1:0] lane_normal_q;

  always_ff @(posedge clk) begin
    if (seq_state_q == SEQ_NORMALIZE) begin
      for (int unsigned i = 0; i < LANES; i++) begin
        lane_normal_q[i] <= normalize(seq_source_q[i]);
      end
    end
  end

  for (genvar i = 0; i < LANES; i++) begin : g_prep
    czn_vpu_prep u_prep (
        .op               (seq_op_q),
        .x                (seq_source_q[i]),
        .normal_fraction  (lane_normal_q[i].fraction),
        .unbiased_exponent(lane_normal_q[i].exponent),
        .argument         (prep_argument[i]),
        .seed             (prep_seed[i]),
        .scale            (prep_scale[i]),
        .negate           (prep_negate[i]),
        .special          (prep_special[i]),
        .special_value    (prep_special_value[i])
    );
  end

  // Sequencer step operands
  uop_t seq_uop;
  lanes_t seq_a;
  lanes_t seq_b;
  lanes_t seq_c;
  scale_t [LANES-1:0] seq_scale;

  function automatic logic [31:0] step_operand(source_e source, int unsigned lane,
                                               logic [2:0] coeff, logic [2:0] shift_log,
                                               lanes_t argument, lanes_t temp0, lanes_t temp1);
    logic [4:0] shifted_lane;
    shifted_lane = 5'(lane + (32'd1 << shift_log));
    case (source)
      SRC_ARGUMENT: return argument[lane];
      SRC_TEMP0: return temp0[lane];
      SRC_TEMP1: return temp1[lane];
      SRC_TEMP0_SHIFTED: return temp0[shifted_lane];
      SRC_TEMP0_FIRST: return temp0[0];
      SRC_ONE: return FP32_ONE;
      SRC_NEG_ZERO: return FP32_NEG_ZERO;
      SRC_SHIFTER: return EXP2_SHIFTER;
      SRC_NEG_SHIFTER: return EXP2_SHIFTER ^ FP32_NEG_ZERO;
      SRC_COEFF_FIRST: return EXP2_COEFF[0];
      SRC_COEFF: return (coeff < 3'd6) ? EXP2_COEFF[coeff] : '0;
      default: return '0;
    endcase
  endfunction

  always_comb begin
    seq_uop = '0;
    seq_uop.valid = seq_state_q == SEQ_SEND;
    seq_uop.kind = seq_plan.kind;
    seq_uop.dest = seq_plan.dest;
    seq_uop.mode = WRITE_FULL;
    seq_uop.rd = seq_rd_q;
    seq_uop.last = seq_plan.dest == DEST_VREG;
    seq_uop.seq = 1'b1;
    seq_uop.special = seq_plan.dest == DEST_VREG;
    seq_uop.capture_scale = seq_plan.capture_scale;
    for (int unsigned i = 0; i < LANES; i++) begin
      seq_a[i] = step_operand(
        seq_plan.a,
        i,
        seq_plan.coeff,
        seq_plan.shift_log,
        lane_argument_q,
        lane_temp0_q,
        lane_temp1_q
      ) ^ {seq_plan.a_negate, 31'b0};
      seq_b[i] = step_operand(
        seq_plan.b,
        i,
        seq_plan.coeff,
        seq_plan.shift_log,
        lane_argument_q,
        lane_temp0_q,
        lane_temp1_q
      );
      seq_c[i] = step_operand(
        seq_plan.c,
        i,
        seq_plan.coeff,
        seq_plan.shift_log,
        lane_argument_q,
        lane_temp0_q,
        lane_temp1_q
      );
      case (seq_plan.scale)
        STEP_SCALE_HALF: seq_scale[i] = -scale_t'(1);
        STEP_SCALE_LANE: seq_scale[i] = lane_scale_q[i];
        default: seq_scale[i] = '0;
      endcase
    end
  end

  // Lane pipeline
  uop_t [CTL_STAGES-1:0] ctl_q;
  lanes_t pipe_a_q;
  lanes_t pipe_b_q;
  lanes_t pipe_c_q;
  scale_t [LANES-1:0] pipe_scale_q;
  lanes_t lane_result;
  logic [FMA_STAGES-1:0] stage_enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_q <= '0;
    end else begin
      ctl_q[0] <= seq_uop.valid ? seq_uop : issue_uop;
      for (int unsigned s = 1; s < CTL_STAGES; s++) begin
        ctl_q[s] <= ctl_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seq_uop.valid) begin
      pipe_a_q <= seq_a;
      pipe_b_q <= seq_b;
      pipe_c_q <= seq_c;
      pipe_scale_q <= seq_scale;
    end else if (issue_uop.valid) begin
      pipe_a_q <= issue_a;
      pipe_b_q <= issue_b;
      pipe_c_q <= issue_c;
      pipe_scale_q <= '0;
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
        .scale       (pipe_scale_q[i]),
        .result      (lane_result[i])
    );
  end

  // Write-back
  // The lane kind and precision matter only where a step enters the lanes
  /* verilator lint_off UNUSEDSIGNAL */
  uop_t write_uop;
  /* verilator lint_on UNUSEDSIGNAL */
  lanes_t write_lanes;
  vreg_t write_value;
  logic [1:0] write_half_enable;

  assign write_uop = ctl_q[CTL_STAGES-1];
  assign seq_step_done = write_uop.valid && write_uop.seq;

  always_comb begin
    for (int unsigned i = 0; i < LANES; i++) begin
      if (write_uop.special && lane_special_q[i]) begin
        write_lanes[i] = lane_special_value_q[i];
      end else if (write_uop.special) begin
        write_lanes[i] = lane_result[i] ^ {lane_negate_q[i], 31'b0};
      end else begin
        write_lanes[i] = lane_result[i];
      end
    end
    write_value = '0;
    write_half_enable = 2'b11;
    case (write_uop.mode)
      WRITE_HALF_LOW, WRITE_HALF_HIGH, WRITE_PACK_LOW: begin
        for (int unsigned i = 0; i < LANES; i++) begin
          write_value[16*i+:16] = write_lanes[i][31:16];
          write_value[512+16*i+:16] = write_lanes[i][31:16];
        end
        if (write_uop.mode == WRITE_PACK_LOW) begin
          write_value[1023:512] = '0;
        end else begin
          write_half_enable = (write_uop.mode == WRITE_HALF_HIGH) ? 2'b10 : 2'b01;
        end
      end
      default: begin
        write_value = write_lanes;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    for (int unsigned r = 0; r < VREGS; r++) begin
      if (write_uop.valid && (write_uop.dest == DEST_VREG) && (write_uop.rd == reg_idx_t'(r))) begin
        if (write_half_enable[0]) begin
          vreg_q[r][511:0] <= write_value[511:0];
        end
        if (write_half_enable[1]) begin
          vreg_q[r][1023:512] <= write_value[1023:512];
        end
      end else if (load_write_valid && (load_write_rd == reg_idx_t'(r))) begin
        vreg_q[r] <= load_write_data;
      end
    end
  end

  assign vreg_release_valid = write_uop.valid && (write_uop.dest == DEST_VREG) && write_uop.last;
  assign vreg_release_rd = write_uop.rd;

  // Lane temporaries
  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < LANES; i++) begin
      if (seq_state_q == SEQ_PREP) begin
        lane_argument_q[i] <= prep_argument[i];
        lane_scale_q[i] <= prep_scale[i];
        lane_negate_q[i] <= prep_negate[i];
        lane_special_q[i] <= prep_special[i];
        lane_special_value_q[i] <= prep_special_value[i];
        if (seq_op_q == SEQ_RSUM) begin
          lane_temp0_q[i] <= (seq_count_q > 32'(i)) ? seq_source_q[i] : FP32_NEG_ZERO;
        end else if (seq_op_q == SEQ_RMAX) begin
          lane_temp0_q[i] <= (seq_count_q > 32'(i)) ? seq_source_q[i] : FP32_NEG_INF;
        end else begin
          lane_temp0_q[i] <= prep_seed[i];
        end
      end else if (write_uop.valid && (write_uop.dest == DEST_TEMP0)) begin
        lane_temp0_q[i] <= lane_result[i];
      end
      if (write_uop.valid && (write_uop.dest == DEST_TEMP1)) begin
        lane_temp1_q[i] <= lane_result[i];
      end
      if (write_uop.valid && write_uop.capture_scale) begin
        lane_scale_q[i] <= scale_t'(signed'({1'b0, lane_result[i][22:0]}) - 24'sd4194304);
      end
    end
  end

  // Drain detection
  always_comb begin
    pipe_empty = !seq_busy;
    for (int unsigned s = 0; s < CTL_STAGES; s++) begin
      if (ctl_q[s].valid) begin
        pipe_empty = 1'b0;
      end
    end
  end

endmodule
