// One dot-product engine. Each cycle it takes the decoded lanes of an A block and a B block
// from its row and column registers, multiplies the 32 lane pairs exactly, shifts every
// product to its fixed-point place relative to the least significant bit of the format pair
// and sums them in a carry-save tree. In the E2M1 dual mode a second pipe sums the upper A
// block, and in MXINT8 pairs the block is split over four phases whose partial sums we keep
// in carry-save form until the final add of the last one.
module czn_dpe_engine
  import czn_dpe_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  dist_ctrl_t                 row_engine_ctrl_d,
    input  row_opnd_t                  row_engine_a_d,
    input  side_opnd_t                 col_engine_b_d,
    output czn_pkg::dpe_result_t [1:0] dpe_acc_result,
    output logic                       dpe_busy
);
  import czn_pkg::*;

  localparam int unsigned PROD_W = 9;
  localparam int unsigned DUAL_PROD_W = 5;
  localparam int unsigned DUAL_LANE_SHIFT_W = 3;
  localparam int unsigned DUAL_SUM_W = 16;
  localparam int unsigned PHASES = 4;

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

  // Stage 1: multiply, flags and exponent

  logic stage1_enable;
  logic dual_enable;

  assign stage1_enable = row_engine_ctrl_d.valid;
  assign dual_enable   = row_engine_ctrl_d.valid && row_engine_ctrl_d.dual;

  // The high shift bits hold stale values outside wide pairs, where every lane with a
  // nonzero product has a shift below eight.
  logic [LANES-1:0][          SHIFT_W-1:0] lane_shift;
  logic [LANES-1:0][           PROD_W-1:0] lane_product;
  logic [LANES-1:0][      DUAL_PROD_W-1:0] lane_dual_product;
  logic [LANES-1:0][DUAL_LANE_SHIFT_W-1:0] lane_dual_shift;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    lane_opnd_t               a_lane;
    lane_opnd_t               b_lane;
    logic       [SHIFT_W-1:0] a_shift;
    logic       [SHIFT_W-1:0] b_shift;

    assign a_lane = row_engine_a_d.main.lane[l];
    assign b_lane = col_engine_b_d.lane[l];
    assign a_shift = {
      row_engine_a_d.main.shift_high[l] & {SHIFT_HIGH_W{row_engine_ctrl_d.slices[1]}}, a_lane.shift
    };
    assign b_shift = {
      col_engine_b_d.shift_high[l] & {SHIFT_HIGH_W{row_engine_ctrl_d.slices[1]}}, b_lane.shift
    };
    assign lane_shift[l] = a_shift + b_shift;
    assign lane_dual_shift[l] = DUAL_LANE_SHIFT_W'(row_engine_a_d.dual[l].shift)
        + DUAL_LANE_SHIFT_W'(b_lane.shift);

    czn_dpe_lane #(
        .PROD_W     (PROD_W),
        .DUAL_PROD_W(DUAL_PROD_W)
    ) u_lane (
        .a_nibble     (a_lane.nibble),
        .b_nibble     (b_lane.nibble),
        .negative     (a_lane.sign ^ b_lane.sign),
        .dual         (row_engine_ctrl_d.dual),
        .dual_negative(row_engine_a_d.dual[l].sign ^ b_lane.sign),
        .product      (lane_product[l]),
        .dual_product (lane_dual_product[l])
    );
  end

  // Special values over the whole block. The element flags are held outside pairs with an
  // E5M2 operand, so their infinities are masked there.
  logic        [LANES-1:0] a_infinite;
  logic        [LANES-1:0] b_infinite;
  logic        [LANES-1:0] pair_nan;
  logic        [LANES-1:0] pair_inf_pos;
  logic        [LANES-1:0] pair_inf_neg;
  logic                    any_inf_pos;
  logic                    any_inf_neg;
  stage_meta_t             meta;
  stage_ctrl_t             ctrl;

  for (genvar i = 0; i < LANES; i++) begin : g_special
    elem_special_t a_special;
    elem_special_t b_special;
    logic          negative;

    assign a_special = row_engine_a_d.main.special[i];
    assign b_special = col_engine_b_d.special[i];
    assign a_infinite[i] = a_special.infinite && row_engine_ctrl_d.infinite;
    assign b_infinite[i] = b_special.infinite && row_engine_ctrl_d.infinite;
    assign negative = a_special.sign ^ b_special.sign;
    assign pair_nan[i] = (a_infinite[i] && b_special.zero) || (b_infinite[i] && a_special.zero);
    assign pair_inf_pos[i] = (a_infinite[i] || b_infinite[i]) && !negative;
    assign pair_inf_neg[i] = (a_infinite[i] || b_infinite[i]) && negative;
  end

  assign any_inf_pos = |pair_inf_pos;
  assign any_inf_neg = |pair_inf_neg;

  always_comb begin
    meta.nan = (|pair_nan) || (any_inf_pos && any_inf_neg) || row_engine_a_d.main.nan
        || col_engine_b_d.nan || row_engine_a_d.main.scale_nan || col_engine_b_d.scale_nan;
    meta.infinite = !meta.nan && (any_inf_pos || any_inf_neg);
    meta.inf_neg = !meta.nan && any_inf_neg;
    meta.dual_nan = row_engine_a_d.dual_scale_nan || col_engine_b_d.scale_nan;
    meta.exp = row_engine_a_d.main.exp + col_engine_b_d.exp;
    meta.dual_exp = row_engine_a_d.dual_exp + col_engine_b_d.exp;

    ctrl.tag.slot = row_engine_ctrl_d.slot;
    ctrl.tag.first = row_engine_ctrl_d.first;
    ctrl.tag.last = row_engine_ctrl_d.last;
    ctrl.tag.tile = row_engine_ctrl_d.tile;
    ctrl.phase = row_engine_ctrl_d.phase;
    ctrl.dual = row_engine_ctrl_d.dual;
    ctrl.int8 = row_engine_ctrl_d.int8;
    ctrl.accumulate = row_engine_ctrl_d.accumulate;
    ctrl.slices = row_engine_ctrl_d.slices;
  end

  // Stage 1 registers
  logic                                           valid_s1;
  stage_ctrl_t                                    ctrl_s1;
  stage_meta_t                                    meta_s1;
  logic        [LANES-1:0][           PROD_W-1:0] product_s1;
  logic        [LANES-1:0][          SHIFT_W-1:0] shift_s1;
  logic        [LANES-1:0][      DUAL_PROD_W-1:0] dual_product_s1;
  logic        [LANES-1:0][DUAL_LANE_SHIFT_W-1:0] dual_shift_s1;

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

  // Stage 2: place products and compress. The partial sums of the MXINT8 phases stay in
  // carry-save form in the stage 2 registers and join the tree of the next phase as two
  // more rows, so the final add has only two operands.

  localparam int unsigned TREE_ROWS = LANES + 2;

  logic [ DPE_SUM_W-1:0]                 sum_s2;
  logic [ DPE_SUM_W-1:0]                 carry_s2;
  logic [ DPE_SUM_W-1:0]                 slice_bits_s1;
  logic [ DPE_SUM_W-1:0]                 carry_keep_s1;
  logic [ TREE_ROWS-1:0][ DPE_SUM_W-1:0] placed;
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

  assign placed[LANES]   = ctrl_s1.accumulate ? sum_s2 : '0;
  assign placed[LANES+1] = ctrl_s1.accumulate ? carry_s2 : '0;

  czn_dpe_tree #(
      .ROWS (TREE_ROWS),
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

  // Stage 2 registers. The slices of a block that leaves them unused are cleared once and then
  // held, so the final add reads them without a mask. The live flags mark slices that may
  // still hold a sum, and reset marks them all.
  logic                         valid_s2;
  slice_mask_t                  live_s2;
  // The accumulate flag is only read in stage 2
  /* verilator lint_off UNUSEDSIGNAL */
  stage_ctrl_t                  ctrl_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  stage_meta_t                  meta_s2;
  logic        [DUAL_SUM_W-1:0] dual_sum_s2;
  logic        [DUAL_SUM_W-1:0] dual_carry_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      live_s2  <= '1;
    end else begin
      valid_s2 <= valid_s1;
      if (valid_s1) begin
        live_s2 <= ctrl_s1.slices;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      ctrl_s2 <= ctrl_s1;
      meta_s2 <= meta_s1;
    end
    for (int b = 0; b < DPE_SUM_W; b++) begin
      if (valid_s1 && (slice_bits_s1[b] || live_s2[b/SLICE_W])) begin
        sum_s2[b]   <= tree_sum[b];
        carry_s2[b] <= tree_carry[b];
      end
    end
    if (valid_s1 && ctrl_s1.dual) begin
      dual_sum_s2   <= dual_tree_sum;
      dual_carry_s2 <= dual_tree_carry;
    end
  end

  // Stage 3: final add, for blocks that end with a result

  logic [DPE_SUM_W-1:0] slice_bits_s2;
  logic [DPE_SUM_W-1:0] final_sum;
  logic [DPE_SUM_W-1:0] final_carry;
  logic [DPE_SUM_W-1:0] total;
  logic [DPE_SUM_W-1:0] sum_s3;
  logic                 result_s2;

  always_comb begin
    for (int b = 0; b < DPE_SUM_W; b++) begin
      slice_bits_s2[b] = ctrl_s2.slices[b/SLICE_W];
    end
  end

  assign result_s2   = valid_s2 && (!ctrl_s2.int8 || ctrl_s2.phase == 2'(PHASES - 1));

  // Inactive slices of the stage 2 registers hold zero and the tree drops the carries into
  // them, so the adder reads the registers as they are.
  assign final_sum   = sum_s2;
  assign final_carry = carry_s2;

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
  slice_mask_t                  live_s3;
  result_tag_t                  tag_s3;
  slice_mask_t                  slices_s3;
  stage_meta_t                  meta_s3;
  logic        [DUAL_SUM_W-1:0] dual_sum_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      dual_valid_s3 <= 1'b0;
      live_s3 <= '1;
    end else begin
      if (result_s2) begin
        live_s3 <= ctrl_s2.slices;
      end
      valid_s3 <= result_s2;
      dual_valid_s3 <= valid_s2 && ctrl_s2.dual;
    end
  end

  always_ff @(posedge clk) begin
    if (result_s2) begin
      tag_s3 <= ctrl_s2.tag;
      slices_s3 <= ctrl_s2.slices;
      meta_s3 <= meta_s2;
    end
    for (int b = 0; b < DPE_SUM_W; b++) begin
      if (result_s2 && (slice_bits_s2[b] || live_s3[b/SLICE_W])) begin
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

  assign dpe_busy = row_engine_ctrl_d.valid || valid_s1 || valid_s2 || valid_s3;

endmodule
