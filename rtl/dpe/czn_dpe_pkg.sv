// Decoded operands, distributed control and format constants of the dot-product grid
package czn_dpe_pkg;

  localparam int unsigned LANES = czn_pkg::BLOCK_ELEMS;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned SHIFT_LOW_W = 3;
  localparam int unsigned SHIFT_HIGH_W = SHIFT_W - SHIFT_LOW_W;
  localparam int unsigned DUAL_SHIFT_W = 2;
  localparam int unsigned SLICE_W = 24;
  localparam int unsigned SLICES = 3;
  localparam int unsigned SUM_GUARD_W = 6;
  localparam int unsigned HALF_LANES = LANES / 2;
  localparam int unsigned POSITION_W = 2;

  // Cycles from the engine's input registers to its results. The grid adds one for the
  // decode and distribution stage.
  localparam int unsigned ENGINE_LATENCY = 3;

  typedef logic [SLICES-1:0] slice_mask_t;

  // Multiplier operand of one lane: a nibble of the magnitude, the element sign and the low
  // bits of the lane shift. The high shift bits only place products in the upper slices.
  typedef struct packed {
    logic [3:0]             nibble;
    logic                   sign;
    logic [SHIFT_LOW_W-1:0] shift;
  } lane_opnd_t;

  // Upper E2M1 element of an A lane in the dual mode. Its magnitude rides in the upper half
  // of the lane nibble.
  typedef struct packed {
    logic                    sign;
    logic [DUAL_SHIFT_W-1:0] shift;
  } dual_opnd_t;

  // Per element, for the infinity rules of pairs with an E5M2 operand
  typedef struct packed {
    logic sign;
    logic infinite;
    logic zero;
  } elem_special_t;

  typedef struct packed {
    lane_opnd_t [LANES-1:0]               lane;
    logic [LANES-1:0][SHIFT_HIGH_W-1:0]   shift_high;
    elem_special_t [LANES-1:0]            special;
    logic                                 nan;
    logic                                 scale_nan;
    logic signed [czn_pkg::DPE_EXP_W-1:0] exp;
  } side_opnd_t;

  // Sparse part of a column: per lane the A element it takes from its group of four, per kept
  // element (16h+e) its position for the special rules, and the second block's flags and
  // exponent. In sparse slots the main part holds the first block's flags and exponent.
  typedef struct packed {
    logic [LANES-1:0][POSITION_W-1:0]     lane_select;
    logic [LANES-1:0][POSITION_W-1:0]     kept_position;
    logic                                 nan;
    logic                                 scale_nan;
    logic signed [czn_pkg::DPE_EXP_W-1:0] exp;
  } sparse_opnd_t;

  typedef struct packed {
    side_opnd_t   main;
    sparse_opnd_t sparse;
  } col_opnd_t;

  typedef struct packed {
    side_opnd_t                           main;
    dual_opnd_t [LANES-1:0]               dual;
    logic                                 dual_scale_nan;
    logic signed [czn_pkg::DPE_EXP_W-1:0] dual_exp;
  } row_opnd_t;

  // What the row and column decoders need of the control
  typedef struct packed {
    logic           valid;
    logic [1:0]     phase;
    logic           int8;
    logic           dual;
    logic           sparse;
    logic           wide;
    logic infinite;
  } decode_ctrl_t;

  // Grid control after the format pair is decoded
  typedef struct packed {
    logic                           valid;
    logic [1:0]                     slot;
    logic                           first;
    logic                           last;
    logic [czn_pkg::TILE_TAG_W-1:0] tile;
    logic [1:0]                     phase;
    logic                           dual;
    logic                           sparse;
    logic                           int8;
    logic                           accumulate;
    logic infinite;
    slice_mask_t                    slices;
  } dist_ctrl_t;

  // Exponent of the smallest step of a format
  function automatic int lsb_exponent(czn_pkg::elem_fmt_e fmt);
    unique case (fmt)
      czn_pkg::FMT_E4M3: return -9;
      czn_pkg::FMT_E5M2: return -16;
      czn_pkg::FMT_E2M3: return -3;
      czn_pkg::FMT_E3M2: return -4;
      czn_pkg::FMT_E2M1: return -1;
      czn_pkg::FMT_INT8: return -6;
      default: return 0;
    endcase
  endfunction

  // Significand bits plus the largest shift
  function automatic int unsigned magnitude_bits(czn_pkg::elem_fmt_e fmt);
    unique case (fmt)
      czn_pkg::FMT_E4M3: return 4 + 14;
      czn_pkg::FMT_E5M2: return 3 + 29;
      czn_pkg::FMT_E2M3: return 4 + 2;
      czn_pkg::FMT_E3M2: return 3 + 6;
      czn_pkg::FMT_E2M1: return 2 + 2;
      czn_pkg::FMT_INT8: return 8;
      default: return 0;
    endcase
  endfunction

  // Adder slices a format pair needs: significand and shift bits of both operands plus
  // five bits of growth over 32 products and a sign bit.
  function automatic slice_mask_t pair_slices(czn_pkg::elem_fmt_e fmt_a, czn_pkg::elem_fmt_e fmt_b);
    int unsigned width;
    width = magnitude_bits(fmt_a) + magnitude_bits(fmt_b) + SUM_GUARD_W;
    if (width <= SLICE_W) begin
      return 3'b001;
    end else if (width <= 2 * SLICE_W) begin
      return 3'b011;
    end
    return 3'b111;
  endfunction

endpackage
