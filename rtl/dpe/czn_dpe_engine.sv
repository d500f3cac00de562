// One dot-product engine. Each cycle it takes the decoded lanes of an A block and a B block
// from its row and column registers, multiplies the 32 lane pairs exactly, shifts every
// product to its fixed-point place relative to the least significant bit of the format pair
// and sums them in a carry-save tree. In the E2M1 dual mode a second pipe sums the upper A
// block, and in MXINT8 pairs the block is split over four phases whose partial sums we keep
// in carry-save form until the final add of the last one. In sparse slots every lane first
// picks its A element from its group of four, and the two 16-lane halves of the tree give
// the results of the two compressed B blocks on pipes 0 and 1.
module czn_dpe_engine
  import czn_dpe_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  dist_ctrl_t                 row_engine_ctrl_d,
    input  row_opnd_t                  row_engine_a_d,
    input  col_opnd_t                  col_engine_b_d,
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
    logic        sparse;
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

  // Flags and exponent of the second sparse block
  typedef struct packed {
    logic                        nan;
    logic infinite;
    logic                        inf_neg;
    logic signed [DPE_EXP_W-1:0] exp;
  } half_meta_t;

  // Stage 1: multiply, flags and exponent

  logic stage1_enable;
  logic dual_enable;
  logic sparse_enable;

  assign stage1_enable = row_engine_ctrl_d.valid;
  assign dual_enable   = row_engine_ctrl_d.valid && row_engine_ctrl_d.dual;
  assign sparse_enable = row_engine_ctrl_d.valid && row_engine_ctrl_d.sparse;

  // The high shift bits hold stale values outside wide pairs, where every lane with a
  // nonzero product has a shift below eight.
  logic [LANES-1:0][          SHIFT_W-1:0] lane_shift;
  logic [LANES-1:0][           PROD_W-1:0] lane_product;
  logic [LANES-1:0][      DUAL_PROD_W-1:0] lane_dual_product;
  logic [LANES-1:0][DUAL_LANE_SHIFT_W-1:0] lane_dual_shift;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    localparam int unsigned GROUP = (l % HALF_LANES) / 2;
    localparam int unsigned QUAD = (l % HALF_LANES) / 8;
    localparam int unsigned NIBBLE = l % 4;

    lane_opnd_t [             3:0]                   group_lane;
    lane_opnd_t [             3:0]                   int8_lane;
    logic       [             3:0][SHIFT_HIGH_W-1:0] group_shift_high;
    logic       [             3:0][SHIFT_HIGH_W-1:0] int8_shift_high;
    logic       [  POSITION_W-1:0]                   select;
    lane_opnd_t                                      a_lane;
    logic       [SHIFT_HIGH_W-1:0]                   a_high;
    lane_opnd_t                                      b_lane;
    logic       [     SHIFT_W-1:0]                   a_shift;
    logic       [     SHIFT_W-1:0]                   b_shift;

    // A candidates of a sparse lane: its group of four elements, or in MXINT8 pairs the
    // lanes that hold the same nibble of the four elements of its group in this phase
    for (genvar p = 0; p < 4; p++) begin : g_candidate
      assign group_lane[p] = row_engine_a_d.main.lane[4*GROUP+p];
      assign int8_lane[p] = row_engine_a_d.main.lane[16*QUAD+4*p+NIBBLE];
      assign group_shift_high[p] = row_engine_a_d.main.shift_high[4*GROUP+p];
      assign int8_shift_high[p] = row_engine_a_d.main.shift_high[16*QUAD+4*p+NIBBLE];
    end

    assign select = col_engine_b_d.sparse.lane_select[l];

    always_comb begin
      if (!row_engine_ctrl_d.sparse) begin
        a_lane = row_engine_a_d.main.lane[l];
        a_high = row_engine_a_d.main.shift_high[l];
      end else if (row_engine_ctrl_d.int8) begin
        a_lane = int8_lane[select];
        a_high = int8_shift_high[select];
      end else begin
        a_lane = group_lane[select];
        a_high = group_shift_high[select];
      end
    end

    assign b_lane = col_engine_b_d.main.lane[l];
    assign a_shift = {a_high & {SHIFT_HIGH_W{row_engine_ctrl_d.slices[1]}}, a_lane.shift};
    assign b_shift = {
      col_engine_b_d.main.shift_high[l] & {SHIFT_HIGH_W{row_engine_ctrl_d.slices[1]}}, b_lane.shift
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
  // E5M2 operand, so their infinities are masked there. In sparse slots pair i takes the A
  // element that its kept B element names, and each half has its own flags.
  logic        [LANES-1:0]            a_infinite;
  logic        [LANES-1:0]            b_infinite;
  logic        [LANES-1:0]            pair_nan;
  logic        [LANES-1:0]            pair_inf_pos;
  logic        [LANES-1:0]            pair_inf_neg;
  logic        [      1:0][LANES-1:0] pruned_inf;
  logic        [      1:0]            half_nan;
  logic        [      1:0]            half_inf_pos;
  logic        [      1:0]            half_inf_neg;
  logic                               any_nan;
  logic                               any_inf_pos;
  logic                               any_inf_neg;
  logic                               high_nan;
  stage_meta_t                        meta;
  half_meta_t                         high_meta;
  stage_ctrl_t                        ctrl;

  for (genvar i = 0; i < LANES; i++) begin : g_special
    localparam int unsigned GROUP = (i % HALF_LANES) / 2;

    elem_special_t [3:0] group_special;
    elem_special_t       a_special;
    elem_special_t       b_special;
    logic                negative;

    for (genvar p = 0; p < 4; p++) begin : g_candidate
      assign group_special[p] = row_engine_a_d.main.special[4*GROUP+p];
    end

    assign a_special = row_engine_ctrl_d.sparse
        ? group_special[col_engine_b_d.sparse.kept_position[i]]
        : row_engine_a_d.main.special[i];
    assign b_special = col_engine_b_d.main.special[i];
    assign a_infinite[i] = a_special.infinite && row_engine_ctrl_d.infinite;
    assign b_infinite[i] = b_special.infinite && row_engine_ctrl_d.infinite;
    assign negative = a_special.sign ^ b_special.sign;
    assign pair_nan[i] = (a_infinite[i] && b_special.zero) || (b_infinite[i] && a_special.zero);
    assign pair_inf_pos[i] = (a_infinite[i] || b_infinite[i]) && !negative;
    assign pair_inf_neg[i] = (a_infinite[i] || b_infinite[i]) && negative;
  end

  // An A infinity at a position that no kept element of a half names meets a pruned +0
  for (genvar h = 0; h < 2; h++) begin : g_pruned
    for (genvar i = 0; i < LANES; i++) begin : g_position
      localparam int unsigned FIRST = h * HALF_LANES + 2 * (i / 4);

      logic named;

      assign named = col_engine_b_d.sparse.kept_position[FIRST] == POSITION_W'(i % 4)
          || col_engine_b_d.sparse.kept_position[FIRST+1] == POSITION_W'(i % 4);
      assign pruned_inf[h][i] = row_engine_a_d.main.special[i].infinite
          && row_engine_ctrl_d.infinite && row_engine_ctrl_d.sparse && !named;
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_half
    assign half_nan[h] = (|pair_nan[h*HALF_LANES+:HALF_LANES]) || (|pruned_inf[h]);
    assign half_inf_pos[h] = |pair_inf_pos[h*HALF_LANES+:HALF_LANES];
    assign half_inf_neg[h] = |pair_inf_neg[h*HALF_LANES+:HALF_LANES];
  end

  assign any_nan = half_nan[0] || (half_nan[1] && !row_engine_ctrl_d.sparse);
  assign any_inf_pos = half_inf_pos[0] || (half_inf_pos[1] && !row_engine_ctrl_d.sparse);
  assign any_inf_neg = half_inf_neg[0] || (half_inf_neg[1] && !row_engine_ctrl_d.sparse);

  always_comb begin
    meta.nan = any_nan || (any_inf_pos && any_inf_neg) || row_engine_a_d.main.nan
        || col_engine_b_d.main.nan || row_engine_a_d.main.scale_nan
        || col_engine_b_d.main.scale_nan;
    meta.infinite = !meta.nan && (any_inf_pos || any_inf_neg);
    meta.inf_neg = !meta.nan && any_inf_neg;
    meta.dual_nan = row_engine_a_d.dual_scale_nan || col_engine_b_d.main.scale_nan;
    meta.exp = row_engine_a_d.main.exp + col_engine_b_d.main.exp;
    meta.dual_exp = row_engine_a_d.dual_exp + col_engine_b_d.main.exp;

    high_nan = half_nan[1] || (half_inf_pos[1] && half_inf_neg[1]) || row_engine_a_d.main.nan
        || col_engine_b_d.sparse.nan || row_engine_a_d.main.scale_nan
        || col_engine_b_d.sparse.scale_nan;
    high_meta.nan = high_nan;
    high_meta.infinite = !high_nan && (half_inf_pos[1] || half_inf_neg[1]);
    high_meta.inf_neg = !high_nan && half_inf_neg[1];
    high_meta.exp = row_engine_a_d.main.exp + col_engine_b_d.sparse.exp;

    ctrl.tag.slot = row_engine_ctrl_d.slot;
    ctrl.tag.first = row_engine_ctrl_d.first;
    ctrl.tag.last = row_engine_ctrl_d.last;
    ctrl.tag.tile = row_engine_ctrl_d.tile;
    ctrl.phase = row_engine_ctrl_d.phase;
    ctrl.dual = row_engine_ctrl_d.dual;
    ctrl.sparse = row_engine_ctrl_d.sparse;
    ctrl.int8 = row_engine_ctrl_d.int8;
    ctrl.accumulate = row_engine_ctrl_d.accumulate;
    ctrl.slices = row_engine_ctrl_d.slices;
  end

  // Stage 1 registers
  logic                                           valid_s1;
  stage_ctrl_t                                    ctrl_s1;
  stage_meta_t                                    meta_s1;
  half_meta_t                                     high_meta_s1;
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
    if (sparse_enable) begin
      high_meta_s1 <= high_meta;
    end
  end

  // Stage 2: place products and compress. Each half of the lanes has its own tree. A dense
  // block merges the two pairs into one, and a sparse block keeps the upper half's pair apart.
  // The partial sums of the MXINT8 phases stay in carry-save form in the stage 2 registers
  // and join the tree of their half in the next phase as two more rows, so the final add has
  // only two operands.

  localparam int unsigned HALF_ROWS = HALF_LANES + 2;

  logic [ DPE_SUM_W-1:0]                 sum_s2;
  logic [ DPE_SUM_W-1:0]                 carry_s2;
  logic [ DPE_SUM_W-1:0]                 high_sum_s2;
  logic [ DPE_SUM_W-1:0]                 high_carry_s2;
  logic [ DPE_SUM_W-1:0]                 slice_bits_s1;
  logic [ DPE_SUM_W-1:0]                 carry_keep_s1;
  logic [ DPE_SUM_W-1:0]                 merge_mask_s1;
  logic [     LANES-1:0][ DPE_SUM_W-1:0] placed;
  logic [ HALF_ROWS-1:0][ DPE_SUM_W-1:0] low_rows;
  logic [ HALF_ROWS-1:0][ DPE_SUM_W-1:0] high_rows;
  logic [           3:0][ DPE_SUM_W-1:0] merge_rows;
  logic [     LANES-1:0][DUAL_SUM_W-1:0] dual_placed;
  logic [ DPE_SUM_W-1:0]                 low_sum;
  logic [ DPE_SUM_W-1:0]                 low_carry;
  logic [ DPE_SUM_W-1:0]                 high_sum;
  logic [ DPE_SUM_W-1:0]                 high_carry;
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

  assign merge_mask_s1 = {DPE_SUM_W{!ctrl_s1.sparse}};

  for (genvar l = 0; l < LANES; l++) begin : g_place
    logic signed [ DPE_SUM_W-1:0] extended;
    logic signed [DUAL_SUM_W-1:0] dual_extended;

    assign extended = DPE_SUM_W'($signed(product_s1[l]));
    assign placed[l] = (extended <<< shift_s1[l]) & slice_bits_s1;
    assign dual_extended = DUAL_SUM_W'($signed(dual_product_s1[l]));
    assign dual_placed[l] = dual_extended <<< dual_shift_s1[l];
  end

  assign low_rows[HALF_LANES-1:0] = placed[HALF_LANES-1:0];
  assign low_rows[HALF_LANES] = ctrl_s1.accumulate ? sum_s2 : '0;
  assign low_rows[HALF_LANES+1] = ctrl_s1.accumulate ? carry_s2 : '0;
  assign high_rows[HALF_LANES-1:0] = placed[LANES-1:HALF_LANES];
  assign high_rows[HALF_LANES] = ctrl_s1.accumulate && ctrl_s1.sparse ? high_sum_s2 : '0;
  assign high_rows[HALF_LANES+1] = ctrl_s1.accumulate && ctrl_s1.sparse ? high_carry_s2 : '0;

  czn_dpe_tree #(
      .ROWS (HALF_ROWS),
      .WIDTH(DPE_SUM_W)
  ) u_low_tree (
      .rows      (low_rows),
      .carry_keep(carry_keep_s1),
      .sum_row   (low_sum),
      .carry_row (low_carry)
  );

  czn_dpe_tree #(
      .ROWS (HALF_ROWS),
      .WIDTH(DPE_SUM_W)
  ) u_high_tree (
      .rows      (high_rows),
      .carry_keep(carry_keep_s1),
      .sum_row   (high_sum),
      .carry_row (high_carry)
  );

  // Merge of the halves. In sparse blocks the upper pair is masked, which leaves the sum of
  // the lower pair unchanged.
  assign merge_rows[0] = low_sum;
  assign merge_rows[1] = low_carry;
  assign merge_rows[2] = high_sum & merge_mask_s1;
  assign merge_rows[3] = high_carry & merge_mask_s1;

  czn_dpe_tree #(
      .ROWS (4),
      .WIDTH(DPE_SUM_W)
  ) u_merge_tree (
      .rows      (merge_rows),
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
  // still hold a sum, and reset marks them all. The upper half's registers load in sparse
  // blocks only.
  logic                         valid_s2;
  slice_mask_t                  live_s2;
  slice_mask_t                  high_live_s2;
  // The accumulate flag is only read in stage 2
  /* verilator lint_off UNUSEDSIGNAL */
  stage_ctrl_t                  ctrl_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  stage_meta_t                  meta_s2;
  half_meta_t                   high_meta_s2;
  logic        [DUAL_SUM_W-1:0] dual_sum_s2;
  logic        [DUAL_SUM_W-1:0] dual_carry_s2;
  logic                         high_enable_s1;

  assign high_enable_s1 = valid_s1 && ctrl_s1.sparse;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      live_s2 <= '1;
      high_live_s2 <= '1;
    end else begin
      valid_s2 <= valid_s1;
      if (valid_s1) begin
        live_s2 <= ctrl_s1.slices;
      end
      if (high_enable_s1) begin
        high_live_s2 <= ctrl_s1.slices;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      ctrl_s2 <= ctrl_s1;
      meta_s2 <= meta_s1;
    end
    if (high_enable_s1) begin
      high_meta_s2 <= high_meta_s1;
    end
    for (int b = 0; b < DPE_SUM_W; b++) begin
      if (valid_s1 && (slice_bits_s1[b] || live_s2[b/SLICE_W])) begin
        sum_s2[b]   <= tree_sum[b];
        carry_s2[b] <= tree_carry[b];
      end
      if (high_enable_s1 && (slice_bits_s1[b] || high_live_s2[b/SLICE_W])) begin
        high_sum_s2[b]   <= high_sum[b];
        high_carry_s2[b] <= high_carry[b];
      end
    end
    if (valid_s1 && ctrl_s1.dual) begin
      dual_sum_s2   <= dual_tree_sum;
      dual_carry_s2 <= dual_tree_carry;
    end
  end

  // Stage 3: final adds, for blocks that end with a result. Inactive slices of the stage 2
  // registers hold zero and the trees drop the carries into them, so the adders read the
  // registers as they are.

  logic [DPE_SUM_W-1:0] slice_bits_s2;
  logic [DPE_SUM_W-1:0] total;
  logic [DPE_SUM_W-1:0] high_total;
  logic                 result_s2;
  logic                 high_result_s2;

  always_comb begin
    for (int b = 0; b < DPE_SUM_W; b++) begin
      slice_bits_s2[b] = ctrl_s2.slices[b/SLICE_W];
    end
  end

  assign result_s2 = valid_s2 && (!ctrl_s2.int8 || ctrl_s2.phase == 2'(PHASES - 1));
  assign high_result_s2 = result_s2 && ctrl_s2.sparse;

  czn_dpe_adder u_adder (
      .sum_row  (sum_s2),
      .carry_row(carry_s2),
      .slices   (ctrl_s2.slices),
      .total    (total)
  );

  czn_dpe_adder u_high_adder (
      .sum_row  (high_sum_s2),
      .carry_row(high_carry_s2),
      .slices   (ctrl_s2.slices),
      .total    (high_total)
  );

  // Stage 3 registers
  logic                         valid_s3;
  logic                         dual_valid_s3;
  logic                         high_valid_s3;
  slice_mask_t                  live_s3;
  slice_mask_t                  high_live_s3;
  result_tag_t                  tag_s3;
  slice_mask_t                  slices_s3;
  stage_meta_t                  meta_s3;
  half_meta_t                   high_meta_s3;
  logic        [ DPE_SUM_W-1:0] sum_s3;
  logic        [ DPE_SUM_W-1:0] high_sum_s3;
  logic        [DUAL_SUM_W-1:0] dual_sum_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      dual_valid_s3 <= 1'b0;
      high_valid_s3 <= 1'b0;
      live_s3 <= '1;
      high_live_s3 <= '1;
    end else begin
      if (result_s2) begin
        live_s3 <= ctrl_s2.slices;
      end
      if (high_result_s2) begin
        high_live_s3 <= ctrl_s2.slices;
      end
      valid_s3 <= result_s2;
      dual_valid_s3 <= valid_s2 && ctrl_s2.dual;
      high_valid_s3 <= high_result_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (result_s2) begin
      tag_s3 <= ctrl_s2.tag;
      slices_s3 <= ctrl_s2.slices;
      meta_s3 <= meta_s2;
    end
    if (high_result_s2) begin
      high_meta_s3 <= high_meta_s2;
    end
    for (int b = 0; b < DPE_SUM_W; b++) begin
      if (result_s2 && (slice_bits_s2[b] || live_s3[b/SLICE_W])) begin
        sum_s3[b] <= total[b];
      end
      if (high_result_s2 && (slice_bits_s2[b] || high_live_s3[b/SLICE_W])) begin
        high_sum_s3[b] <= high_total[b];
      end
    end
    if (valid_s2 && ctrl_s2.dual) begin
      dual_sum_s3 <= dual_sum_s2 + dual_carry_s2;
    end
  end

  // Results, sign-extended from the top active slice. A NaN or infinite block reports a
  // zero sum, because the finite products of such a block have no meaning.
  function automatic logic signed [DPE_SUM_W-1:0] result_total(logic [DPE_SUM_W-1:0] sum,
                                                               slice_mask_t slices, logic special);
    logic signed [DPE_SUM_W-1:0] extended;
    unique case (slices)
      3'b001:  extended = DPE_SUM_W'($signed(sum[SLICE_W-1:0]));
      3'b011:  extended = DPE_SUM_W'($signed(sum[2*SLICE_W-1:0]));
      default: extended = sum;
    endcase
    return special ? '0 : extended;
  endfunction

  always_comb begin
    dpe_acc_result[0].valid = valid_s3;
    dpe_acc_result[0].slot = tag_s3.slot;
    dpe_acc_result[0].first = tag_s3.first;
    dpe_acc_result[0].last = tag_s3.last;
    dpe_acc_result[0].tile = tag_s3.tile;
    dpe_acc_result[0].nan = meta_s3.nan;
    dpe_acc_result[0].infinite = meta_s3.infinite;
    dpe_acc_result[0].infinite_neg = meta_s3.inf_neg;
    dpe_acc_result[0].total = result_total(sum_s3, slices_s3, meta_s3.nan || meta_s3.infinite);
    dpe_acc_result[0].exp = meta_s3.exp;

    dpe_acc_result[1].valid = dual_valid_s3 || high_valid_s3;
    dpe_acc_result[1].slot = tag_s3.slot;
    dpe_acc_result[1].first = tag_s3.first;
    dpe_acc_result[1].last = tag_s3.last;
    dpe_acc_result[1].tile = tag_s3.tile;
    if (high_valid_s3) begin
      dpe_acc_result[1].nan = high_meta_s3.nan;
      dpe_acc_result[1].infinite = high_meta_s3.infinite;
      dpe_acc_result[1].infinite_neg = high_meta_s3.inf_neg;
      dpe_acc_result[1].total =
          result_total(high_sum_s3, slices_s3, high_meta_s3.nan || high_meta_s3.infinite);
      dpe_acc_result[1].exp = high_meta_s3.exp;
    end else begin
      dpe_acc_result[1].nan = meta_s3.dual_nan;
      dpe_acc_result[1].infinite = 1'b0;
      dpe_acc_result[1].infinite_neg = 1'b0;
      dpe_acc_result[1].total = meta_s3.dual_nan ? '0 : DPE_SUM_W'($signed(dual_sum_s3));
      dpe_acc_result[1].exp = meta_s3.dual_exp;
    end
  end

  assign dpe_busy = row_engine_ctrl_d.valid || valid_s1 || valid_s2 || valid_s3;

endmodule
