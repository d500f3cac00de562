// Reduction unit: VRSUM and VRMAX over the fixed five-level tree, folded onto five pipelined
// FP32 add and max units (two for level 1, one each for levels 2 and 3, one shared by levels
// 4 and 5). Every op of a reduction runs in a fixed slot counted from the cycle after the
// instruction is taken, so a shift register of taken instructions drives the whole schedule.
// A new reduction can be taken 8 cycles after the last one or 11 and more, so a stream runs at
// one every eighth cycle. The result leaves as one broadcast write.
module czn_vpu_reduce
  import czn_vpu_pkg::*;
  import czn_vpu_func_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              issue_reduce_valid,
    output logic              reduce_issue_ready,
    input  reduce_op_e        issue_reduce_op,
    input  reg_idx_t          issue_reduce_rd,
    input  lanes_t            issue_reduce_data,
    input  logic       [31:0] issue_reduce_count,
    output logic              reduce_write_valid,
    output reg_idx_t          reduce_write_rd,
    output lanes_t            reduce_write_data,
    output logic              reduce_busy
);

  localparam int unsigned SLOTS = REDUCE_WRITE_SLOT + 1;
  localparam int unsigned LEVEL1_OPS = LANES / 2;
  localparam int unsigned LEVEL2_OPS = LANES / 4;
  localparam int unsigned LEVEL3_OPS = LANES / 8;
  localparam int unsigned LEVEL4_OPS = LANES / 16;

  typedef struct packed {
    reduce_op_e op;
    reg_idx_t   rd;
    logic       bank;
  } reduce_tag_t;

  // Capture with the identity in lanes at or above the count
  logic issue_accept;
  lanes_t capture_data_q;
  logic [31:0] identity;
  logic [SLOTS-1:0] slot_valid_q;
  reduce_tag_t [SLOTS-1:0] slot_tag_q;
  logic bank_q;

  // Issue is also held while the last reduction is in slots 8 and 9. Taken 9 or 10 cycles
  // after another, a reduction would run a level 4 op in the level 5 slot of the earlier one
  // on the shared unit.
  localparam int unsigned LEVEL5_DISTANCE = REDUCE_LEVEL5_SLOT - REDUCE_LEVEL4_SLOT;
  localparam int unsigned SHARED_HOLD_FIRST = LEVEL5_DISTANCE - LEVEL4_OPS;
  localparam int unsigned SHARED_HOLD_LAST = LEVEL5_DISTANCE - 1;

  assign issue_accept = issue_reduce_valid && reduce_issue_ready;
  assign reduce_issue_ready = !(|slot_valid_q[REDUCE_INTERVAL-2:0]) &&
      !(|slot_valid_q[SHARED_HOLD_LAST:SHARED_HOLD_FIRST]);
  assign identity = (issue_reduce_op == REDUCE_MAX) ? FP32_NEG_INF : FP32_NEG_ZERO;

  // The data is loaded whenever a new reduction could be taken, because the handshake comes
  // late in the cycle and the data is already stable.
  always_ff @(posedge clk) begin
    if (reduce_issue_ready) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if ((issue_reduce_count[31:5] != '0) || (issue_reduce_count[4:0] > 5'(lane))) begin
          capture_data_q[lane] <= issue_reduce_data[lane];
        end else begin
          capture_data_q[lane] <= identity;
        end
      end
    end
  end

  // Slot shift register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      bank_q <= 1'b0;
    end else begin
      slot_valid_q <= {slot_valid_q[SLOTS-2:0], issue_accept};
      if (issue_accept) begin
        bank_q <= !bank_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_accept) begin
      slot_tag_q[0] <= '{op: issue_reduce_op, rd: issue_reduce_rd, bank: bank_q};
    end
    for (int slot = 1; slot < SLOTS; slot++) begin
      if (slot_valid_q[slot-1]) begin
        slot_tag_q[slot] <= slot_tag_q[slot-1];
      end
    end
  end

  // Active op of each level: at most one reduction is in a level's slots at a time
  logic level1_valid;
  logic level2_valid;
  logic level3_valid;
  logic level4_valid;
  logic level5_valid;
  reduce_op_e level1_op;
  logic level1_bank;
  reduce_op_e level2_op;
  logic level2_bank;
  reduce_op_e level3_op;
  reduce_op_e level4_op;
  logic [2:0] level1_index;
  logic [2:0] level2_index;
  logic [1:0] level3_index;
  logic level4_index;

  always_comb begin
    level1_valid = 1'b0;
    level1_op = slot_tag_q[0].op;
    level1_bank = slot_tag_q[0].bank;
    level1_index = '0;
    for (int slot = 0; slot < REDUCE_INTERVAL; slot++) begin
      if (slot_valid_q[slot]) begin
        level1_valid = 1'b1;
        level1_op = slot_tag_q[slot].op;
        level1_bank = slot_tag_q[slot].bank;
        level1_index = 3'(slot);
      end
    end

    level2_valid = 1'b0;
    level2_op = slot_tag_q[REDUCE_LEVEL2_SLOT].op;
    level2_bank = slot_tag_q[REDUCE_LEVEL2_SLOT].bank;
    level2_index = '0;
    for (int i = 0; i < LEVEL2_OPS; i++) begin
      if (slot_valid_q[REDUCE_LEVEL2_SLOT+i]) begin
        level2_valid = 1'b1;
        level2_op = slot_tag_q[REDUCE_LEVEL2_SLOT+i].op;
        level2_bank = slot_tag_q[REDUCE_LEVEL2_SLOT+i].bank;
        level2_index = 3'(i);
      end
    end

    level3_valid = 1'b0;
    level3_op = slot_tag_q[REDUCE_LEVEL3_SLOT].op;
    level3_index = '0;
    for (int i = 0; i < LEVEL3_OPS; i++) begin
      if (slot_valid_q[REDUCE_LEVEL3_SLOT+i]) begin
        level3_valid = 1'b1;
        level3_op = slot_tag_q[REDUCE_LEVEL3_SLOT+i].op;
        level3_index = 2'(i);
      end
    end

    level4_valid = 1'b0;
    level4_op = slot_tag_q[REDUCE_LEVEL4_SLOT].op;
    level4_index = 1'b0;
    for (int i = 0; i < LEVEL4_OPS; i++) begin
      if (slot_valid_q[REDUCE_LEVEL4_SLOT+i]) begin
        level4_valid = 1'b1;
        level4_op = slot_tag_q[REDUCE_LEVEL4_SLOT+i].op;
        level4_index = 1'(i);
      end
    end
    level5_valid = slot_valid_q[REDUCE_LEVEL5_SLOT];
  end

  // Units and their result tags
  localparam int unsigned UNITS = 5;
  localparam int unsigned LEVEL1_LOW = 0;
  localparam int unsigned LEVEL1_HIGH = 1;
  localparam int unsigned LEVEL2_UNIT = 2;
  localparam int unsigned LEVEL3_UNIT = 3;
  localparam int unsigned LEVEL45_UNIT = 4;

  typedef struct packed {
    logic [2:0] index;
    logic       bank;
    logic       last;
  } unit_tag_t;

  logic [UNITS-1:0] unit_valid;
  reduce_op_e [UNITS-1:0] unit_op;
  logic [UNITS-1:0][31:0] unit_a;
  logic [UNITS-1:0][31:0] unit_b;
  unit_tag_t [UNITS-1:0] unit_tag;
  logic [UNITS-1:0][31:0] unit_result;
  logic [UNITS-1:0] unit_valid_q;
  reduce_op_e [UNITS-1:0] unit_op_q;
  logic [UNITS-1:0][31:0] unit_a_q;
  logic [UNITS-1:0][31:0] unit_b_q;
  unit_tag_t [UNITS-1:0] unit_tag_q;
  logic [UNITS-1:0][REDUCE_ALU_STAGES-1:0] unit_stage_valid_q;
  unit_tag_t [UNITS-1:0][REDUCE_ALU_STAGES-1:0] unit_stage_tag_q;
  logic [UNITS-1:0] unit_out_valid;
  unit_tag_t [UNITS-1:0] unit_out_tag;

  // Level buffers. Level 1 results have two banks, because level 2 of one reduction still
  // reads them while level 1 of the next one writes.
  logic [1:0][LEVEL1_OPS-1:0][31:0] level1_q;
  logic [LEVEL2_OPS-1:0][31:0] level2_q;
  logic [LEVEL3_OPS-1:0][31:0] level3_q;
  logic [LEVEL4_OPS-1:0][31:0] level4_q;

  // Operand selection by slot
  always_comb begin
    unit_valid[LEVEL1_LOW] = level1_valid;
    unit_op[LEVEL1_LOW] = level1_op;
    unit_a[LEVEL1_LOW] = capture_data_q[2*level1_index];
    unit_b[LEVEL1_LOW] = capture_data_q[2*level1_index+LEVEL1_OPS];
    unit_tag[LEVEL1_LOW] = '{index: level1_index, bank: level1_bank, last: 1'b0};

    unit_valid[LEVEL1_HIGH] = level1_valid;
    unit_op[LEVEL1_HIGH] = level1_op;
    unit_a[LEVEL1_HIGH] = capture_data_q[2*level1_index+1];
    unit_b[LEVEL1_HIGH] = capture_data_q[2*level1_index+1+LEVEL1_OPS];
    unit_tag[LEVEL1_HIGH] = '{index: level1_index, bank: level1_bank, last: 1'b0};

    unit_valid[LEVEL2_UNIT] = level2_valid;
    unit_op[LEVEL2_UNIT] = level2_op;
    unit_a[LEVEL2_UNIT] = level1_q[level2_bank][level2_index];
    unit_b[LEVEL2_UNIT] = level1_q[level2_bank][{1'b1, level2_index}];
    unit_tag[LEVEL2_UNIT] = '{index: level2_index, bank: 1'b0, last: 1'b0};

    unit_valid[LEVEL3_UNIT] = level3_valid;
    unit_op[LEVEL3_UNIT] = level3_op;
    unit_a[LEVEL3_UNIT] = level2_q[level3_index];
    unit_b[LEVEL3_UNIT] = level2_q[{1'b1, level3_index}];
    unit_tag[LEVEL3_UNIT] = '{index: 3'(level3_index), bank: 1'b0, last: 1'b0};

    unit_valid[LEVEL45_UNIT] = level4_valid || level5_valid;
    if (level5_valid) begin
      unit_op[LEVEL45_UNIT]  = slot_tag_q[REDUCE_LEVEL5_SLOT].op;
      unit_a[LEVEL45_UNIT]   = level4_q[0];
      unit_b[LEVEL45_UNIT]   = level4_q[1];
      unit_tag[LEVEL45_UNIT] = '{index: 3'd0, bank: 1'b0, last: 1'b1};
    end else begin
      unit_op[LEVEL45_UNIT]  = level4_op;
      unit_a[LEVEL45_UNIT]   = level3_q[level4_index];
      unit_b[LEVEL45_UNIT]   = level3_q[{1'b1, level4_index}];
      unit_tag[LEVEL45_UNIT] = '{index: 3'(level4_index), bank: 1'b0, last: 1'b0};
    end
  end

  for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit
    // Operand register, so that the slot decode and the operand multiplexers have a cycle
    // of their own
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        unit_valid_q[unit] <= 1'b0;
      end else begin
        unit_valid_q[unit] <= unit_valid[unit];
      end
    end

    always_ff @(posedge clk) begin
      if (unit_valid[unit]) begin
        unit_op_q[unit]  <= unit_op[unit];
        unit_a_q[unit]   <= unit_a[unit];
        unit_b_q[unit]   <= unit_b[unit];
        unit_tag_q[unit] <= unit_tag[unit];
      end
    end

    czn_vpu_reduce_alu u_alu (
        .clk         (clk),
        .stage_enable({unit_stage_valid_q[unit][REDUCE_ALU_STAGES-2:0], unit_valid_q[unit]}),
        .alu_op      (unit_op_q[unit]),
        .alu_a       (unit_a_q[unit]),
        .alu_b       (unit_b_q[unit]),
        .alu_result  (unit_result[unit])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        unit_stage_valid_q[unit] <= '0;
      end else begin
        unit_stage_valid_q[unit] <= {
          unit_stage_valid_q[unit][REDUCE_ALU_STAGES-2:0], unit_valid_q[unit]
        };
      end
    end

    always_ff @(posedge clk) begin
      if (unit_valid_q[unit]) begin
        unit_stage_tag_q[unit][0] <= unit_tag_q[unit];
      end
      for (int stage = 1; stage < REDUCE_ALU_STAGES; stage++) begin
        if (unit_stage_valid_q[unit][stage-1]) begin
          unit_stage_tag_q[unit][stage] <= unit_stage_tag_q[unit][stage-1];
        end
      end
    end

    assign unit_out_valid[unit] = unit_stage_valid_q[unit][REDUCE_ALU_STAGES-1];
    assign unit_out_tag[unit]   = unit_stage_tag_q[unit][REDUCE_ALU_STAGES-1];
  end

  // Level results
  always_ff @(posedge clk) begin
    if (unit_out_valid[LEVEL1_LOW]) begin
      level1_q[unit_out_tag[LEVEL1_LOW].bank][2*unit_out_tag[LEVEL1_LOW].index] <=
          unit_result[LEVEL1_LOW];
    end
    if (unit_out_valid[LEVEL1_HIGH]) begin
      level1_q[unit_out_tag[LEVEL1_HIGH].bank][2*unit_out_tag[LEVEL1_HIGH].index+1] <=
          unit_result[LEVEL1_HIGH];
    end
    if (unit_out_valid[LEVEL2_UNIT]) begin
      level2_q[unit_out_tag[LEVEL2_UNIT].index] <= unit_result[LEVEL2_UNIT];
    end
    if (unit_out_valid[LEVEL3_UNIT]) begin
      level3_q[unit_out_tag[LEVEL3_UNIT].index[1:0]] <= unit_result[LEVEL3_UNIT];
    end
    if (unit_out_valid[LEVEL45_UNIT] && !unit_out_tag[LEVEL45_UNIT].last) begin
      level4_q[unit_out_tag[LEVEL45_UNIT].index[0]] <= unit_result[LEVEL45_UNIT];
    end
  end

  // Broadcast write straight from the last unit
  assign reduce_write_valid = slot_valid_q[REDUCE_WRITE_SLOT];
  assign reduce_write_rd = slot_tag_q[REDUCE_WRITE_SLOT].rd;
  assign reduce_write_data = {LANES{unit_result[LEVEL45_UNIT]}};

  assign reduce_busy = |slot_valid_q;

endmodule
