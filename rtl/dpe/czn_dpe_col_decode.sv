// B operands of one grid column. We decode the column's 32 elements once, map them onto the
// multiplier lanes (in MXINT8 pairs lane 4p+q takes nibble q[0] of element 8*phase+p) and
// register the result for every engine of the column. The high shift bits outside wide
// pairs and the element flags of pairs without E5M2 keep their last value.
module czn_dpe_col_decode
  import czn_dpe_pkg::*;
(
    input  logic               clk,
    input  czn_pkg::opnd_bus_t opf_dpe_b_bus,
    input  czn_pkg::elem_fmt_e fmt,
    // The B side has no dual half
    /* verilator lint_off UNUSEDSIGNAL */
    input  decode_ctrl_t       grid_decode_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    output side_opnd_t         col_engine_b_d
);
  import czn_pkg::*;

  // Element decode
  logic [LANES-1:0][7:0] code;
  logic [LANES-1:0]      sign;
  logic [LANES-1:0][7:0] magnitude;
  logic [LANES-1:0][4:0] shift;
  logic [LANES-1:0]      zero;
  logic [LANES-1:0]      nan;
  logic [LANES-1:0]      infinite;

  for (genvar i = 0; i < LANES; i++) begin : g_element
    assign code[i] = (fmt == FMT_E2M1) ? {4'h0, opf_dpe_b_bus.data[4*i+:4]}
                                       : opf_dpe_b_bus.data[8*i+:8];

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

  // Lane operands
  side_opnd_t decoded;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    localparam int unsigned PAIR = l / 4;
    localparam int unsigned HIGH = l % 2;

    logic [        4:0] element;
    logic [SHIFT_W-1:0] lane_shift;

    assign element = {grid_decode_ctrl.phase, 3'(PAIR)};

    always_comb begin
      if (grid_decode_ctrl.int8) begin
        decoded.lane[l].nibble = magnitude[element][4*HIGH+:4];
        decoded.lane[l].sign = sign[element];
        lane_shift = SHIFT_W'(shift[element]) + SHIFT_W'(4 * HIGH);
      end else begin
        decoded.lane[l].nibble = magnitude[l][3:0];
        decoded.lane[l].sign = sign[l];
        lane_shift = SHIFT_W'(shift[l]);
      end
    end

    assign decoded.lane[l].shift = lane_shift[SHIFT_LOW_W-1:0];
    assign decoded.shift_high[l] = lane_shift[SHIFT_W-1:SHIFT_LOW_W];
    assign decoded.special[l] = '{sign: sign[l], infinite : infinite[l], zero: zero[l]};
  end

  // Block flags and the exponent of the smallest step, scale included
  assign decoded.nan = |nan;
  assign decoded.scale_nan = opf_dpe_b_bus.scale0 == 8'(SCALE_NAN);
  assign decoded.exp = DPE_EXP_W'(int'(opf_dpe_b_bus.scale0) - SCALE_BIAS + lsb_exponent(fmt));

  // Distribution registers
  logic wide_enable;
  logic special_enable;

  assign wide_enable = grid_decode_ctrl.valid && grid_decode_ctrl.wide;
  assign special_enable = grid_decode_ctrl.valid && grid_decode_ctrl.infinite;

  always_ff @(posedge clk) begin
    if (grid_decode_ctrl.valid) begin
      col_engine_b_d.lane <= decoded.lane;
      col_engine_b_d.nan <= decoded.nan;
      col_engine_b_d.scale_nan <= decoded.scale_nan;
      col_engine_b_d.exp <= decoded.exp;
    end
    if (wide_enable) begin
      col_engine_b_d.shift_high <= decoded.shift_high;
    end
    if (special_enable) begin
      col_engine_b_d.special <= decoded.special;
    end
  end

  // The B bus carries one scale, and E2M1 B blocks fill only the lower half
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SCALE_W-1:0] unused_scale1;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_scale1 = opf_dpe_b_bus.scale1;

endmodule
