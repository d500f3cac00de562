// Bank set, read-modify-write set and row of one scratchpad request
module czn_spm_decode #(
    parameter czn_pkg::czn_build_e BUILD = czn_pkg::CZN_BUILD_SMALL,
    parameter int unsigned WORDS = 1,
    parameter bit WRITE = 1'b0,
    // A port that reaches one store only ignores the store flag of its address
    parameter bit ELEM_ONLY = 1'b0,
    parameter bit SCALE_ONLY = 1'b0,
    localparam int unsigned ELEM_BANKS = czn_pkg::build_elem_banks(BUILD),
    localparam int unsigned BANKS = ELEM_BANKS + czn_pkg::SCALE_BANKS,
    localparam int unsigned ROW_W = $clog2(czn_pkg::build_elem_bank_words(BUILD))
) (
    // The port fixes the direction, so the write bit of the command is not
    // decoded, and read ports leave the mask unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input  czn_pkg::spm_cmd_t              req,
    input  logic               [WORDS-1:0] req_word_en,
    input  czn_pkg::spm_mask_t [WORDS-1:0] req_wmask,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic               [BANKS-1:0] req_banks,
    output logic               [BANKS-1:0] req_rmw_banks,
    output logic               [ROW_W-1:0] req_row
);

  import czn_pkg::*;

  localparam int unsigned ELEM_SEL_W = $clog2(ELEM_BANKS);
  localparam int unsigned WORD_SEL_W = $clog2(WORDS);
  localparam int unsigned GROUPS = ELEM_BANKS / WORDS;
  localparam int unsigned SCALE_SEL_W = $clog2(SCALE_BANKS);
  localparam int unsigned SCALE_ROW_W = $clog2(build_scale_bank_words(BUILD));
  localparam int unsigned SCALE_FLAG = SPM_WADDR_W - 1;

  logic scale;
  logic [ELEM_SEL_W-1:0] elem_bank;
  logic [SCALE_SEL_W-1:0] scale_bank;
  logic [WORDS-1:0] word_access;
  logic [WORDS-1:0] word_rmw;

  assign scale = SCALE_ONLY || (!ELEM_ONLY && req.addr[SCALE_FLAG]);
  assign elem_bank = req.addr[ELEM_SEL_W-1:0];
  assign scale_bank = req.addr[SCALE_SEL_W-1:0];

  // Words that touch a bank
  // A write word with an empty mask is skipped, and one with a partial mask
  // needs the bank for a second cycle.
  for (genvar i = 0; i < WORDS; i++) begin : g_word
    if (WRITE) begin : g_write
      assign word_access[i] = req_word_en[i] && (|req_wmask[i]);
      assign word_rmw[i] = word_access[i] && !(&req_wmask[i]);
    end else begin : g_read
      assign word_access[i] = req_word_en[i];
      assign word_rmw[i] = 1'b0;
    end
  end

  // Element banks
  // The request is aligned to WORDS, so its low address bits are ignored and
  // word i always lands in a bank whose index is i modulo WORDS.
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic hit;

    assign hit = !scale && ((elem_bank >> WORD_SEL_W) == ELEM_SEL_W'(g));

    for (genvar i = 0; i < WORDS; i++) begin : g_word
      assign req_banks[g*WORDS+i] = hit && word_access[i];
      assign req_rmw_banks[g*WORDS+i] = hit && word_rmw[i];
    end
  end

  // Scale banks, word 0 only
  for (genvar s = 0; s < SCALE_BANKS; s++) begin : g_scale
    logic hit;

    assign hit = scale && (scale_bank == SCALE_SEL_W'(s));
    assign req_banks[ELEM_BANKS+s] = hit && word_access[0];
    assign req_rmw_banks[ELEM_BANKS+s] = hit && word_rmw[0];
  end

  // Row within the bank
  always_comb begin
    req_row = '0;
    if (scale) begin
      req_row[SCALE_ROW_W-1:0] = req.addr[SCALE_SEL_W+:SCALE_ROW_W];
    end else begin
      req_row = req.addr[ELEM_SEL_W+:ROW_W];
    end
  end

endmodule
