// Assertions for czn_qnt_block: the lane stage's shift and exponent field
module czn_qnt_block_chk
  import czn_pkg::*;
  import czn_qnt_pkg::*;
#(
    parameter int unsigned ROUND_W = 20
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               stage_valid,
    input elem_fmt_e                          stage_fmt,
    input scale_t                             stage_scale,
    input qnt_elem_t [LANES-1:0]              stage_elem,
    input logic      [LANES-1:0][ROUND_W-1:0] lane_round
);

  // Same layout as the block's round_in_t
  typedef struct packed {
    logic               sign;
    logic               zero;
    logic [SIG_W-1:0]   sig;
    logic               sticky;
    logic [SHIFT_W-1:0] shift;
    logic [BASE_W-1:0]  base;
  } round_view_t;

  // Expected fields in integer arithmetic, from the format and the registered scale
  function automatic int below_of(scale_t scale, elem_fmt_e fmt, logic signed [EXP_W-1:0] exp);
    return int'(scale) + int'(fmt_emin(fmt)) - int'(exp);
  endfunction

  function automatic logic [SHIFT_W-1:0] shift_of(int below, elem_fmt_e fmt);
    int shift;
    shift = int'(SIG_W) - 1 - int'(fmt_mant_bits(fmt)) + ((below > 0) ? below : 0);
    return (shift > int'(SHIFT_MAX)) ? SHIFT_MAX : SHIFT_W'(shift);
  endfunction

  function automatic logic [BASE_W-1:0] base_of(int below);
    return (below < 0) ? BASE_W'(-below) : '0;
  endfunction

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // Only the shift and base fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    round_view_t view;
    /* verilator lint_on UNUSEDSIGNAL */
    int below;
    logic [SHIFT_W-1:0] shift_expected;
    logic [BASE_W-1:0] base_expected;

    assign view = round_view_t'(lane_round[lane]);
    assign below = below_of(stage_scale, stage_fmt, stage_elem[lane].exp);
    assign shift_expected = shift_of(below, stage_fmt);
    assign base_expected = base_of(below);

    assert_lane_shift :
    assert property (@(posedge clk) disable iff (!rst_n)
        stage_valid |-> (view.shift == shift_expected));
    assert_lane_base :
    assert property (@(posedge clk) disable iff (!rst_n)
        stage_valid |-> (view.base == base_expected));
  end

endmodule
