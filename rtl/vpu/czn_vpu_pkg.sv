// Instruction set and internal buses of the vector unit
package czn_vpu_pkg;

  localparam int unsigned LANES = 32;
  localparam int unsigned VREGS = 16;
  localparam int unsigned SREGS = 16;
  localparam int unsigned REG_IDX_W = 4;
  localparam int unsigned VREG_W = 1024;
  localparam int unsigned VREG_BYTES = VREG_W / 8;
  localparam int unsigned PC_W = czn_pkg::VPU_PM_ADDR_W + 1;
  localparam int unsigned LOOP_LEN_W = 10;
  localparam int unsigned SCALE_W = 12;
  localparam int unsigned FMA_STAGES = 9;
  localparam int unsigned PM_WORDS = czn_pkg::VPU_PM_DEPTH / 4;
  localparam int unsigned PM_WORD_ADDR_W = $clog2(PM_WORDS);
  localparam int unsigned FETCH_QUEUE_DEPTH = 2;
  localparam int unsigned FETCH_COUNT_W = $clog2(FETCH_QUEUE_DEPTH + 1);
  // Read tags held from the request register to the grant pulse, and the count of writes
  // pushed and not yet granted (at most two queued in the scratchpad and one awaiting its pulse)
  localparam int unsigned READ_TAG_DEPTH = 4;
  localparam int unsigned READ_TAG_COUNT_W = $clog2(READ_TAG_DEPTH + 1);
  localparam int unsigned WRITE_COUNT_W = 3;

  typedef logic [VREG_W-1:0] vreg_t;
  typedef logic [LANES-1:0][31:0] lanes_t;
  typedef logic [REG_IDX_W-1:0] reg_idx_t;
  typedef logic signed [SCALE_W-1:0] scale_t;

  // FP32 constants
  localparam logic [31:0] FP32_ONE = 32'h3F80_0000;
  localparam logic [31:0] FP32_NEG_ZERO = 32'h8000_0000;
  localparam logic [31:0] FP32_POS_INF = 32'h7F80_0000;
  localparam logic [31:0] FP32_NEG_INF = 32'hFF80_0000;

  typedef enum logic [7:0] {
    OP_NOP = 8'h00,
    OP_END = 8'h01,
    OP_LOOP = 8'h02,
    OP_SLI = 8'h08,
    OP_SADD = 8'h09,
    OP_SSUB = 8'h0A,
    OP_SADDI = 8'h0B,
    OP_SSHLI = 8'h0C,
    OP_SSHRI = 8'h0D,
    OP_VLD = 8'h10,
    OP_VST = 8'h11,
    OP_VADD = 8'h20,
    OP_VSUB = 8'h21,
    OP_VMUL = 8'h22,
    OP_VFMA = 8'h23,
    OP_VMIN = 8'h24,
    OP_VMAX = 8'h25,
    OP_VCMPLT = 8'h26,
    OP_VCMPLE = 8'h27,
    OP_VCMPEQ = 8'h28,
    OP_VSEL = 8'h29,
    OP_VBCS = 8'h2A,
    OP_VBCI = 8'h2B,
    OP_VCVTBF = 8'h30,
    OP_VCVTF = 8'h31,
    OP_VEXP2 = 8'h38,
    OP_VRCP = 8'h39,
    OP_VRSQRT = 8'h3A,
    OP_VRSUM = 8'h40,
    OP_VRMAX = 8'h41
  } opcode_e;

  typedef struct packed {
    logic [31:0] imm;
    reg_idx_t    rc;
    reg_idx_t    rb;
    reg_idx_t    ra;
    reg_idx_t    rd;
    logic [6:0]  reserved;
    logic        bf16;
    logic [7:0]  op;
  } instr_t;

  // Lane operation kinds
  typedef enum logic [3:0] {
    KIND_FMA,
    KIND_MIN,
    KIND_MAX,
    KIND_CMPLT,
    KIND_CMPLE,
    KIND_CMPEQ,
    KIND_SEL,
    KIND_MOVE,
    KIND_CANON,
    KIND_CVTBF
  } kind_e;

  // Function and reduction unit operations
  typedef enum logic [1:0] {
    FUNC_EXP2,
    FUNC_RCP,
    FUNC_RSQRT
  } func_op_e;

  typedef enum logic {
    REDUCE_SUM,
    REDUCE_MAX
  } reduce_op_e;

  // Control that travels down the lane pipeline beside the operands
  typedef struct packed {
    logic     valid;
    kind_e    kind;
    logic     bf16;
    reg_idx_t rd;
  } uop_t;

  // Load queued for the read port
  typedef struct packed {
    czn_pkg::spm_waddr_t base;
    logic [1:0]          offset;
    reg_idx_t            rd;
    logic [31:0]         count;
    logic                bf16;
  } load_cmd_t;

  // Store queued for the write port
  typedef struct packed {
    czn_pkg::spm_waddr_t   base;
    logic [1:0]            offset;
    logic [VREG_BYTES-1:0] mask;
    vreg_t                 data;
  } store_cmd_t;

  // Load response slot, in grant order
  typedef enum logic [1:0] {
    PART_WHOLE,
    PART_FIRST,
    PART_SECOND,
    PART_PROGRAM
  } part_e;

  typedef struct packed {
    part_e                     part;
    logic [1:0]                offset;
    reg_idx_t                  rd;
    logic [31:0]               count;
    logic                      bf16;
    logic [PM_WORD_ADDR_W-1:0] pm_word;
  } load_tag_t;

  function automatic logic [31:0] elem_store_bytes(czn_pkg::czn_build_e build);
    return 32'(czn_pkg::build_elem_banks(build)) * 32'(czn_pkg::build_elem_bank_words(build)) *
        32'(czn_pkg::SPM_WORD_BYTES);
  endfunction

  // Classes of an FP32 value, whatever its sign
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic fp32_is_nan(logic [31:0] value);
    return (value[30:23] == 8'hFF) && (value[22:0] != '0);
  endfunction

  function automatic logic fp32_is_inf(logic [31:0] value);
    return (value[30:23] == 8'hFF) && (value[22:0] == '0);
  endfunction

  function automatic logic fp32_is_zero(logic [31:0] value);
    return value[30:0] == '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Byte enables of the first count lanes of a vector
  function automatic logic [VREG_BYTES-1:0] lane_bytes(logic [31:0] count, logic bf16);
    logic [VREG_BYTES-1:0] mask;
    for (int unsigned b = 0; b < VREG_BYTES; b++) begin
      if (bf16) begin
        mask[b] = count > 32'(b / 2);
      end else begin
        mask[b] = count > 32'(b / 4);
      end
    end
    return mask;
  endfunction

endpackage
