// Scratchpad: banked element and scale stores shared by eleven client ports.
// Every request is decoded into its banks and pushed into a two-entry queue of
// its port, and each cycle the arbiter grants queue heads on disjoint banks, so
// every path through the arbiter starts and ends at spm's own registers. A
// granted request flows through a capture stage, the bank input registers and
// the RAM, so read data returns exactly SPM_RD_LATENCY cycles after the grant.
// Partial writes are merged inside the bank, which the arbiter then keeps for a
// cycle. The quantizer write ports carry an element word and, beside it, a
// whole scale word, and the arbiter sees both as one set of banks.
module czn_spm #(
    parameter czn_pkg::czn_build_e BUILD = czn_pkg::CZN_BUILD_SMALL,
    localparam int unsigned WIDE_WORDS = czn_pkg::build_wide_port_words(BUILD),
    localparam int unsigned OPF_WORDS = czn_pkg::build_opf_port_words(BUILD),
    localparam int unsigned QNT_RD_WORDS = czn_pkg::QNT_RD_WORDS,
    localparam int unsigned QNT_WR_WORDS = 1,
    localparam int unsigned VPU_WORDS = czn_pkg::VPU_PORT_WORDS
) (
    input logic clk,
    input logic rst_n,
    // DMA load data
    input logic dma_wr_spm_req_valid,
    output logic spm_dma_wr_req_ready,
    output logic spm_dma_wr_grant,
    input czn_pkg::spm_cmd_t dma_wr_spm_req,
    input logic [WIDE_WORDS-1:0] dma_wr_spm_req_word_en,
    input czn_pkg::spm_word_t [WIDE_WORDS-1:0] dma_wr_spm_req_wdata,
    input czn_pkg::spm_mask_t [WIDE_WORDS-1:0] dma_wr_spm_req_wmask,
    // DMA store data
    input logic dma_rd_spm_req_valid,
    output logic spm_dma_rd_req_ready,
    output logic spm_dma_rd_grant,
    input czn_pkg::spm_cmd_t dma_rd_spm_req,
    input logic [WIDE_WORDS-1:0] dma_rd_spm_req_word_en,
    output logic spm_dma_rd_rsp_valid,
    output czn_pkg::spm_word_t [WIDE_WORDS-1:0] spm_dma_rd_rsp_rdata,
    // Operand A
    input logic opf_a_spm_req_valid,
    output logic spm_opf_a_req_ready,
    output logic spm_opf_a_grant,
    input czn_pkg::spm_cmd_t opf_a_spm_req,
    input logic [OPF_WORDS-1:0] opf_a_spm_req_word_en,
    output logic spm_opf_a_rsp_valid,
    output czn_pkg::spm_word_t [OPF_WORDS-1:0] spm_opf_a_rsp_rdata,
    input logic opf_a_spm_urgent,
    // Operand B
    input logic opf_b_spm_req_valid,
    output logic spm_opf_b_req_ready,
    output logic spm_opf_b_grant,
    input czn_pkg::spm_cmd_t opf_b_spm_req,
    input logic [OPF_WORDS-1:0] opf_b_spm_req_word_en,
    output logic spm_opf_b_rsp_valid,
    output czn_pkg::spm_word_t [OPF_WORDS-1:0] spm_opf_b_rsp_rdata,
    input logic opf_b_spm_urgent,
    // Operand scales
    input logic opf_s_spm_req_valid,
    output logic spm_opf_s_req_ready,
    output logic spm_opf_s_grant,
    input czn_pkg::spm_cmd_t opf_s_spm_req,
    output logic spm_opf_s_rsp_valid,
    output czn_pkg::spm_word_t spm_opf_s_rsp_rdata,
    input logic opf_s_spm_urgent,
    // Accumulator write-back
    input logic acc_wr_spm_req_valid,
    output logic spm_acc_wr_req_ready,
    output logic spm_acc_wr_grant,
    input czn_pkg::spm_cmd_t acc_wr_spm_req,
    input logic [WIDE_WORDS-1:0] acc_wr_spm_req_word_en,
    input czn_pkg::spm_word_t [WIDE_WORDS-1:0] acc_wr_spm_req_wdata,
    input czn_pkg::spm_mask_t [WIDE_WORDS-1:0] acc_wr_spm_req_wmask,
    // Quantizer source
    input logic qnt_rd_spm_req_valid,
    output logic spm_qnt_rd_req_ready,
    output logic spm_qnt_rd_grant,
    input czn_pkg::spm_cmd_t qnt_rd_spm_req,
    input logic [QNT_RD_WORDS-1:0] qnt_rd_spm_req_word_en,
    output logic spm_qnt_rd_rsp_valid,
    output czn_pkg::spm_word_t [QNT_RD_WORDS-1:0] spm_qnt_rd_rsp_rdata,
    // Quantizer row output
    input logic qnt_row_wr_spm_req_valid,
    output logic spm_qnt_row_wr_req_ready,
    output logic spm_qnt_row_wr_grant,
    input czn_pkg::spm_cmd_t qnt_row_wr_spm_req,
    input logic [QNT_WR_WORDS-1:0] qnt_row_wr_spm_req_word_en,
    input czn_pkg::spm_word_t [QNT_WR_WORDS-1:0] qnt_row_wr_spm_req_wdata,
    input czn_pkg::spm_mask_t [QNT_WR_WORDS-1:0] qnt_row_wr_spm_req_wmask,
    input logic qnt_row_wr_spm_req_scale_en,
    input czn_pkg::spm_waddr_t qnt_row_wr_spm_req_scale_addr,
    input czn_pkg::spm_word_t qnt_row_wr_spm_req_scale_wdata,
    // Quantizer column output
    input logic qnt_col_wr_spm_req_valid,
    output logic spm_qnt_col_wr_req_ready,
    output logic spm_qnt_col_wr_grant,
    input czn_pkg::spm_cmd_t qnt_col_wr_spm_req,
    input logic [QNT_WR_WORDS-1:0] qnt_col_wr_spm_req_word_en,
    input czn_pkg::spm_word_t [QNT_WR_WORDS-1:0] qnt_col_wr_spm_req_wdata,
    input czn_pkg::spm_mask_t [QNT_WR_WORDS-1:0] qnt_col_wr_spm_req_wmask,
    input logic qnt_col_wr_spm_req_scale_en,
    input czn_pkg::spm_waddr_t qnt_col_wr_spm_req_scale_addr,
    input czn_pkg::spm_word_t qnt_col_wr_spm_req_scale_wdata,
    // Vector loads
    input logic vpu_rd_spm_req_valid,
    output logic spm_vpu_rd_req_ready,
    output logic spm_vpu_rd_grant,
    input czn_pkg::spm_cmd_t vpu_rd_spm_req,
    input logic [VPU_WORDS-1:0] vpu_rd_spm_req_word_en,
    output logic spm_vpu_rd_rsp_valid,
    output czn_pkg::spm_word_t [VPU_WORDS-1:0] spm_vpu_rd_rsp_rdata,
    // Vector stores
    input logic vpu_wr_spm_req_valid,
    output logic spm_vpu_wr_req_ready,
    output logic spm_vpu_wr_grant,
    input czn_pkg::spm_cmd_t vpu_wr_spm_req,
    input logic [VPU_WORDS-1:0] vpu_wr_spm_req_word_en,
    input czn_pkg::spm_word_t [VPU_WORDS-1:0] vpu_wr_spm_req_wdata,
    input czn_pkg::spm_mask_t [VPU_WORDS-1:0] vpu_wr_spm_req_wmask,
    // Power
    output logic spm_busy
);

  import czn_pkg::*;

  localparam int unsigned ELEM_BANKS = build_elem_banks(BUILD);
  localparam int unsigned BANKS = ELEM_BANKS + SCALE_BANKS;
  localparam int unsigned ELEM_DEPTH = build_elem_bank_words(BUILD);
  localparam int unsigned SCALE_DEPTH = build_scale_bank_words(BUILD);
  localparam int unsigned ROW_W = $clog2(ELEM_DEPTH);
  localparam int unsigned MAX_WORDS = OPF_WORDS;
  localparam int unsigned PORT_DATA_W = MAX_WORDS * SPM_WORD_W;
  localparam int unsigned PORT_MASK_W = MAX_WORDS * SPM_WORD_BYTES;

  // Port shapes
  function automatic int unsigned port_words(spm_port_e port);
    case (port)
      SPM_PORT_DMA_WR, SPM_PORT_DMA_RD, SPM_PORT_ACC_WR: return WIDE_WORDS;
      SPM_PORT_OPF_A, SPM_PORT_OPF_B: return OPF_WORDS;
      SPM_PORT_OPF_S: return 1;
      SPM_PORT_QNT_RD: return QNT_RD_WORDS;
      SPM_PORT_QNT_ROW_WR, SPM_PORT_QNT_COL_WR: return QNT_WR_WORDS;
      default: return VPU_WORDS;
    endcase
  endfunction

  function automatic bit port_writes(spm_port_e port);
    case (port)
      SPM_PORT_DMA_WR, SPM_PORT_ACC_WR, SPM_PORT_QNT_ROW_WR, SPM_PORT_QNT_COL_WR, SPM_PORT_VPU_WR:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [SPM_PORTS-1:0] write_port_mask();
    logic [SPM_PORTS-1:0] mask;
    for (int unsigned p = 0; p < SPM_PORTS; p++) begin
      mask[p] = port_writes(spm_port_e'(p));
    end
    return mask;
  endfunction

  localparam logic [SPM_PORTS-1:0] WRITE_PORTS = write_port_mask();

  function automatic logic [SPM_PORTS-1:0] single_port_mask(spm_port_e first, spm_port_e second);
    logic [SPM_PORTS-1:0] mask;
    mask = '0;
    mask[first] = 1'b1;
    mask[second] = 1'b1;
    return mask;
  endfunction

  // Ports with a scale word beside the element word, and ports on the scale store alone
  localparam logic [SPM_PORTS-1:0] SCALE_SIDE_PORTS = single_port_mask(
      SPM_PORT_QNT_ROW_WR, SPM_PORT_QNT_COL_WR
  );
  localparam logic [SPM_PORTS-1:0] SCALE_ONLY_PORTS = single_port_mask(
      SPM_PORT_OPF_S, SPM_PORT_OPF_S
  );

  // Operand ports, which rank ahead of the other ports while urgent
  localparam logic [SPM_PORTS-1:0] URGENT_PORTS = SPM_PORTS'((1 << SPM_PORT_OPF_A) |
      (1 << SPM_PORT_OPF_B) | (1 << SPM_PORT_OPF_S));

  // Cycles a head waits before it ranks ahead of the other ports that are not urgent
  localparam int unsigned AGE_LIMIT = 2;

  // The arbiter's wait bound needs urgent ports that never merge
  if ((URGENT_PORTS & WRITE_PORTS) != '0) begin : g_urgent_writes
    $error("czn_spm: an urgent port writes");
  end

  // Word of a port that a bank serves: word 0 for the scale banks
  function automatic int unsigned bank_word(spm_port_e port, int unsigned bank);
    return (bank < ELEM_BANKS) ? bank % port_words(port) : 0;
  endfunction

  logic active_q;
  logic busy_q;

  // Client side
  logic [SPM_PORTS-1:0] port_valid;
  logic [SPM_PORTS-1:0] port_ready;
  spm_cmd_t [SPM_PORTS-1:0] port_req;
  logic [SPM_PORTS-1:0][MAX_WORDS-1:0] port_word_en;
  spm_word_t [SPM_PORTS-1:0][MAX_WORDS-1:0] port_wdata;
  spm_mask_t [SPM_PORTS-1:0][MAX_WORDS-1:0] port_wmask;
  logic [SPM_PORTS-1:0][BANKS-1:0] port_banks;
  // Read ports queue no merge banks
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SPM_PORTS-1:0][BANKS-1:0] port_rmw_banks;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SPM_PORTS-1:0][ROW_W-1:0] port_row;
  logic [SPM_PORTS-1:0][BANKS-1:0] port_elem_banks;
  logic [SPM_PORTS-1:0] port_urgent;
  // Only the quantizer write ports have a scale side, so the other entries are constant
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SPM_PORTS-1:0] port_scale_en;
  spm_cmd_t [SPM_PORTS-1:0] port_scale_req;
  spm_word_t [SPM_PORTS-1:0] port_scale_wdata;
  logic [SPM_PORTS-1:0][BANKS-1:0] port_scale_banks;
  logic [SPM_PORTS-1:0][ROW_W-1:0] port_scale_row;
  /* verilator lint_on UNUSEDSIGNAL */

  // Queue heads
  logic [SPM_PORTS-1:0] head_valid;
  logic [SPM_PORTS-1:0][BANKS-1:0] head_banks;
  logic [SPM_PORTS-1:0][BANKS-1:0] head_rmw_banks;
  logic [SPM_PORTS-1:0][ROW_W-1:0] head_row;
  // Only the write ports capture data, and only the quantizer writers a scale side
  /* verilator lint_off UNUSEDSIGNAL */
  spm_word_t [SPM_PORTS-1:0][MAX_WORDS-1:0] head_wdata;
  spm_mask_t [SPM_PORTS-1:0][MAX_WORDS-1:0] head_wmask;
  logic [SPM_PORTS-1:0][BANKS-1:0] head_scale_banks;
  logic [SPM_PORTS-1:0][ROW_W-1:0] head_scale_row;
  spm_word_t [SPM_PORTS-1:0] head_scale_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SPM_PORTS-1:0] urgent_q;
  logic [SPM_PORTS-1:0] port_grant;
  logic [BANKS-1:0] arb_held_banks;

  logic [SPM_PORTS-1:0] valid_s1;
  logic [SPM_PORTS-1:0][BANKS-1:0] banks_s1;
  logic [SPM_PORTS-1:0][BANKS-1:0] rmw_banks_s1;
  logic [SPM_PORTS-1:0][ROW_W-1:0] row_s1;
  spm_word_t [SPM_PORTS-1:0][MAX_WORDS-1:0] wdata_s1;
  spm_mask_t [SPM_PORTS-1:0][MAX_WORDS-1:0] wmask_s1;
  logic [SPM_PORTS-1:0][BANKS-1:0] scale_banks_s1;
  logic [SPM_PORTS-1:0][ROW_W-1:0] scale_row_s1;
  spm_word_t [SPM_PORTS-1:0] scale_wdata_s1;

  logic [BANKS-1:0] bank_busy;
  spm_word_t [BANKS-1:0] bank_rdata_s3;

  logic [SPM_PORTS-1:0] rsp_valid_s2;
  logic [SPM_PORTS-1:0] rsp_valid_s3;
  logic [SPM_PORTS-1:0] rsp_valid_s4;
  // Narrow ports read only the low words of their response row
  /* verilator lint_off UNUSEDSIGNAL */
  spm_word_t [SPM_PORTS-1:0][MAX_WORDS-1:0] rsp_rdata_s4;
  /* verilator lint_on UNUSEDSIGNAL */

  // DMA load data
  assign port_valid[SPM_PORT_DMA_WR] = dma_wr_spm_req_valid;
  assign port_req[SPM_PORT_DMA_WR] = dma_wr_spm_req;
  assign port_word_en[SPM_PORT_DMA_WR] = MAX_WORDS'(dma_wr_spm_req_word_en);
  assign port_wdata[SPM_PORT_DMA_WR] = PORT_DATA_W'(dma_wr_spm_req_wdata);
  assign port_wmask[SPM_PORT_DMA_WR] = PORT_MASK_W'(dma_wr_spm_req_wmask);
  assign port_urgent[SPM_PORT_DMA_WR] = 1'b0;
  assign spm_dma_wr_req_ready = port_ready[SPM_PORT_DMA_WR];
  assign spm_dma_wr_grant = valid_s1[SPM_PORT_DMA_WR];

  // DMA store data
  assign port_valid[SPM_PORT_DMA_RD] = dma_rd_spm_req_valid;
  assign port_req[SPM_PORT_DMA_RD] = dma_rd_spm_req;
  assign port_word_en[SPM_PORT_DMA_RD] = MAX_WORDS'(dma_rd_spm_req_word_en);
  assign port_wdata[SPM_PORT_DMA_RD] = '0;
  assign port_wmask[SPM_PORT_DMA_RD] = '1;
  assign port_urgent[SPM_PORT_DMA_RD] = 1'b0;
  assign spm_dma_rd_req_ready = port_ready[SPM_PORT_DMA_RD];
  assign spm_dma_rd_grant = valid_s1[SPM_PORT_DMA_RD];
  assign spm_dma_rd_rsp_valid = rsp_valid_s4[SPM_PORT_DMA_RD];
  assign spm_dma_rd_rsp_rdata = rsp_rdata_s4[SPM_PORT_DMA_RD][WIDE_WORDS-1:0];

  // Operand A
  assign port_valid[SPM_PORT_OPF_A] = opf_a_spm_req_valid;
  assign port_req[SPM_PORT_OPF_A] = opf_a_spm_req;
  assign port_word_en[SPM_PORT_OPF_A] = MAX_WORDS'(opf_a_spm_req_word_en);
  assign port_wdata[SPM_PORT_OPF_A] = '0;
  assign port_wmask[SPM_PORT_OPF_A] = '1;
  assign port_urgent[SPM_PORT_OPF_A] = opf_a_spm_urgent;
  assign spm_opf_a_req_ready = port_ready[SPM_PORT_OPF_A];
  assign spm_opf_a_grant = valid_s1[SPM_PORT_OPF_A];
  assign spm_opf_a_rsp_valid = rsp_valid_s4[SPM_PORT_OPF_A];
  assign spm_opf_a_rsp_rdata = rsp_rdata_s4[SPM_PORT_OPF_A][OPF_WORDS-1:0];

  // Operand B
  assign port_valid[SPM_PORT_OPF_B] = opf_b_spm_req_valid;
  assign port_req[SPM_PORT_OPF_B] = opf_b_spm_req;
  assign port_word_en[SPM_PORT_OPF_B] = MAX_WORDS'(opf_b_spm_req_word_en);
  assign port_wdata[SPM_PORT_OPF_B] = '0;
  assign port_wmask[SPM_PORT_OPF_B] = '1;
  assign port_urgent[SPM_PORT_OPF_B] = opf_b_spm_urgent;
  assign spm_opf_b_req_ready = port_ready[SPM_PORT_OPF_B];
  assign spm_opf_b_grant = valid_s1[SPM_PORT_OPF_B];
  assign spm_opf_b_rsp_valid = rsp_valid_s4[SPM_PORT_OPF_B];
  assign spm_opf_b_rsp_rdata = rsp_rdata_s4[SPM_PORT_OPF_B][OPF_WORDS-1:0];

  // Operand scales
  assign port_valid[SPM_PORT_OPF_S] = opf_s_spm_req_valid;
  assign port_req[SPM_PORT_OPF_S] = opf_s_spm_req;
  assign port_word_en[SPM_PORT_OPF_S] = MAX_WORDS'(1);
  assign port_wdata[SPM_PORT_OPF_S] = '0;
  assign port_wmask[SPM_PORT_OPF_S] = '1;
  assign port_urgent[SPM_PORT_OPF_S] = opf_s_spm_urgent;
  assign spm_opf_s_req_ready = port_ready[SPM_PORT_OPF_S];
  assign spm_opf_s_grant = valid_s1[SPM_PORT_OPF_S];
  assign spm_opf_s_rsp_valid = rsp_valid_s4[SPM_PORT_OPF_S];
  assign spm_opf_s_rsp_rdata = rsp_rdata_s4[SPM_PORT_OPF_S][0];

  // Accumulator write-back
  assign port_valid[SPM_PORT_ACC_WR] = acc_wr_spm_req_valid;
  assign port_req[SPM_PORT_ACC_WR] = acc_wr_spm_req;
  assign port_word_en[SPM_PORT_ACC_WR] = MAX_WORDS'(acc_wr_spm_req_word_en);
  assign port_wdata[SPM_PORT_ACC_WR] = PORT_DATA_W'(acc_wr_spm_req_wdata);
  assign port_wmask[SPM_PORT_ACC_WR] = PORT_MASK_W'(acc_wr_spm_req_wmask);
  assign port_urgent[SPM_PORT_ACC_WR] = 1'b0;
  assign spm_acc_wr_req_ready = port_ready[SPM_PORT_ACC_WR];
  assign spm_acc_wr_grant = valid_s1[SPM_PORT_ACC_WR];

  // Quantizer source
  assign port_valid[SPM_PORT_QNT_RD] = qnt_rd_spm_req_valid;
  assign port_req[SPM_PORT_QNT_RD] = qnt_rd_spm_req;
  assign port_word_en[SPM_PORT_QNT_RD] = MAX_WORDS'(qnt_rd_spm_req_word_en);
  assign port_wdata[SPM_PORT_QNT_RD] = '0;
  assign port_wmask[SPM_PORT_QNT_RD] = '1;
  assign port_urgent[SPM_PORT_QNT_RD] = 1'b0;
  assign spm_qnt_rd_req_ready = port_ready[SPM_PORT_QNT_RD];
  assign spm_qnt_rd_grant = valid_s1[SPM_PORT_QNT_RD];
  assign spm_qnt_rd_rsp_valid = rsp_valid_s4[SPM_PORT_QNT_RD];
  assign spm_qnt_rd_rsp_rdata = rsp_rdata_s4[SPM_PORT_QNT_RD][QNT_RD_WORDS-1:0];

  // Quantizer row output
  assign port_valid[SPM_PORT_QNT_ROW_WR] = qnt_row_wr_spm_req_valid;
  assign port_req[SPM_PORT_QNT_ROW_WR] = qnt_row_wr_spm_req;
  assign port_word_en[SPM_PORT_QNT_ROW_WR] = MAX_WORDS'(qnt_row_wr_spm_req_word_en);
  assign port_wdata[SPM_PORT_QNT_ROW_WR] = PORT_DATA_W'(qnt_row_wr_spm_req_wdata);
  assign port_wmask[SPM_PORT_QNT_ROW_WR] = PORT_MASK_W'(qnt_row_wr_spm_req_wmask);
  assign port_scale_en[SPM_PORT_QNT_ROW_WR] = qnt_row_wr_spm_req_scale_en;
  assign port_scale_req[SPM_PORT_QNT_ROW_WR] = '{
          write: 1'b1,
          addr: qnt_row_wr_spm_req_scale_addr
      };
  assign port_scale_wdata[SPM_PORT_QNT_ROW_WR] = qnt_row_wr_spm_req_scale_wdata;
  assign port_urgent[SPM_PORT_QNT_ROW_WR] = 1'b0;
  assign spm_qnt_row_wr_req_ready = port_ready[SPM_PORT_QNT_ROW_WR];
  assign spm_qnt_row_wr_grant = valid_s1[SPM_PORT_QNT_ROW_WR];

  // Quantizer column output
  assign port_valid[SPM_PORT_QNT_COL_WR] = qnt_col_wr_spm_req_valid;
  assign port_req[SPM_PORT_QNT_COL_WR] = qnt_col_wr_spm_req;
  assign port_word_en[SPM_PORT_QNT_COL_WR] = MAX_WORDS'(qnt_col_wr_spm_req_word_en);
  assign port_wdata[SPM_PORT_QNT_COL_WR] = PORT_DATA_W'(qnt_col_wr_spm_req_wdata);
  assign port_wmask[SPM_PORT_QNT_COL_WR] = PORT_MASK_W'(qnt_col_wr_spm_req_wmask);
  assign port_scale_en[SPM_PORT_QNT_COL_WR] = qnt_col_wr_spm_req_scale_en;
  assign port_scale_req[SPM_PORT_QNT_COL_WR] = '{
          write: 1'b1,
          addr: qnt_col_wr_spm_req_scale_addr
      };
  assign port_scale_wdata[SPM_PORT_QNT_COL_WR] = qnt_col_wr_spm_req_scale_wdata;
  assign port_urgent[SPM_PORT_QNT_COL_WR] = 1'b0;
  assign spm_qnt_col_wr_req_ready = port_ready[SPM_PORT_QNT_COL_WR];
  assign spm_qnt_col_wr_grant = valid_s1[SPM_PORT_QNT_COL_WR];

  // Vector loads
  assign port_valid[SPM_PORT_VPU_RD] = vpu_rd_spm_req_valid;
  assign port_req[SPM_PORT_VPU_RD] = vpu_rd_spm_req;
  assign port_word_en[SPM_PORT_VPU_RD] = MAX_WORDS'(vpu_rd_spm_req_word_en);
  assign port_wdata[SPM_PORT_VPU_RD] = '0;
  assign port_wmask[SPM_PORT_VPU_RD] = '1;
  assign port_urgent[SPM_PORT_VPU_RD] = 1'b0;
  assign spm_vpu_rd_req_ready = port_ready[SPM_PORT_VPU_RD];
  assign spm_vpu_rd_grant = valid_s1[SPM_PORT_VPU_RD];
  assign spm_vpu_rd_rsp_valid = rsp_valid_s4[SPM_PORT_VPU_RD];
  assign spm_vpu_rd_rsp_rdata = rsp_rdata_s4[SPM_PORT_VPU_RD][VPU_WORDS-1:0];

  // Vector stores
  assign port_valid[SPM_PORT_VPU_WR] = vpu_wr_spm_req_valid;
  assign port_req[SPM_PORT_VPU_WR] = vpu_wr_spm_req;
  assign port_word_en[SPM_PORT_VPU_WR] = MAX_WORDS'(vpu_wr_spm_req_word_en);
  assign port_wdata[SPM_PORT_VPU_WR] = PORT_DATA_W'(vpu_wr_spm_req_wdata);
  assign port_wmask[SPM_PORT_VPU_WR] = PORT_MASK_W'(vpu_wr_spm_req_wmask);
  assign port_urgent[SPM_PORT_VPU_WR] = 1'b0;
  assign spm_vpu_wr_req_ready = port_ready[SPM_PORT_VPU_WR];
  assign spm_vpu_wr_grant = valid_s1[SPM_PORT_VPU_WR];

  // The arbiter stays off in reset and in the cycle reset is released
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Urgency, registered once more on entry and applied to the queue head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      urgent_q <= '0;
    end else begin
      urgent_q <= port_urgent & URGENT_PORTS;
    end
  end

  // Request decode and queue
  for (genvar p = 0; p < SPM_PORTS; p++) begin : g_port
    localparam int unsigned WORDS = port_words(spm_port_e'(p));
    localparam bit WRITE = WRITE_PORTS[p];
    localparam bit SCALE_SIDE = SCALE_SIDE_PORTS[p];
    localparam int unsigned DATA_W = WRITE ? WORDS * (SPM_WORD_W + SPM_WORD_BYTES) : 0;
    localparam int unsigned SIDE_W = SCALE_SIDE ? SCALE_BANKS + ROW_W + SPM_WORD_W : 0;
    localparam int unsigned ENTRY_W = BANKS + ROW_W + (WRITE ? BANKS : 0) + DATA_W + SIDE_W;

    logic [ENTRY_W-1:0] entry;
    logic [ENTRY_W-1:0] head;

    czn_spm_decode #(
        .BUILD     (BUILD),
        .WORDS     (WORDS),
        .WRITE     (WRITE),
        .ELEM_ONLY (SCALE_SIDE),
        .SCALE_ONLY(SCALE_ONLY_PORTS[p])
    ) u_decode (
        .req          (port_req[p]),
        .req_word_en  (port_word_en[p][WORDS-1:0]),
        .req_wmask    (port_wmask[p][WORDS-1:0]),
        .req_banks    (port_elem_banks[p]),
        .req_rmw_banks(port_rmw_banks[p]),
        .req_row      (port_row[p])
    );

    // A scale word beside the element word is always whole, so it never needs a merge
    if (SCALE_SIDE) begin : g_scale_side
      /* verilator lint_off UNUSEDSIGNAL */
      logic [BANKS-1:0] scale_rmw_banks;
      /* verilator lint_on UNUSEDSIGNAL */

      czn_spm_decode #(
          .BUILD     (BUILD),
          .WORDS     (1),
          .WRITE     (1'b1),
          .SCALE_ONLY(1'b1)
      ) u_scale_decode (
          .req          (port_scale_req[p]),
          .req_word_en  (port_scale_en[p]),
          .req_wmask    ('1),
          .req_banks    (port_scale_banks[p]),
          .req_rmw_banks(scale_rmw_banks),
          .req_row      (port_scale_row[p])
      );
    end else begin : g_no_scale_side
      assign port_scale_en[p] = 1'b0;
      assign port_scale_req[p] = '0;
      assign port_scale_wdata[p] = '0;
      assign port_scale_banks[p] = '0;
      assign port_scale_row[p] = '0;
    end

    assign port_banks[p] = port_elem_banks[p] | port_scale_banks[p];

    // Queue entry: banks and row, then the write data and the scale side where the port has them
    if (WRITE && SCALE_SIDE) begin : g_write_scale
      assign entry = {
        port_banks[p],
        port_row[p],
        port_rmw_banks[p],
        port_wdata[p][WORDS-1:0],
        port_wmask[p][WORDS-1:0],
        port_scale_banks[p][BANKS-1:ELEM_BANKS],
        port_scale_row[p],
        port_scale_wdata[p]
      };
      assign {
        head_banks[p],
        head_row[p],
        head_rmw_banks[p],
        head_wdata[p][WORDS-1:0],
        head_wmask[p][WORDS-1:0],
        head_scale_banks[p][BANKS-1:ELEM_BANKS],
        head_scale_row[p],
        head_scale_wdata[p]
      } = head;
    end else if (WRITE) begin : g_write
      assign entry = {
        port_banks[p],
        port_row[p],
        port_rmw_banks[p],
        port_wdata[p][WORDS-1:0],
        port_wmask[p][WORDS-1:0]
      };
      assign {head_banks[p], head_row[p], head_rmw_banks[p], head_wdata[p][WORDS-1:0], head_wmask[p][WORDS-1:0]} = head;
    end else begin : g_read
      assign entry = {port_banks[p], port_row[p]};
      assign {head_banks[p], head_row[p]} = head;
      assign head_rmw_banks[p] = '0;
      assign head_wdata[p][WORDS-1:0] = '0;
      assign head_wmask[p][WORDS-1:0] = '0;
    end

    if (WORDS < MAX_WORDS) begin : g_narrow
      assign head_wdata[p][MAX_WORDS-1:WORDS] = '0;
      assign head_wmask[p][MAX_WORDS-1:WORDS] = '0;
    end

    if (!SCALE_SIDE) begin : g_no_head_scale
      assign head_scale_banks[p][BANKS-1:ELEM_BANKS] = '0;
      assign head_scale_row[p] = '0;
      assign head_scale_wdata[p] = '0;
    end

    assign head_scale_banks[p][ELEM_BANKS-1:0] = '0;

    czn_spm_queue #(
        .WIDTH(ENTRY_W),
        .DEPTH(SPM_QUEUE_DEPTH)
    ) u_queue (
        .clk               (clk),
        .rst_n             (rst_n),
        .client_queue_valid(port_valid[p]),
        .queue_client_ready(port_ready[p]),
        .client_queue_data (entry),
        .queue_arb_valid   (head_valid[p]),
        .queue_arb_data    (head),
        .arb_queue_pop     (port_grant[p])
    );
  end

  // Arbiter
  czn_spm_arb #(
      .PORTS       (SPM_PORTS),
      .BANKS       (BANKS),
      .URGENT_PORTS(URGENT_PORTS),
      .AGE_LIMIT   (AGE_LIMIT)
  ) u_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_enable   (active_q),
      .req_valid    (head_valid),
      .req_urgent   (urgent_q),
      .req_banks    (head_banks),
      .req_rmw_banks(head_rmw_banks),
      .req_grant    (port_grant),
      .top_port     (),
      .held_banks   (arb_held_banks)
  );

  // Capture stage
  // The grant register is also the grant pulse of each port.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= '0;
    end else begin
      valid_s1 <= port_grant;
    end
  end

  // The capture registers load whenever the queue has a head rather than on the grant,
  // so the grant drives only valid_s1 and the queues and never the wide data enables.
  for (genvar p = 0; p < SPM_PORTS; p++) begin : g_capture
    always_ff @(posedge clk) begin
      if (head_valid[p]) begin
        banks_s1[p] <= head_banks[p];
        rmw_banks_s1[p] <= head_rmw_banks[p];
        row_s1[p] <= head_row[p];
      end
    end

    if (WRITE_PORTS[p]) begin : g_write
      always_ff @(posedge clk) begin
        if (head_valid[p]) begin
          wdata_s1[p] <= head_wdata[p];
          wmask_s1[p] <= head_wmask[p];
        end
      end
    end else begin : g_read
      assign wdata_s1[p] = '0;
      assign wmask_s1[p] = '0;
    end

    if (SCALE_SIDE_PORTS[p]) begin : g_scale_side
      always_ff @(posedge clk) begin
        if (head_valid[p]) begin
          scale_banks_s1[p] <= head_scale_banks[p];
          scale_row_s1[p]   <= head_scale_row[p];
          scale_wdata_s1[p] <= head_scale_wdata[p];
        end
      end
    end else begin : g_no_scale_side
      assign scale_banks_s1[p] = '0;
      assign scale_row_s1[p]   = '0;
      assign scale_wdata_s1[p] = '0;
    end
  end

  // Bank crossbar and banks
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    localparam int unsigned DEPTH = (b < ELEM_BANKS) ? ELEM_DEPTH : SCALE_DEPTH;

    logic access;
    logic write;
    logic rmw;
    logic [ROW_W-1:0] row;
    spm_word_t wdata;
    spm_mask_t wmask;

    // At most one port owns a bank in a cycle, so the selects are one-hot
    always_comb begin
      access = 1'b0;
      write = 1'b0;
      rmw = 1'b0;
      row = '0;
      wdata = '0;
      wmask = '0;
      for (int unsigned p = 0; p < SPM_PORTS; p++) begin
        if (valid_s1[p] && banks_s1[p][b]) begin
          access = 1'b1;
          write |= WRITE_PORTS[p];
          rmw |= rmw_banks_s1[p][b];
          if (scale_banks_s1[p][b]) begin
            row |= scale_row_s1[p];
            wdata |= scale_wdata_s1[p];
            wmask |= '1;
          end else begin
            row |= row_s1[p];
            wdata |= wdata_s1[p][bank_word(spm_port_e'(p), b)];
            wmask |= wmask_s1[p][bank_word(spm_port_e'(p), b)];
          end
        end
      end
    end

    czn_spm_bank #(
        .DEPTH(DEPTH)
    ) u_bank (
        .clk                (clk),
        .rst_n              (rst_n),
        .xbar_bank_access_s1(access),
        .xbar_bank_write_s1 (write),
        .xbar_bank_rmw_s1   (rmw),
        .xbar_bank_row_s1   (row[$clog2(DEPTH)-1:0]),
        .xbar_bank_wdata_s1 (wdata),
        .xbar_bank_wmask_s1 (wmask),
        .bank_xbar_rdata_s3 (bank_rdata_s3[b]),
        .bank_busy          (bank_busy[b])
    );
  end

  // Read responses
  for (genvar p = 0; p < SPM_PORTS; p++) begin : g_response
    if (WRITE_PORTS[p]) begin : g_none
      assign rsp_valid_s2[p] = 1'b0;
      assign rsp_valid_s3[p] = 1'b0;
      assign rsp_valid_s4[p] = 1'b0;
      assign rsp_rdata_s4[p] = '0;
    end else begin : g_read
      logic [BANKS-1:0] banks_s2;
      logic [BANKS-1:0] banks_s3;
      spm_word_t [MAX_WORDS-1:0] rdata_s3;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rsp_valid_s2[p] <= 1'b0;
          rsp_valid_s3[p] <= 1'b0;
          rsp_valid_s4[p] <= 1'b0;
        end else begin
          rsp_valid_s2[p] <= valid_s1[p];
          rsp_valid_s3[p] <= rsp_valid_s2[p];
          rsp_valid_s4[p] <= rsp_valid_s3[p];
        end
      end

      always_ff @(posedge clk) begin
        if (valid_s1[p]) begin
          banks_s2 <= banks_s1[p];
        end
        if (rsp_valid_s2[p]) begin
          banks_s3 <= banks_s2;
        end
      end

      always_comb begin
        rdata_s3 = '0;
        for (int unsigned b = 0; b < BANKS; b++) begin
          if (banks_s3[b]) begin
            rdata_s3[bank_word(spm_port_e'(p), b)] |= bank_rdata_s3[b];
          end
        end
      end

      always_ff @(posedge clk) begin
        if (rsp_valid_s3[p]) begin
          rsp_rdata_s4[p] <= rdata_s3;
        end
      end
    end
  end

  // Activity for the clock gate
  // Busy is registered, so it includes the client valids and holds one cycle
  // beyond the last activity. Every flop that is set in a cycle was set by a
  // term of the cycle before, so the clock runs while any of them is set.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= (|port_valid) || (|head_valid) || (|valid_s1) || (|bank_busy) ||
          (|rsp_valid_s2) || (|rsp_valid_s3) || (|rsp_valid_s4) || (|arb_held_banks);
    end
  end

  assign spm_busy = busy_q;

endmodule
