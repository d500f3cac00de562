// Quantizes one block of 32 normalized values with the scale of its largest
// exponent. The first stage derives the scale and its lower limit, the second
// gives each element its rounding shift and exponent field, the third rounds
// to nearest even and saturates, and the fourth signs the codes and packs them
// into a scratchpad word. The pipeline never stalls, so callers reserve room
// for its output first.
module czn_qnt_block
  import czn_pkg::*;
  import czn_qnt_pkg::*;
#(
    parameter int unsigned META_W = 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    input  elem_fmt_e              in_fmt,
    input  qnt_elem_t [ LANES-1:0] in_elem,
    input  biased_t                in_max,
    input  logic                   in_upper,
    input  logic      [META_W-1:0] in_meta,
    output logic                   out_valid,
    output scale_t                 out_scale,
    output spm_word_t              out_data,
    output spm_mask_t              out_mask,
    output logic      [META_W-1:0] out_meta
);

  typedef struct packed {
    logic               sign;
    logic               zero;
    logic [SIG_W-1:0]   sig;
    logic               sticky;
    logic [SHIFT_W-1:0] shift;
    logic [BASE_W-1:0]  base;
  } round_in_t;

  typedef struct packed {
    logic             sign;
    logic [MAG_W-1:0] magnitude;
  } code_in_t;

  localparam int unsigned WIDE_W = 2 * SIG_W + 1;
  localparam int unsigned LIMIT_W = EXP_W + 1;

  logic s_valid_q;
  elem_fmt_e s_fmt_q;
  scale_t s_scale_q;
  logic signed [LIMIT_W-1:0] s_limit_q;
  logic [SHIFT_W-1:0] s_shift_q;
  logic s_upper_q;
  logic [META_W-1:0] s_meta_q;
  qnt_elem_t [LANES-1:0] s_elem_q;
  scale_t s_scale;
  logic signed [LIMIT_W-1:0] s_limit;

  logic a_valid_q;
  elem_fmt_e a_fmt_q;
  scale_t a_scale_q;
  logic a_upper_q;
  logic [META_W-1:0] a_meta_q;
  round_in_t [LANES-1:0] a_elem_q;
  round_in_t [LANES-1:0] a_elem;

  logic b_valid_q;
  elem_fmt_e b_fmt_q;
  scale_t b_scale_q;
  logic b_upper_q;
  logic [META_W-1:0] b_meta_q;
  code_in_t [LANES-1:0] b_code_q;
  code_in_t [LANES-1:0] b_code;

  logic c_valid_q;
  scale_t c_scale_q;
  logic [META_W-1:0] c_meta_q;
  spm_word_t c_data_q;
  spm_mask_t c_mask_q;
  logic [LANES-1:0][ELEM_W-1:0] c_codes;
  spm_word_t c_data;
  spm_mask_t c_mask;

  // Block scale
  // The scale plus emin is registered once here, so the per-lane step below
  // has a single subtract and never sees the scale's compare or the format.
  assign s_scale = scale_of(in_max, in_fmt);
  assign s_limit = LIMIT_W'(s_scale) + LIMIT_W'(fmt_emin(in_fmt));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_valid_q <= 1'b0;
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
    end else begin
      s_valid_q <= in_valid;
      a_valid_q <= s_valid_q;
      b_valid_q <= a_valid_q;
      c_valid_q <= b_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s_fmt_q   <= in_fmt;
      s_scale_q <= s_scale;
      s_limit_q <= s_limit;
      s_shift_q <= SHIFT_W'(SIG_W - 1 - fmt_mant_bits(in_fmt));
      s_upper_q <= in_upper;
      s_meta_q  <= in_meta;
      s_elem_q  <= in_elem;
    end
  end

  // Per-element shift
  always_comb begin
    logic signed [LIMIT_W-1:0] exp_wide;
    logic signed [LIMIT_W-1:0] below;
    logic signed [LIMIT_W-1:0] above;
    logic [SHIFT_W:0] shift_wide;
    for (int lane = 0; lane < LANES; lane++) begin
      // below > 0 counts binades under the smallest normal of the format
      exp_wide = {s_elem_q[lane].exp[EXP_W-1], s_elem_q[lane].exp};
      below = s_limit_q - exp_wide;
      above = exp_wide - s_limit_q;
      shift_wide = {1'b0, s_shift_q};
      if (below > 0) begin
        // Only a shift up to SHIFT_MAX matters, so a narrow add is enough
        shift_wide = (below > LIMIT_W'(SHIFT_MAX)) ? (SHIFT_W + 1)'(SHIFT_MAX) + shift_wide :
            (SHIFT_W + 1)'(below) + shift_wide;
      end
      a_elem[lane].sign = s_elem_q[lane].sign;
      a_elem[lane].zero = !s_elem_q[lane].sig[SIG_W-1];
      a_elem[lane].sig = s_elem_q[lane].sig;
      a_elem[lane].sticky = s_elem_q[lane].sticky;
      a_elem[lane].shift = (shift_wide > (SHIFT_W + 1)'(SHIFT_MAX)) ? SHIFT_MAX :
          SHIFT_W'(shift_wide);
      a_elem[lane].base = (above > 0) ? BASE_W'(above) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (s_valid_q) begin
      a_fmt_q   <= s_fmt_q;
      a_scale_q <= s_scale_q;
      a_upper_q <= s_upper_q;
      a_meta_q  <= s_meta_q;
      a_elem_q  <= a_elem;
    end
  end

  // Round to nearest even and saturate
  always_comb begin
    logic [WIDE_W-1:0] wide;
    logic [SIG_W-1:0] kept;
    logic round_bit;
    logic sticky;
    logic increment;
    logic [MAG_W-1:0] magnitude;
    for (int lane = 0; lane < LANES; lane++) begin
      wide = {a_elem_q[lane].sig, {(SIG_W + 1) {1'b0}}} >> a_elem_q[lane].shift;
      kept = wide[WIDE_W-1-:SIG_W];
      round_bit = wide[SIG_W];
      sticky = (|wide[SIG_W-1:0]) || a_elem_q[lane].sticky;
      increment = round_bit && (sticky || kept[0]);
      magnitude = (MAG_W'(a_elem_q[lane].base) << fmt_mant_bits(a_fmt_q)) + MAG_W'(kept) +
          MAG_W'(increment);
      if (a_elem_q[lane].zero || (a_scale_q == scale_t'(SCALE_NAN))) begin
        magnitude = '0;
      end else if (magnitude > fmt_max_code(a_fmt_q)) begin
        magnitude = fmt_max_code(a_fmt_q);
      end
      // A NaN block gives +0 elements
      b_code[lane].sign = a_elem_q[lane].sign && (a_scale_q != scale_t'(SCALE_NAN));
      b_code[lane].magnitude = magnitude;
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid_q) begin
      b_fmt_q   <= a_fmt_q;
      b_scale_q <= a_scale_q;
      b_upper_q <= a_upper_q;
      b_meta_q  <= a_meta_q;
      b_code_q  <= b_code;
    end
  end

  // Sign and pack
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (b_fmt_q == FMT_INT8) begin
        c_codes[lane] = b_code_q[lane].sign ? ELEM_W'(-b_code_q[lane].magnitude) :
            ELEM_W'(b_code_q[lane].magnitude);
      end else begin
        c_codes[lane] = ELEM_W'(b_code_q[lane].magnitude) |
            (ELEM_W'(b_code_q[lane].sign) << fmt_sign_bit(b_fmt_q));
      end
    end

    c_data = '0;
    c_mask = '1;
    if (b_fmt_q == FMT_E2M1) begin
      for (int pair = 0; pair < LANES / 2; pair++) begin
        c_data[(b_upper_q?SPM_WORD_W/2 : 0)+8*pair+:8] = {
          c_codes[2*pair+1][3:0], c_codes[2*pair][3:0]
        };
      end
      c_mask = b_upper_q ? {{(SPM_WORD_BYTES / 2) {1'b1}}, {(SPM_WORD_BYTES / 2) {1'b0}}} :
          {{(SPM_WORD_BYTES / 2) {1'b0}}, {(SPM_WORD_BYTES / 2) {1'b1}}};
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        c_data[ELEM_W*lane+:ELEM_W] = c_codes[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid_q) begin
      c_scale_q <= b_scale_q;
      c_meta_q  <= b_meta_q;
      c_data_q  <= c_data;
      c_mask_q  <= c_mask;
    end
  end

  assign out_valid = c_valid_q;
  assign out_scale = c_scale_q;
  assign out_data  = c_data_q;
  assign out_mask  = c_mask_q;
  assign out_meta  = c_meta_q;

endmodule
