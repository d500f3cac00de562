// B operands of one grid column. We decode the column's 32 elements once, map them onto the
// multiplier lanes (in MXINT8 pairs lane 4p+q takes nibble q[0] of element 8*phase+p) and
// register the result for every engine of the column. In sparse slots the bus holds two
// compressed blocks, lane 16h+e takes kept element e of block h (MXINT8: lane 16h+4p+q takes
// kept element 4*phase+p), and the metadata becomes a 2-bit A select per lane. The high shift
// bits outside wide pairs, the element flags and kept positions of pairs without E5M2 and the
// sparse fields of dense slots keep their last value.
module czn_dpe_col_decode
  import czn_dpe_pkg::*;
(
    input  logic                clk,
    input  czn_pkg::opnd_bus_t  opf_dpe_b_bus,
    input  czn_pkg::opnd_meta_t opf_dpe_b_meta,
    input  czn_pkg::elem_fmt_e  fmt,
    // The B side has no dual half
    /* verilator lint_off UNUSEDSIGNAL */
    input  decode_ctrl_t        grid_decode_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    output col_opnd_t           col_engine_b_d
);
  import czn_pkg::*;

  localparam int unsigned HALF_W = SPM_WORD_W / 2;

  logic [LANES-1:0][POSITION_W-1:0] position;

  assign position = opf_dpe_b_meta;

  // Element decode. Sparse E2M1 blocks sit in the low 64 bits of each half.
  logic [LANES-1:0][7:0] code;
  logic [LANES-1:0]      sign;
  logic [LANES-1:0][7:0] magnitude;
  logic [LANES-1:0][4:0] shift;
  logic [LANES-1:0]      zero;
  logic [LANES-1:0]      nan;
  logic [LANES-1:0]      infinite;

  for (genvar i = 0; i < LANES; i++) begin : g_element
    logic [3:0] nibble;

    if (i < HALF_LANES) begin : g_low
      assign nibble = opf_dpe_b_bus.data[4*i+:4];
    end else begin : g_high
      assign nibble = grid_decode_ctrl.sparse ? opf_dpe_b_bus.data[HALF_W+4*(i-HALF_LANES)+:4]
                                              : opf_dpe_b_bus.data[4*i+:4];
    end

    assign code[i] = (fmt == FMT_E2M1) ? {4'h0, nibble} : opf_dpe_b_bus.data[8*i+:8];

    czn_dpe_decode u_decode (
        .fmt      (fmt),
        .code     (code[i]),
        .sign     (sign[i]),
        .magnitude(magnitude[i]),
        .shift    (shift[i]),
        .zero     (zero[i]),
        .nan      (nan[i]),
        .infinite (infinite[i])
    );
  end

  // Lane operands and selects
  col_opnd_t decoded;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    localparam int unsigned PAIR = l / 4;
    localparam int unsigned KEPT_PAIR = (l % HALF_LANES) / 4;
    localparam int unsigned HALF = l / HALF_LANES;
    localparam int unsigned HIGH = l % 2;

    logic [        4:0] dense_element;
    logic [        4:0] sparse_element;
    logic [        4:0] element;
    logic [SHIFT_W-1:0] lane_shift;

    assign dense_element = {grid_decode_ctrl.phase, 3'(PAIR)};
    assign sparse_element = {1'(HALF), grid_decode_ctrl.phase, 2'(KEPT_PAIR)};
    assign element = grid_decode_ctrl.sparse ? sparse_element : dense_element;

    always_comb begin
      if (grid_decode_ctrl.int8) begin
        decoded.main.lane[l].nibble = magnitude[element][4*HIGH+:4];
        decoded.main.lane[l].sign = sign[element];
        lane_shift = SHIFT_W'(shift[element]) + SHIFT_W'(4 * HIGH);
        decoded.sparse.lane_select[l] = position[sparse_element];
      end else begin
        decoded.main.lane[l].nibble = magnitude[l][3:0];
        decoded.main.lane[l].sign = sign[l];
        lane_shift = SHIFT_W'(shift[l]);
        decoded.sparse.lane_select[l] = position[l];
      end
    end

    assign decoded.main.lane[l].shift = lane_shift[SHIFT_LOW_W-1:0];
    assign decoded.main.shift_high[l] = lane_shift[SHIFT_W-1:SHIFT_LOW_W];
    assign decoded.main.special[l] = '{sign: sign[l], infinite : infinite[l], zero: zero[l]};
  end

  assign decoded.sparse.kept_position = position;

  // Block flags and the exponent of the smallest step, scale included. A sparse slot splits
  // the NaN flag between its two blocks.
  logic low_nan;
  logic high_nan;

  assign low_nan = |nan[HALF_LANES-1:0];
  assign high_nan = |nan[LANES-1:HALF_LANES];

  assign decoded.main.nan = low_nan || (high_nan && !grid_decode_ctrl.sparse);
  assign decoded.main.scale_nan = opf_dpe_b_bus.scale0 == 8'(SCALE_NAN);
  assign decoded.main.exp = DPE_EXP_W'(int'(opf_dpe_b_bus.scale0) - SCALE_BIAS + lsb_exponent(fmt));
  assign decoded.sparse.nan = high_nan;
  assign decoded.sparse.scale_nan = opf_dpe_b_bus.scale1 == 8'(SCALE_NAN);
  assign decoded.sparse.exp = DPE_EXP_W'(int'(opf_dpe_b_bus.scale1) - SCALE_BIAS + lsb_exponent(
      fmt
  ));

  // Distribution registers
  logic wide_enable;
  logic special_enable;
  logic sparse_enable;
  logic position_enable;

  assign wide_enable = grid_decode_ctrl.valid && grid_decode_ctrl.wide;
  assign special_enable = grid_decode_ctrl.valid && grid_decode_ctrl.infinite;
  assign sparse_enable = grid_decode_ctrl.valid && grid_decode_ctrl.sparse;
  assign position_enable = sparse_enable && grid_decode_ctrl.infinite;

  always_ff @(posedge clk) begin
    if (grid_decode_ctrl.valid) begin
      col_engine_b_d.main.lane <= decoded.main.lane;
      col_engine_b_d.main.nan <= decoded.main.nan;
      col_engine_b_d.main.scale_nan <= decoded.main.scale_nan;
      col_engine_b_d.main.exp <= decoded.main.exp;
    end
    if (wide_enable) begin
      col_engine_b_d.main.shift_high <= decoded.main.shift_high;
    end
    if (special_enable) begin
      col_engine_b_d.main.special <= decoded.main.special;
    end
    if (sparse_enable) begin
      col_engine_b_d.sparse.lane_select <= decoded.sparse.lane_select;
      col_engine_b_d.sparse.nan <= decoded.sparse.nan;
      col_engine_b_d.sparse.scale_nan <= decoded.sparse.scale_nan;
      col_engine_b_d.sparse.exp <= decoded.sparse.exp;
    end
    if (position_enable) begin
      col_engine_b_d.sparse.kept_position <= decoded.sparse.kept_position;
    end
  end

endmodule
