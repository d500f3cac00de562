// Accumulator widths, stage records and the BF16 conversion
package czn_acc_pkg;

  localparam int unsigned SIG_W = czn_pkg::DPE_SUM_W;
  // Carry bit, significand, then guard, round and sticky
  localparam int unsigned WIN_W = SIG_W + 4;
  localparam int unsigned EXP_W = 13;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned PIPES = 2;
  localparam int unsigned TILE_BUFFERS = 2;
  // Accumulator sources: the four slots, then the start value of a tile
  localparam int unsigned SOURCES = SLOTS + 1;
  localparam int unsigned ROW_W = $clog2(czn_pkg::TILE_ROWS_MAX);
  localparam int unsigned BIT_COUNT_W = $clog2(SIG_W + 1);
  // Alignment shifts saturate at 127
  localparam int unsigned SHIFT_W = 7;
  localparam int unsigned BOUND_W = 9;
  // Trailing-zero count given to a zero sum, past every alignment shift
  localparam logic [BIT_COUNT_W-1:0] TRAILING_ZERO_SUM = '1;

  // Exponents inside the loop carry the FP32 bias, so an accumulator's
  // exponent is its exponent field and the smallest normal exponent is 1
  localparam int unsigned EXP_BIAS = 127;
  localparam logic signed [EXP_W-1:0] EXP_FIELD_MAX = 13'sd254;
  // A zero block sum gets an exponent below every accumulator so that
  // alignment never shifts the accumulator.
  localparam logic signed [EXP_W-1:0] EXP_ZERO_SUM = -13'sd1024;

  typedef logic [czn_pkg::TILE_TAG_W-1:0] tile_tag_t;
  typedef logic [ROW_W-1:0] tile_row_t;

  typedef enum logic [1:0] {
    TILE_FREE  = 2'd0,
    TILE_FILL  = 2'd1,
    TILE_READY = 2'd2,
    TILE_WRITE = 2'd3
  } tile_state_e;

  // Block control carried by every stage, with valid kept beside it
  typedef struct packed {
    logic [1:0] slot;
    logic       first;
    logic       last;
    tile_tag_t  tile;
  } acc_ctrl_t;

  typedef struct packed {
    logic is_nan;
    logic is_inf;
    logic inf_neg;
  } acc_flags_t;

  // Block sum as sign and magnitude
  typedef struct packed {
    acc_ctrl_t                            ctrl;
    acc_flags_t                           flags;
    logic                                 sign;
    logic                                 zero;
    logic [SIG_W-1:0]                     magnitude;
    logic [BIT_COUNT_W-1:0]               trailing;
    logic signed [czn_pkg::DPE_EXP_W-1:0] exp;
  } acc_magnitude_t;

  // Alignment terms that depend on the block exponent alone. Each bound is
  // that exponent plus a constant, clamped to 0..256, so alignment compares
  // it with the accumulator's 8-bit exponent instead of subtracting.
  typedef struct packed {
    // Accumulator is the larger operand at or above this exponent
    logic [BOUND_W-1:0] acc_larger;
    // Block shift saturates at or above this exponent
    logic [BOUND_W-1:0] block_saturated;
    // Accumulator shift saturates below this exponent
    logic [BOUND_W-1:0] acc_saturated;
    logic [SHIFT_W-1:0] exp_negated;
  } acc_align_terms_t;

  // Normalized block sum, exp is the biased weight of sig[SIG_W-1]
  typedef struct packed {
    acc_ctrl_t               ctrl;
    acc_flags_t              flags;
    logic                    sign;
    logic signed [EXP_W-1:0] exp;
    acc_align_terms_t        align;
    logic [SIG_W-1:0]        sig;
    logic [BIT_COUNT_W-1:0]  trailing;
    logic [SOURCES-1:0]      source;
    // Bias of the column on a tile's first block, else unused
    logic [31:0]             start;
  } acc_operand_t;

  // Special outcome decided at alignment
  typedef struct packed {
    logic is_nan;
    logic is_inf;
    logic inf_sign;
  } acc_special_t;

  // Aligned operands, exp is the biased weight of window bit WIN_W-2
  typedef struct packed {
    acc_ctrl_t               ctrl;
    acc_special_t            special;
    logic                    subtract;
    logic                    large_sign;
    logic                    small_sign;
    logic signed [EXP_W-1:0] exp;
    logic [WIN_W-1:0]        larger;
    // Smaller operand, already inverted for a subtraction
    logic [WIN_W-1:0]        addend;
  } acc_aligned_t;

  typedef struct packed {
    acc_ctrl_t               ctrl;
    acc_special_t            special;
    logic                    sign;
    logic signed [EXP_W-1:0] exp;
    logic [WIN_W-1:0]        total;
  } acc_sum_t;

  // Normalized sum cut to 24 bits with guard and sticky. Its exp is the
  // biased weight of sig[23].
  typedef struct packed {
    acc_ctrl_t               ctrl;
    acc_special_t            special;
    logic                    sign;
    logic                    zero;
    logic signed [EXP_W-1:0] exp;
    logic [23:0]             sig;
    logic                    guard;
    logic                    sticky;
  } acc_rounding_t;

  typedef struct packed {
    acc_ctrl_t   ctrl;
    logic [31:0] value;
  } acc_result_t;

  // FP32 to BF16, round to nearest even, canonical NaN
  function automatic logic [15:0] fp32_to_bf16(logic [31:0] bits);
    logic round_up;
    if (bits[30:23] == 8'hFF && bits[22:0] != '0) return czn_pkg::BF16_QNAN;
    round_up = bits[15] && (bits[16] || bits[14:0] != '0);
    return bits[31:16] + {15'd0, round_up};
  endfunction

endpackage
