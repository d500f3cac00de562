// Quantizer widths, records and element format constants
package czn_qnt_pkg;

  import czn_pkg::*;

  localparam int unsigned LANES = BLOCK_ELEMS;
  localparam int unsigned HALF_LANES = LANES / 2;
  localparam int unsigned INDEX_W = $clog2(LANES);
  localparam int unsigned COUNT_W = INDEX_W + 1;
  localparam int unsigned TILES_W = 11;
  localparam int unsigned BYTE_ADDR_W = SPM_FIELD_W;
  localparam int unsigned WORD_SHIFT = $clog2(SPM_WORD_BYTES);
  localparam int unsigned BIASED_W = 8;
  localparam int unsigned EXP_W = 10;
  localparam int unsigned SIG_W = 8;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned BASE_W = 5;
  localparam int unsigned MAG_W = 9;
  localparam int unsigned PAIR_W = QNT_RD_WORDS * SPM_WORD_W;
  // Lanes per group maximum that the unpacker registers for the row path
  localparam int unsigned GROUP_LANES = 4;
  localparam int unsigned GROUPS = LANES / GROUP_LANES;
  localparam int unsigned RSP_DEPTH = 8;
  // 2:4 pruning: two kept positions of two bits for each group of four lanes
  localparam int unsigned KEEP_W = 2 * GROUPS * 2;
  localparam int unsigned META_WORDS = LANES * SPARSE_META_W / SPM_WORD_W;
  localparam int unsigned META_ROWS_PER_WORD = SPM_WORD_W / SPARSE_META_W;
  localparam logic [SPARSE_META_W-1:0] META_ZERO_ROW = 32'h4444_4444;
  // Metadata window of two K blocks, the alignment of meta_addr
  localparam int unsigned META_WINDOW_BYTES = 2 * META_STRIDE_UNIT;
  localparam int unsigned META_WINDOW_BITS = $clog2(META_WINDOW_BYTES);
  // Write queues. A row queue holds about half a tile of blocks that wait for the reader to
  // leave their bank, besides the rows in the pipeline, and a column queue about four.
  localparam int unsigned ROW_QUEUE_DEPTH = 32;
  localparam int unsigned COL_QUEUE_DEPTH = 16;
  localparam int unsigned SCALE_QUEUE_DEPTH = 8;
  localparam int unsigned ROW_LEVEL_W = $clog2(ROW_QUEUE_DEPTH + 1);
  localparam int unsigned COL_LEVEL_W = $clog2(COL_QUEUE_DEPTH + 1);
  localparam int unsigned SCALE_LEVEL_W = $clog2(SCALE_QUEUE_DEPTH + 1);

  localparam logic [BIASED_W-1:0] BIASED_SPECIAL = 8'hFF;
  // A rounding shift past the whole significand and its round bit leaves only sticky
  localparam logic [SHIFT_W-1:0] SHIFT_MAX = 4'd9;

  typedef logic [BIASED_W-1:0] biased_t;
  typedef logic [SCALE_W-1:0] scale_t;
  typedef logic [BYTE_ADDR_W-1:0] byte_addr_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [INDEX_W-1:0] index_t;

  // FP32 value ready for rounding. exp is the biased exponent of the leading
  // one, at or below zero for a normalized subnormal, and 255 for NaN or infinity.
  // sig holds the leading one and the next seven bits, and sticky the rest.
  // A zero has sig[7] clear.
  typedef struct packed {
    logic                    sign;
    logic signed [EXP_W-1:0] exp;
    logic [SIG_W-1:0]        sig;
    logic                    sticky;
  } qnt_elem_t;

  // Destination of one element block. upper places an E2M1 block in bytes 16 to 31. A compressed
  // row block is a half word (upper) or, for E2M1, a quarter word (upper, quarter).
  typedef struct packed {
    spm_waddr_t waddr;
    logic       upper;
    logic       quarter;
  } qnt_place_t;

  typedef logic [KEEP_W-1:0] keep_t;

  // One bit for each pair of lanes a < b in a group of four, set when lane b ranks strictly above
  // lane a. Pairs in the order (0,1) (0,2) (0,3) (1,2) (1,3) (2,3).
  localparam int unsigned GROUP_PAIRS = 6;
  typedef logic [GROUPS-1:0][GROUP_PAIRS-1:0] rank_t;

  function automatic int unsigned pair_index(int unsigned low, int unsigned high);
    return (low == 0) ? high - 1 : (low == 1) ? high + 1 : 5;
  endfunction

  // Lanes of a group that pruning keeps: those with fewer than two lanes ranked above them
  function automatic logic [GROUP_LANES-1:0] kept_of(logic [GROUP_PAIRS-1:0] higher);
    logic [GROUP_LANES-1:0] kept;
    for (int i = 0; i < GROUP_LANES; i++) begin
      logic [1:0] above;
      above = '0;
      for (int j = 0; j < GROUP_LANES; j++) begin
        if (j < i) begin
          above += 2'(!higher[pair_index(j, i)]);
        end else if (j > i) begin
          above += 2'(higher[pair_index(i, j)]);
        end
      end
      kept[i] = (above < 2'd2);
    end
    return kept;
  endfunction

  // Positions of the two kept lanes of a group, the lower one in bits [1:0]
  function automatic logic [3:0] positions_of(logic [GROUP_LANES-1:0] kept);
    case (kept)
      4'b0011: return {2'd1, 2'd0};
      4'b0101: return {2'd2, 2'd0};
      4'b1001: return {2'd3, 2'd0};
      4'b0110: return {2'd2, 2'd1};
      4'b1010: return {2'd3, 2'd1};
      default: return {2'd3, 2'd2};
    endcase
  endfunction

  // Settings of one job. Jobs overlap in the pipeline, so every read carries them.
  typedef struct packed {
    elem_fmt_e  fmt;
    logic       src_bf16;
    logic       row_en;
    logic       col_en;
    logic       prune;
    spm_waddr_t col_stride_words;
  } qnt_mode_t;

  // Travels with every source read. job alternates from one job to the next.
  typedef struct packed {
    qnt_mode_t  mode;
    logic       job;
    index_t     row;
    logic       half;
    logic       row_end;
    logic       tile_end;
    logic       job_end;
    count_t     rows;
    count_t     cols;
    qnt_place_t row_place;
    spm_waddr_t row_scale_waddr;
    qnt_place_t col_place;
    spm_waddr_t col_scale_waddr;
    spm_waddr_t meta_waddr;
  } qnt_tag_t;

  // One element block for a write port. A block with has_scale goes out
  // together with the next scale word of its queue. job_end marks the last
  // block of a job, and job is the tag's job bit.
  typedef struct packed {
    spm_waddr_t waddr;
    spm_word_t  data;
    spm_mask_t  mask;
    logic       has_scale;
    logic       job_end;
    logic       job;
  } qnt_block_t;

  typedef struct packed {
    spm_waddr_t waddr;
    spm_word_t  data;
  } qnt_scale_t;

  // Banks of the element store followed by those of the scale store, as the arbiter numbers them
  function automatic int unsigned bank_count(czn_build_e build);
    return build_elem_banks(build) + SCALE_BANKS;
  endfunction

  // Element formats
  function automatic logic [2:0] fmt_mant_bits(elem_fmt_e fmt);
    case (fmt)
      FMT_E4M3: return 3'd3;
      FMT_E5M2: return 3'd2;
      FMT_E2M3: return 3'd3;
      FMT_E3M2: return 3'd2;
      FMT_E2M1: return 3'd1;
      default:  return 3'd6;
    endcase
  endfunction

  // Exponent of the format's largest normal (emax)
  function automatic biased_t fmt_emax(elem_fmt_e fmt);
    case (fmt)
      FMT_E4M3: return 8'd8;
      FMT_E5M2: return 8'd15;
      FMT_E2M3: return 8'd2;
      FMT_E3M2: return 8'd4;
      FMT_E2M1: return 8'd2;
      default:  return 8'd0;
    endcase
  endfunction

  // Exponent of the smallest normal. MXINT8 acts as a format whose codes are all
  // subnormal with a step of 2^-6.
  function automatic logic signed [EXP_W-1:0] fmt_emin(elem_fmt_e fmt);
    case (fmt)
      FMT_E4M3: return -10'sd6;
      FMT_E5M2: return -10'sd14;
      FMT_E3M2: return -10'sd2;
      default:  return 10'sd0;
    endcase
  endfunction

  function automatic logic [MAG_W-1:0] fmt_max_code(elem_fmt_e fmt);
    case (fmt)
      FMT_E4M3: return 9'h07E;
      FMT_E5M2: return 9'h07B;
      FMT_E2M3: return 9'h01F;
      FMT_E3M2: return 9'h01F;
      FMT_E2M1: return 9'h007;
      default:  return 9'h07F;
    endcase
  endfunction

  function automatic logic [2:0] fmt_sign_bit(elem_fmt_e fmt);
    case (fmt)
      FMT_E2M3, FMT_E3M2: return 3'd5;
      FMT_E2M1: return 3'd3;
      default: return 3'd7;
    endcase
  endfunction

  // Shared scale byte from the largest biased exponent of a block
  function automatic scale_t scale_of(biased_t max_biased, elem_fmt_e fmt);
    biased_t emax;
    emax = fmt_emax(fmt);
    if (max_biased == BIASED_SPECIAL) begin
      return scale_t'(SCALE_NAN);
    end
    return (max_biased > emax) ? max_biased - emax : '0;
  endfunction

  // Largest of four exponents, as a tree of pairs
  function automatic biased_t max_of_four(biased_t [GROUP_LANES-1:0] values);
    biased_t low;
    biased_t high;
    low  = (values[1] > values[0]) ? values[1] : values[0];
    high = (values[3] > values[2]) ? values[3] : values[2];
    return (high > low) ? high : low;
  endfunction

  function automatic logic [4:0] leading_zeros(logic [22:0] value);
    logic [4:0] count;
    count = 5'd23;
    for (int bit_index = 0; bit_index < 23; bit_index++) begin
      if (value[bit_index]) begin
        count = 5'(22 - bit_index);
      end
    end
    return count;
  endfunction

  function automatic qnt_elem_t normalize(logic [31:0] value);
    qnt_elem_t result;
    biased_t biased;
    logic [22:0] mant;
    logic [22:0] shifted;
    logic [4:0] zeros;

    biased = value[30:23];
    mant = value[22:0];
    zeros = leading_zeros(mant);
    shifted = mant << zeros;
    result.sign = value[31];
    if (biased != '0) begin
      result.exp = EXP_W'(biased);
      result.sig = {1'b1, mant[22:16]};
      result.sticky = |mant[15:0];
    end else begin
      // The leading one of a subnormal mantissa becomes the hidden bit
      result.exp = -EXP_W'(zeros);
      result.sig = shifted[22:15];
      result.sticky = |shifted[14:0];
    end
    return result;
  endfunction

endpackage
