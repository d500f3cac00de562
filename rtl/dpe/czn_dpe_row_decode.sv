// A operands of one grid row. We decode the row's 32 elements once, map them onto the 32
// multiplier lanes (in MXINT8 pairs lane 4p+q takes nibble q[1] of element 8*phase+p) and
// register the result for every engine of the row. Field groups that the format pair does
// not use keep their last value: the high shift bits outside wide pairs, the upper E2M1
// block outside the dual mode and the element flags of pairs without E5M2.
module czn_dpe_row_decode
  import czn_dpe_pkg::*;
(
    input  logic               clk,
    input  czn_pkg::opnd_bus_t opf_dpe_a_bus,
    input  czn_pkg::elem_fmt_e fmt,
    // Rows are dense in every slot
    /* verilator lint_off UNUSEDSIGNAL */
    input  decode_ctrl_t       grid_decode_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    output row_opnd_t          row_engine_a_d
);
  import czn_pkg::*;

  localparam int unsigned HALF_W = SPM_WORD_W / 2;

  // Element decode
  logic [LANES-1:0][7:0] code;
  logic [LANES-1:0]      sign;
  logic [LANES-1:0][7:0] magnitude;
  logic [LANES-1:0][4:0] shift;
  logic [LANES-1:0]      zero;
  logic [LANES-1:0]      nan;
  logic [LANES-1:0]      infinite;
  logic [LANES-1:0][3:0] dual_code;
  logic [LANES-1:0][1:0] dual_magnitude;

  for (genvar i = 0; i < LANES; i++) begin : g_element
    assign code[i] = (fmt == FMT_E2M1) ? {4'h0, opf_dpe_a_bus.data[4*i+:4]}
                                       : opf_dpe_a_bus.data[8*i+:8];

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

    // Upper block of the dual mode. E2M1 has neither NaN nor infinity.
    assign dual_code[i] = opf_dpe_a_bus.data[HALF_W+4*i+:4];
    assign dual_magnitude[i] = {dual_code[i][2:1] != 2'b00, dual_code[i][0]};
  end

  // Lane operands
  row_opnd_t decoded;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    localparam int unsigned PAIR = l / 4;
    localparam int unsigned HIGH = (l % 4) / 2;

    logic [        4:0] element;
    logic [SHIFT_W-1:0] lane_shift;

    assign element = {grid_decode_ctrl.phase, 3'(PAIR)};

    always_comb begin
      if (grid_decode_ctrl.int8) begin
        decoded.main.lane[l].nibble = magnitude[element][4*HIGH+:4];
        decoded.main.lane[l].sign = sign[element];
        lane_shift = SHIFT_W'(shift[element]) + SHIFT_W'(4 * HIGH);
      end else if (grid_decode_ctrl.dual) begin
        decoded.main.lane[l].nibble = {dual_magnitude[l], magnitude[l][1:0]};
        decoded.main.lane[l].sign = sign[l];
        lane_shift = SHIFT_W'(shift[l]);
      end else begin
        decoded.main.lane[l].nibble = magnitude[l][3:0];
        decoded.main.lane[l].sign = sign[l];
        lane_shift = SHIFT_W'(shift[l]);
      end
    end

    assign decoded.main.lane[l].shift = lane_shift[SHIFT_LOW_W-1:0];
    assign decoded.main.shift_high[l] = lane_shift[SHIFT_W-1:SHIFT_LOW_W];
    assign decoded.main.special[l] = '{sign: sign[l], infinite : infinite[l], zero: zero[l]};

    assign decoded.dual[l].sign = dual_code[l][3];
    assign decoded.dual[l].shift = (dual_code[l][2:1] != 2'b00) ? dual_code[l][2:1] - 2'd1 : 2'd0;
  end

  // Block flags and the exponent of the smallest step, scale included
  assign decoded.main.nan = |nan;
  assign decoded.main.scale_nan = opf_dpe_a_bus.scale0 == 8'(SCALE_NAN);
  assign decoded.main.exp = DPE_EXP_W'(int'(opf_dpe_a_bus.scale0) - SCALE_BIAS + lsb_exponent(fmt));
  assign decoded.dual_scale_nan = opf_dpe_a_bus.scale1 == 8'(SCALE_NAN);
  assign decoded.dual_exp = DPE_EXP_W'(int'(opf_dpe_a_bus.scale1) - SCALE_BIAS + lsb_exponent(
      FMT_E2M1
  ));

  // Distribution registers
  logic wide_enable;
  logic dual_enable;
  logic special_enable;

  assign wide_enable = grid_decode_ctrl.valid && grid_decode_ctrl.wide;
  assign dual_enable = grid_decode_ctrl.valid && grid_decode_ctrl.dual;
  assign special_enable = grid_decode_ctrl.valid && grid_decode_ctrl.infinite;

  always_ff @(posedge clk) begin
    if (grid_decode_ctrl.valid) begin
      row_engine_a_d.main.lane <= decoded.main.lane;
      row_engine_a_d.main.nan <= decoded.main.nan;
      row_engine_a_d.main.scale_nan <= decoded.main.scale_nan;
      row_engine_a_d.main.exp <= decoded.main.exp;
    end
    if (wide_enable) begin
      row_engine_a_d.main.shift_high <= decoded.main.shift_high;
    end
    if (special_enable) begin
      row_engine_a_d.main.special <= decoded.main.special;
    end
    if (dual_enable) begin
      row_engine_a_d.dual <= decoded.dual;
      row_engine_a_d.dual_scale_nan <= decoded.dual_scale_nan;
      row_engine_a_d.dual_exp <= decoded.dual_exp;
    end
  end

endmodule
