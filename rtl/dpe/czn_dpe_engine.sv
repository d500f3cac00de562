// One dot-product engine. Each cycle it takes an A block and a B block, multiplies the 32
// element pairs exactly, shifts every product to its fixed-point place relative to the
// least significant bit of the format pair and sums them in a carry-save tree. In the E2M1
// dual mode a second pipe sums the upper A block, and in MXINT8 pairs the block is split
// over four phases that we accumulate before emitting the sum.
module czn_dpe_engine (
    input  logic                       clk,
    input  logic                       rst_n,
    input  czn_pkg::opnd_bus_t         opf_dpe_a_bus,
    input  czn_pkg::opnd_bus_t         opf_dpe_b_bus,
    input  czn_pkg::grid_ctrl_t        opf_dpe_ctrl,
    output czn_pkg::dpe_result_t [1:0] dpe_acc_result,
    output logic                       dpe_busy
);
  import czn_pkg::*;

  localparam int unsigned DPE_LATENCY = 3;
  localparam int unsigned LANES = BLOCK_ELEMS;
  localparam int unsigned PROD_W = 9;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned SLICE_W = 24;
  localparam int unsigned SLICES = 3;
  localparam int unsigned DUAL_PROD_W = 5;
  localparam int unsigned DUAL_SHIFT_W = 3;
  localparam int unsigned DUAL_SUM_W = 16;
  localparam int unsigned PHASES = 4;
  localparam int unsigned SUM_GUARD_W = 6;

  typedef logic [SLICES-1:0] slice_mask_t;

  typedef struct packed {
    logic [1:0]            slot;
    logic                  first;
    logic                  last;
    logic [TILE_TAG_W-1:0] tile;
  } result_tag_t;

  typedef struct packed {
    result_tag_t tag;
    logic [1:0]  phase;
    logic        dual;
    logic        int8;
    logic        accumulate;
    slice_mask_t slices;
  } stage_ctrl_t;

  typedef struct packed {
    logic                        nan;
    logic infinite;
    logic                        inf_neg;
    logic                        dual_nan;
    logic signed [DPE_EXP_W-1:0] exp;
    logic signed [DPE_EXP_W-1:0] dual_exp;
  } stage_meta_t;

  // Format constants
  function automatic int lsb_exponent(elem_fmt_e fmt);
    unique case (fmt)
      FMT_E4M3: return -9;
      FMT_E5M2: return -16;
      FMT_E2M3: return -3;
      FMT_E3M2: return -4;
      FMT_E2M1: return -1;
      FMT_INT8: return -6;
      default:  return 0;
    endcase
  endfunction

  // Significand bits plus the largest shift
  function automatic int unsigned magnitude_bits(elem_fmt_e fmt);
    unique case (fmt)
      FMT_E4M3: return 4 + 14;
      FMT_E5M2: return 3 + 29;
      FMT_E2M3: return 4 + 2;
      FMT_E3M2: return 3 + 6;
      FMT_E2M1: return 2 + 2;
      FMT_INT8: return 8;
      default:  return 0;
    endcase
  endfunction

  // Adder slices a format pair needs: significand and shift bits of both operands plus
  // five bits of growth over 32 products and a sign bit.
  function automatic slice_mask_t pair_slices(elem_fmt_e fmt_a, elem_fmt_e fmt_b);
    int unsigned width;
    width = magnitude_bits(fmt_a) + magnitude_bits(fmt_b) + SUM_GUARD_W;
    if (width <= SLICE_W) begin
      return 3'b001;
    end else if (width <= 2 * SLICE_W) begin
      return 3'b011;
    end
    return 3'b111;
  endfunction

  // Stage 1: decode, multiply, flags and exponent

  logic [LANES-1:0][7:0] a_code;
  logic [LANES-1:0][3:0] a_dual_code;
  logic [LANES-1:0][7:0] b_code;

  logic [LANES-1:0]      a_sign;
  logic [LANES-1:0][7:0] a_magnitude;
  logic [LANES-1:0][4:0] a_shift;
  logic [LANES-1:0]      a_zero;
  logic [LANES-1:0]      a_nan;
  logic [LANES-1:0]      a_inf;
  logic [LANES-1:0]      a_dual_sign;
  logic [LANES-1:0][1:0] a_dual_magnitude;
  logic [LANES-1:0][1:0] a_dual_shift;
  logic [LANES-1:0]      b_sign;
  logic [LANES-1:0][7:0] b_magnitude;
  logic [LANES-1:0][4:0] b_shift;
  logic [LANES-1:0]      b_zero;
  logic [LANES-1:0]      b_nan;
  logic [LANES-1:0]      b_inf;

  logic                  dual_mode;
  logic                  int8_mode;
  logic                  stage1_enable;
  logic                  dual_enable;

  assign dual_mode = opf_dpe_ctrl.dual && opf_dpe_ctrl.fmt_a == FMT_E2M1
      && opf_dpe_ctrl.fmt_b == FMT_E2M1;
  assign int8_mode = opf_dpe_ctrl.fmt_a == FMT_INT8 || opf_dpe_ctrl.fmt_b == FMT_INT8;
  assign stage1_enable = opf_dpe_ctrl.valid;
  assign dual_enable = opf_dpe_ctrl.valid && dual_mode;

  // Element codes. The upper A block is held at zero outside dual mode so it does not toggle.
  for (genvar i = 0; i < LANES; i++) begin : g_code
    assign a_code[i] = (opf_dpe_ctrl.fmt_a == FMT_E2M1) ? {4'h0, opf_dpe_a_bus.data[4*i+:4]}
                                                         : opf_dpe_a_bus.data[8*i+:8];
    assign b_code[i] = (opf_dpe_ctrl.fmt_b == FMT_E2M1) ? {4'h0, opf_dpe_b_bus.data[4*i+:4]}
                                                         : opf_dpe_b_bus.data[8*i+:8];
    assign a_dual_code[i] = dual_mode ? opf_dpe_a_bus.data[SPM_WORD_W/2+4*i+:4] : 4'h0;

    czn_dpe_decode u_decode_a (
        .fmt      (opf_dpe_ctrl.fmt_a),
        .code     (a_code[i]),
        .sign     (a_sign[i]),
        .magnitude(a_magnitude[i]),
        .shift    (a_shift[i]),
        .zero     (a_zero[i]),
        .nan      (a_nan[i]),
        .infinite (a_inf[i])
    );

    // E2M1 has neither NaN nor infinity
    assign a_dual_sign[i] = a_dual_code[i][3];
    assign a_dual_magnitude[i] = {a_dual_code[i][2:1] != 2'b00, a_dual_code[i][0]};
    assign a_dual_shift[i] = (a_dual_code[i][2:1] != 2'b00) ? a_dual_code[i][2:1] - 2'd1 : 2'd0;

    czn_dpe_decode u_decode_b (
        .fmt      (opf_dpe_ctrl.fmt_b),
        .code     (b_code[i]),
        .sign     (b_sign[i]),
        .magnitude(b_magnitude[i]),
        .shift    (b_shift[i]),
        .zero     (b_zero[i]),
        .nan      (b_nan[i]),
        .infinite (b_inf[i])
    );
  end

  // Lane operands. In MXINT8 pairs four lanes form one 8x8 multiplier: lane 4p+q takes
  // nibble q[1] of A and nibble q[0] of B of element 8*phase+p.
  logic [LANES-1:0][      PROD_W-1:0] lane_product;
  logic [LANES-1:0][     SHIFT_W-1:0] lane_shift;
  logic [LANES-1:0][ DUAL_PROD_W-1:0] lane_dual_product;
  logic [LANES-1:0][DUAL_SHIFT_W-1:0] lane_dual_shift;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    localparam int unsigned PAIR = l / 4;
    localparam int unsigned HIGH_A = (l % 4) / 2;
    localparam int unsigned HIGH_B = l % 2;

    logic [4:0] element;
    logic [3:0] a_nibble;
    logic [3:0] b_nibble;
    logic       negative;

    assign element = {opf_dpe_ctrl.phase, 3'(PAIR)};

    always_comb begin
      if (int8_mode) begin
        a_nibble = a_magnitude[element][4*HIGH_A+:4];
        b_nibble = b_magnitude[element][4*HIGH_B+:4];
        negative = a_sign[element] ^ b_sign[element];
        lane_shift[l] = SHIFT_W'(a_shift[element]) + SHIFT_W'(b_shift[element])
            + SHIFT_W'(4 * (HIGH_A + HIGH_B));
      end else if (dual_mode) begin
        a_nibble = {a_dual_magnitude[l], a_magnitude[l][1:0]};
        b_nibble = {2'b00, b_magnitude[l][1:0]};
        negative = a_sign[l] ^ b_sign[l];
        lane_shift[l] = SHIFT_W'(a_shift[l]) + SHIFT_W'(b_shift[l]);
      end else begin
        a_nibble = a_magnitude[l][3:0];
        b_nibble = b_magnitude[l][3:0];
        negative = a_sign[l] ^ b_sign[l];
        lane_shift[l] = SHIFT_W'(a_shift[l]) + SHIFT_W'(b_shift[l]);
      end
    end

    assign lane_dual_shift[l] = DUAL_SHIFT_W'(a_dual_shift[l]) + DUAL_SHIFT_W'(b_shift[l]);

    czn_dpe_lane #(
        .PROD_W     (PROD_W),
        .DUAL_PROD_W(DUAL_PROD_W)
    ) u_lane (
        .a_nibble     (a_nibble),
        .b_nibble     (b_nibble),
        .negative     (negative),
        .dual         (dual_mode),
        .dual_negative(a_dual_sign[l] ^ b_sign[l]),
        .product      (lane_product[l]),
        .dual_product (lane_dual_product[l])
    );
  end

  // Special values over the whole block
  logic        [LANES-1:0] pair_nan;
  logic        [LANES-1:0] pair_inf_pos;
  logic        [LANES-1:0] pair_inf_neg;
  logic                    scale_nan;
  logic                    any_inf_pos;
  logic                    any_inf_neg;
  stage_meta_t             meta;
  stage_ctrl_t             ctrl;

  for (genvar i = 0; i < LANES; i++) begin : g_special
    assign pair_nan[i] = a_nan[i] || b_nan[i] || (a_inf[i] && b_zero[i]) || (b_inf[i] && a_zero[i]);
    assign pair_inf_pos[i] = (a_inf[i] || b_inf[i]) && !(a_sign[i] ^ b_sign[i]);
    assign pair_inf_neg[i] = (a_inf[i] || b_inf[i]) && (a_sign[i] ^ b_sign[i]);
  end

  assign scale_nan = (opf_dpe_a_bus.scale0 == 8'(SCALE_NAN)) || (opf_dpe_b_bus.scale0 == 8'(SCALE_NAN));
  assign any_inf_pos = |pair_inf_pos;
  assign any_inf_neg = |pair_inf_neg;

  always_comb begin
    meta.nan = (|pair_nan) || (any_inf_pos && any_inf_neg) || scale_nan;
    meta.infinite = !meta.nan && (any_inf_pos || any_inf_neg);
    meta.inf_neg = !meta.nan && any_inf_neg;
    meta.dual_nan = (opf_dpe_a_bus.scale1 == 8'(SCALE_NAN))
        || (opf_dpe_b_bus.scale0 == 8'(SCALE_NAN));
    meta.exp = DPE_EXP_W'(lsb_exponent(opf_dpe_ctrl.fmt_a) + lsb_exponent(opf_dpe_ctrl.fmt_b) +
                          int'(opf_dpe_a_bus.scale0) + int'(opf_dpe_b_bus.scale0) - 2 * SCALE_BIAS);
    meta.dual_exp = DPE_EXP_W'(2 * lsb_exponent(FMT_E2M1) + int'(opf_dpe_a_bus.scale1) +
                               int'(opf_dpe_b_bus.scale0) - 2 * SCALE_BIAS);

    ctrl.tag.slot = opf_dpe_ctrl.slot;
    ctrl.tag.first = opf_dpe_ctrl.first;
    ctrl.tag.last = opf_dpe_ctrl.last;
    ctrl.tag.tile = opf_dpe_ctrl.tile;
    ctrl.phase = opf_dpe_ctrl.phase;
    ctrl.dual = dual_mode;
    ctrl.int8 = int8_mode;
    ctrl.accumulate = int8_mode && opf_dpe_ctrl.phase != 2'd0;
    ctrl.slices = pair_slices(opf_dpe_ctrl.fmt_a, opf_dpe_ctrl.fmt_b);
  end

  // Stage 1 registers
  logic                                      valid_s1;
  stage_ctrl_t                               ctrl_s1;
  stage_meta_t                               meta_s1;
  logic        [LANES-1:0][      PROD_W-1:0] product_s1;
  logic        [LANES-1:0][     SHIFT_W-1:0] shift_s1;
  logic        [LANES-1:0][ DUAL_PROD_W-1:0] dual_product_s1;
  logic        [LANES-1:0][DUAL_SHIFT_W-1:0] dual_shift_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= stage1_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (stage1_enable) begin
      ctrl_s1 <= ctrl;
      meta_s1 <= meta;
      product_s1 <= lane_product;
      shift_s1 <= lane_shift;
    end
    if (dual_enable) begin
      dual_product_s1 <= lane_dual_product;
      dual_shift_s1   <= lane_dual_shift;
    end
  end

  // Stage 2: place products and compress

  logic [ DPE_SUM_W-1:0]                 slice_bits_s1;
  logic [ DPE_SUM_W-1:0]                 carry_keep_s1;
  logic [     LANES-1:0][ DPE_SUM_W-1:0] placed;
  logic [     LANES-1:0][DUAL_SUM_W-1:0] dual_placed;
  logic [ DPE_SUM_W-1:0]                 tree_sum;
  logic [ DPE_SUM_W-1:0]                 tree_carry;
  logic [DUAL_SUM_W-1:0]                 dual_tree_sum;
  logic [DUAL_SUM_W-1:0]                 dual_tree_carry;

  // Bits of inactive slices are forced to zero and carries into them are dropped, so the
  // upper slices stay constant and the active ones sum modulo their own width.
  always_comb begin
    for (int b = 0; b < DPE_SUM_W; b++) begin
      slice_bits_s1[b] = ctrl_s1.slices[b/SLICE_W];
      carry_keep_s1[b] = (b % SLICE_W != 0) || ctrl_s1.slices[b/SLICE_W];
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_place
    logic signed [ DPE_SUM_W-1:0] extended;
    logic signed [DUAL_SUM_W-1:0] dual_extended;

    assign extended = DPE_SUM_W'($signed(product_s1[l]));
    assign placed[l] = (extended <<< shift_s1[l]) & slice_bits_s1;
    assign dual_extended = DUAL_SUM_W'($signed(dual_product_s1[l]));
    assign dual_placed[l] = dual_extended <<< dual_shift_s1[l];
  end

  czn_dpe_tree #(
      .ROWS (LANES),
      .WIDTH(DPE_SUM_W)
  ) u_tree (
      .rows      (placed),
      .carry_keep(carry_keep_s1),
      .sum_row   (tree_sum),
      .carry_row (tree_carry)
  );

  czn_dpe_tree #(
      .ROWS (LANES),
      .WIDTH(DUAL_SUM_W)
  ) u_dual_tree (
      .rows      (dual_placed),
      .carry_keep('1),
      .sum_row   (dual_tree_sum),
      .carry_row (dual_tree_carry)
  );

  // Stage 2 registers
  logic                         valid_s2;
  stage_ctrl_t                  ctrl_s2;
  stage_meta_t                  meta_s2;
  logic        [ DPE_SUM_W-1:0] sum_s2;
  logic        [ DPE_SUM_W-1:0] carry_s2;
  logic        [DUAL_SUM_W-1:0] dual_sum_s2;
  logic        [DUAL_SUM_W-1:0] dual_carry_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      ctrl_s2 <= ctrl_s1;
      meta_s2 <= meta_s1;
    end
    for (int b = 0; b < DPE_SUM_W; b++) begin
      if (valid_s1 && slice_bits_s1[b]) begin
        sum_s2[b]   <= tree_sum[b];
        carry_s2[b] <= tree_carry[b];
      end
    end
    if (valid_s1 && ctrl_s1.dual) begin
      dual_sum_s2   <= dual_tree_sum;
      dual_carry_s2 <= dual_tree_carry;
    end
  end

  // Stage 3: final add and the MXINT8 phase accumulation


  logic [DPE_SUM_W-1:0] carry_keep_s2;
  logic [DPE_SUM_W-1:0] slice_bits_s2;
  logic [DPE_SUM_W-1:0] addend;
  logic [DPE_SUM_W-1:0] final_sum;
  logic [DPE_SUM_W-1:0] final_carry;
  logic [DPE_SUM_W-1:0] total;
  logic [DPE_SUM_W-1:0] sum_s3;

  always_comb begin
    for (int b = 0; b < DPE_SUM_W; b++) begin
      slice_bits_s2[b] = ctrl_s2.slices[b/SLICE_W];
      carry_keep_s2[b] = (b % SLICE_W != 0) || ctrl_s2.slices[b/SLICE_W];
    end
  end

  // Inactive slices are masked here as well. Their registers hold whatever they last took,
  // and without the mask that stale value would reach the adder.
  logic [DPE_SUM_W-1:0] active_sum;
  logic [DPE_SUM_W-1:0] active_carry;

  assign active_sum = sum_s2 & slice_bits_s2;
  assign active_carry = carry_s2 & slice_bits_s2;
  assign addend = ctrl_s2.accumulate ? (sum_s3 & slice_bits_s2) : '0;
  assign final_sum = active_sum ^ active_carry ^ addend;
  assign final_carry = {
    ((active_sum[DPE_SUM_W-2:0] & active_carry[DPE_SUM_W-2:0])
        | (active_sum[DPE_SUM_W-2:0] & addend[DPE_SUM_W-2:0])
        | (active_carry[DPE_SUM_W-2:0] & addend[DPE_SUM_W-2:0])),
    1'b0
  } & carry_keep_s2;

  // Final add as a carry-select adder of short segments, because synthesis built the plain
  // sum as one ripple chain. A carry crosses into the next slice only while that slice is
  // active, so inactive slices stay at zero.
  localparam int unsigned SEGMENT_W = 8;
  localparam int unsigned SEGMENTS = (DPE_SUM_W + SEGMENT_W - 1) / SEGMENT_W;

  logic [SEGMENTS:0] segment_carry;

  assign segment_carry[0] = 1'b0;

  for (genvar s = 0; s < SEGMENTS; s++) begin : g_final
    localparam int unsigned LOW = s * SEGMENT_W;
    localparam int unsigned SIZE = (DPE_SUM_W - LOW < SEGMENT_W) ? DPE_SUM_W - LOW : SEGMENT_W;

    logic          carry_in;
    logic [SIZE:0] sum_without_carry;
    logic [SIZE:0] sum_with_carry;

    if (LOW % SLICE_W == 0) begin : g_slice_start
      assign carry_in = segment_carry[s] && ctrl_s2.slices[LOW/SLICE_W];
    end else begin : g_slice_inner
      assign carry_in = segment_carry[s];
    end

    assign sum_without_carry = {1'b0, final_sum[LOW+:SIZE]} + {1'b0, final_carry[LOW+:SIZE]};
    assign sum_with_carry = {1'b0, final_sum[LOW+:SIZE]} + {1'b0, final_carry[LOW+:SIZE]}
        + (SIZE + 1)'(1);
    assign total[LOW+:SIZE] = carry_in ? sum_with_carry[SIZE-1:0] : sum_without_carry[SIZE-1:0];
    assign segment_carry[s+1] = carry_in ? sum_with_carry[SIZE] : sum_without_carry[SIZE];
  end

  // The carry out of the top slice is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_top_carry;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_top_carry = segment_carry[SEGMENTS];

  // Stage 3 registers
  logic                         valid_s3;
  logic                         dual_valid_s3;
  result_tag_t                  tag_s3;
  slice_mask_t                  slices_s3;
  stage_meta_t                  meta_s3;
  logic        [DUAL_SUM_W-1:0] dual_sum_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      dual_valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2 && (!ctrl_s2.int8 || ctrl_s2.phase == 2'(PHASES - 1));
      dual_valid_s3 <= valid_s2 && ctrl_s2.dual;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      tag_s3 <= ctrl_s2.tag;
      slices_s3 <= ctrl_s2.slices;
      meta_s3 <= meta_s2;
    end
    for (int b = 0; b < DPE_SUM_W; b++) begin
      if (valid_s2 && slice_bits_s2[b]) begin
        sum_s3[b] <= total[b];
      end
    end
    if (valid_s2 && ctrl_s2.dual) begin
      dual_sum_s3 <= dual_sum_s2 + dual_carry_s2;
    end
  end

  // Results, sign-extended from the top active slice. A NaN or infinite block reports a
  // zero sum, because the finite products of such a block have no meaning.
  logic signed [DPE_SUM_W-1:0] result_sum;

  always_comb begin
    unique case (slices_s3)
      3'b001:  result_sum = DPE_SUM_W'($signed(sum_s3[SLICE_W-1:0]));
      3'b011:  result_sum = DPE_SUM_W'($signed(sum_s3[2*SLICE_W-1:0]));
      default: result_sum = sum_s3;
    endcase
    if (meta_s3.nan || meta_s3.infinite) begin
      result_sum = '0;
    end
  end

  always_comb begin
    dpe_acc_result[0].valid = valid_s3;
    dpe_acc_result[0].slot = tag_s3.slot;
    dpe_acc_result[0].first = tag_s3.first;
    dpe_acc_result[0].last = tag_s3.last;
    dpe_acc_result[0].tile = tag_s3.tile;
    dpe_acc_result[0].nan = meta_s3.nan;
    dpe_acc_result[0].infinite = meta_s3.infinite;
    dpe_acc_result[0].infinite_neg = meta_s3.inf_neg;
    dpe_acc_result[0].total = result_sum;
    dpe_acc_result[0].exp = meta_s3.exp;

    dpe_acc_result[1].valid = dual_valid_s3;
    dpe_acc_result[1].slot = tag_s3.slot;
    dpe_acc_result[1].first = tag_s3.first;
    dpe_acc_result[1].last = tag_s3.last;
    dpe_acc_result[1].tile = tag_s3.tile;
    dpe_acc_result[1].nan = meta_s3.dual_nan;
    dpe_acc_result[1].infinite = 1'b0;
    dpe_acc_result[1].infinite_neg = 1'b0;
    dpe_acc_result[1].total = meta_s3.dual_nan ? '0 : DPE_SUM_W'($signed(dual_sum_s3));
    dpe_acc_result[1].exp = meta_s3.dual_exp;
  end

  // The B bus carries one scale
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SCALE_W-1:0] unused_b_scale1;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_b_scale1 = opf_dpe_b_bus.scale1;

  assign dpe_busy = opf_dpe_ctrl.valid || valid_s1 || valid_s2 || valid_s3;

endmodule
