// Types of the function and reduction units
package czn_vpu_func_pkg;

  localparam logic [31:0] FP32_CANONICAL_NAN = 32'h7FC0_0000;

  localparam int unsigned FUNC_PIPES = 8;
  localparam int unsigned FUNC_GROUPS = czn_vpu_pkg::LANES / FUNC_PIPES;
  localparam int unsigned FUNC_STAGES = 10;
  localparam int unsigned TABLE_ADDR_W = 9;
  localparam int unsigned C0_W = 31;
  localparam int unsigned C1_W = 25;
  localparam int unsigned C2_W = 17;
  localparam int unsigned STEP_W = 24;
  localparam int unsigned SQUARE_W = 16;
  localparam int unsigned POLY_W = 32;
  localparam int unsigned FUNC_EXP_W = 10;
  localparam int unsigned EXP2_FIXED_W = 40;
  localparam int unsigned EXP2_FRAC_W = 31;

  // Table rows of each function
  localparam logic [TABLE_ADDR_W-1:0] RSQRT_BASE = 9'd128;
  localparam logic [TABLE_ADDR_W-1:0] EXP2_BASE = 9'd384;

  typedef logic [TABLE_ADDR_W-1:0] func_table_addr_t;
  typedef logic signed [FUNC_EXP_W-1:0] func_exp_t;

  typedef struct packed {
    logic [C0_W-1:0]        c0;
    logic signed [C1_W-1:0] c1;
    logic signed [C2_W-1:0] c2;
  } func_coeff_t;

  // Reduction schedule, in cycles after the one that takes the instruction. An op is selected
  // in its slot and enters its unit from an operand register in the next cycle.
  localparam int unsigned REDUCE_INTERVAL = 8;
  localparam int unsigned REDUCE_ALU_STAGES = 5;
  localparam int unsigned REDUCE_UNIT_LATENCY = REDUCE_ALU_STAGES + 1;
  localparam int unsigned REDUCE_LEVEL2_SLOT = 11;
  localparam int unsigned REDUCE_LEVEL3_SLOT = 22;
  localparam int unsigned REDUCE_LEVEL4_SLOT = 31;
  localparam int unsigned REDUCE_LEVEL5_SLOT = 41;
  localparam int unsigned REDUCE_WRITE_SLOT = REDUCE_LEVEL5_SLOT + REDUCE_UNIT_LATENCY;

endpackage
