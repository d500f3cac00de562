// Scratchpad bench for one build: drivers, queue and memory model, directed rounds
module tb_spm_build #(
    parameter czn_pkg::czn_build_e BUILD = czn_pkg::CZN_BUILD_SMALL
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              release_next,
    input  logic        [3:0] phase,
    output logic              fill_done,
    output int unsigned       checks,
    output int unsigned       errors
);

  import czn_pkg::*;

  // Phases driven by tb_spm
  localparam logic [3:0] PHASE_IDLE = 4'd0;
  localparam logic [3:0] PHASE_FILL = 4'd1;
  localparam logic [3:0] PHASE_RANDOM = 4'd2;
  localparam logic [3:0] PHASE_HOT = 4'd3;
  localparam logic [3:0] PHASE_MERGE = 4'd4;
  localparam logic [3:0] PHASE_SCRIPT = 4'd5;
  localparam logic [3:0] PHASE_FLOOD = 4'd6;

  // Ports in arbiter order
  localparam int unsigned PORTS = 11;
  localparam int unsigned DMA_WR = 0;
  localparam int unsigned DMA_RD = 1;
  localparam int unsigned OPF_A = 2;
  localparam int unsigned OPF_B = 3;
  localparam int unsigned ACC_WR = 4;
  localparam int unsigned QNT_RD = 5;
  localparam int unsigned QNT_ROW_WR = 6;
  localparam int unsigned QNT_COL_WR = 7;
  localparam int unsigned VPU_RD = 8;
  localparam int unsigned VPU_WR = 9;
  localparam int unsigned OPF_S = 10;

  // Geometry and port shapes
  localparam bit LARGE = (BUILD == CZN_BUILD_LARGE);
  localparam int unsigned MAX_WORDS = 8;
  localparam int unsigned BANKS = LARGE ? 32 : 16;
  localparam int unsigned BANK_WORDS = LARGE ? 1024 : 512;
  localparam int unsigned SCALE_BANK_WORDS = LARGE ? 256 : 64;
  localparam int unsigned ELEM_WORDS = BANKS * BANK_WORDS;
  localparam int unsigned SCALE_WORDS = SCALE_BANKS * SCALE_BANK_WORDS;
  localparam int unsigned WIDE = LARGE ? 2 : 1;
  localparam int unsigned OPF = LARGE ? 8 : 4;
  localparam int unsigned LATENCY = SPM_RD_LATENCY;
  localparam int unsigned WORDS[PORTS] = '{WIDE, WIDE, OPF, OPF, WIDE, 2, 1, 1, 4, 4, 1};
  localparam bit IS_WRITE[PORTS] = '{1, 0, 0, 0, 1, 0, 1, 1, 0, 1, 0};
  localparam string NAMES[PORTS] = '{
      "dma_wr",
      "dma_rd",
      "opf_a",
      "opf_b",
      "acc_wr",
      "qnt_rd",
      "qnt_row_wr",
      "qnt_col_wr",
      "vpu_rd",
      "vpu_wr",
      "opf_s"
  };

  // Wait bounds of the arbitration rules, at the head of a queue and from the push
  localparam int unsigned HEAD_WAIT_BOUND = 2 * PORTS - 1;
  localparam int unsigned PUSH_WAIT_BOUND = 4 * PORTS - 1;
  localparam int unsigned QUEUE_DEPTH = 2;

  // Ports of the directed merge test
  localparam int unsigned MERGE_TOP = OPF_A;
  localparam int unsigned MERGE_BANK = 2;

  // Directed rounds
  localparam int unsigned SYNC_ATTEMPTS = 40;
  localparam int unsigned RATE_CYCLES = 160;
  localparam int unsigned RATE_WARMUP = 8;
  localparam int unsigned URGENCY_PORTS[3] = '{OPF_A, OPF_B, OPF_S};

  typedef struct {
    int unsigned pushed;
    spm_cmd_t cmd;
    logic [MAX_WORDS-1:0] word_en;
    spm_word_t [MAX_WORDS-1:0] wdata;
    spm_mask_t [MAX_WORDS-1:0] wmask;
    logic scale_en;
    logic [15:0] scale_addr;
    spm_word_t scale_wdata;
    bit after_reset;
    int unsigned expect_grant;
  } request_t;

  typedef struct {
    int unsigned due;
    logic [15:0] addr;
    logic [MAX_WORDS-1:0] word_en;
    logic [MAX_WORDS-1:0][255:0] old_data;
    logic [MAX_WORDS-1:0][255:0] new_data;
    logic [MAX_WORDS-1:0][31:0] known;
  } expect_t;

  typedef struct {
    int unsigned cycle;
    bit scale;
    int unsigned index;
    logic [31:0] mask;
  } write_record_t;

  // One scripted request, or a stream of them on the same banks
  typedef struct {
    bit stream;
    int unsigned at;
    logic [15:0] addr;
    bit partial;
    bit side;
    logic [15:0] side_addr;
    int unsigned expect_grant;
  } plan_t;

  logic [PORTS-1:0] valid;
  logic [PORTS-1:0] ready;
  logic [PORTS-1:0] grant;
  spm_cmd_t [PORTS-1:0] req;
  logic [PORTS-1:0][MAX_WORDS-1:0] word_en;
  spm_word_t [PORTS-1:0][MAX_WORDS-1:0] wdata;
  spm_mask_t [PORTS-1:0][MAX_WORDS-1:0] wmask;
  logic [PORTS-1:0] scale_en;
  logic [PORTS-1:0][15:0] scale_addr;
  spm_word_t [PORTS-1:0] scale_wdata;
  int unsigned expect_grant[PORTS];
  logic [PORTS-1:0] rsp_valid;
  spm_word_t [PORTS-1:0][MAX_WORDS-1:0] rsp_rdata;
  logic [2:0] urgent;
  logic busy;

  logic [255:0] elem_mem[ELEM_WORDS];
  logic [31:0] elem_known[ELEM_WORDS];
  logic [255:0] scale_mem[SCALE_WORDS];
  logic [31:0] scale_known[SCALE_WORDS];
  request_t queue[PORTS][$];
  expect_t expected[PORTS][$];
  write_record_t recent[$];
  plan_t plan[PORTS];

  int unsigned seed;
  int unsigned now;
  int unsigned rng[PORTS+1];
  int unsigned head_wait_max[PORTS];
  int unsigned push_wait_max[PORTS];
  int unsigned grants[PORTS];
  int unsigned pushes[PORTS];
  int unsigned last_push[PORTS];
  int unsigned last_grant[PORTS];
  bit overdue[PORTS];
  bit in_reset_last;
  int unsigned first_pushes;
  int unsigned first_grants;
  int unsigned merge_top_grants;
  int unsigned merge_partials;
  int unsigned merge_cycle;
  int unsigned free_order;
  int unsigned fill_elem;
  int unsigned fill_scale;
  int unsigned idle_percent[PORTS];
  int unsigned scale_percent;
  int unsigned urgent_percent;
  int unsigned hot_rows;
  int unsigned scale_side_writes;
  int unsigned rmw_writes;
  int unsigned urgent_grants;
  int unsigned rate_grants[PORTS];
  int unsigned rate_window[PORTS];
  int unsigned urgency_rounds;
  int unsigned worst_push_wait;
  int unsigned worst_head_wait;
  logic [2:0] urgent_plan_from_valid;
  int unsigned urgent_from[3];
  int unsigned urgent_until[3];

  // Device under test
  czn_spm #(
      .BUILD(BUILD)
  ) u_dut (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .dma_wr_spm_req_valid          (valid[DMA_WR]),
      .spm_dma_wr_req_ready          (ready[DMA_WR]),
      .dma_wr_spm_req                (req[DMA_WR]),
      .dma_wr_spm_req_word_en        (word_en[DMA_WR][WIDE-1:0]),
      .dma_wr_spm_req_wdata          (wdata[DMA_WR][WIDE-1:0]),
      .dma_wr_spm_req_wmask          (wmask[DMA_WR][WIDE-1:0]),
      .spm_dma_wr_grant              (grant[DMA_WR]),
      .dma_rd_spm_req_valid          (valid[DMA_RD]),
      .spm_dma_rd_req_ready          (ready[DMA_RD]),
      .dma_rd_spm_req                (req[DMA_RD]),
      .dma_rd_spm_req_word_en        (word_en[DMA_RD][WIDE-1:0]),
      .spm_dma_rd_grant              (grant[DMA_RD]),
      .spm_dma_rd_rsp_valid          (rsp_valid[DMA_RD]),
      .spm_dma_rd_rsp_rdata          (rsp_rdata[DMA_RD][WIDE-1:0]),
      .opf_a_spm_req_valid           (valid[OPF_A]),
      .spm_opf_a_req_ready           (ready[OPF_A]),
      .opf_a_spm_req                 (req[OPF_A]),
      .opf_a_spm_req_word_en         (word_en[OPF_A][OPF-1:0]),
      .opf_a_spm_urgent              (urgent[0]),
      .spm_opf_a_grant               (grant[OPF_A]),
      .spm_opf_a_rsp_valid           (rsp_valid[OPF_A]),
      .spm_opf_a_rsp_rdata           (rsp_rdata[OPF_A][OPF-1:0]),
      .opf_b_spm_req_valid           (valid[OPF_B]),
      .spm_opf_b_req_ready           (ready[OPF_B]),
      .opf_b_spm_req                 (req[OPF_B]),
      .opf_b_spm_req_word_en         (word_en[OPF_B][OPF-1:0]),
      .opf_b_spm_urgent              (urgent[1]),
      .spm_opf_b_grant               (grant[OPF_B]),
      .spm_opf_b_rsp_valid           (rsp_valid[OPF_B]),
      .spm_opf_b_rsp_rdata           (rsp_rdata[OPF_B][OPF-1:0]),
      .opf_s_spm_req_valid           (valid[OPF_S]),
      .spm_opf_s_req_ready           (ready[OPF_S]),
      .opf_s_spm_req                 (req[OPF_S]),
      .opf_s_spm_urgent              (urgent[2]),
      .spm_opf_s_grant               (grant[OPF_S]),
      .spm_opf_s_rsp_valid           (rsp_valid[OPF_S]),
      .spm_opf_s_rsp_rdata           (rsp_rdata[OPF_S][0]),
      .acc_wr_spm_req_valid          (valid[ACC_WR]),
      .spm_acc_wr_req_ready          (ready[ACC_WR]),
      .acc_wr_spm_req                (req[ACC_WR]),
      .acc_wr_spm_req_word_en        (word_en[ACC_WR][WIDE-1:0]),
      .acc_wr_spm_req_wdata          (wdata[ACC_WR][WIDE-1:0]),
      .acc_wr_spm_req_wmask          (wmask[ACC_WR][WIDE-1:0]),
      .spm_acc_wr_grant              (grant[ACC_WR]),
      .qnt_rd_spm_req_valid          (valid[QNT_RD]),
      .spm_qnt_rd_req_ready          (ready[QNT_RD]),
      .qnt_rd_spm_req                (req[QNT_RD]),
      .qnt_rd_spm_req_word_en        (word_en[QNT_RD][1:0]),
      .spm_qnt_rd_grant              (grant[QNT_RD]),
      .spm_qnt_rd_rsp_valid          (rsp_valid[QNT_RD]),
      .spm_qnt_rd_rsp_rdata          (rsp_rdata[QNT_RD][1:0]),
      .qnt_row_wr_spm_req_valid      (valid[QNT_ROW_WR]),
      .spm_qnt_row_wr_req_ready      (ready[QNT_ROW_WR]),
      .qnt_row_wr_spm_req            (req[QNT_ROW_WR]),
      .qnt_row_wr_spm_req_word_en    (word_en[QNT_ROW_WR][0:0]),
      .qnt_row_wr_spm_req_wdata      (wdata[QNT_ROW_WR][0:0]),
      .qnt_row_wr_spm_req_wmask      (wmask[QNT_ROW_WR][0:0]),
      .qnt_row_wr_spm_req_scale_en   (scale_en[QNT_ROW_WR]),
      .qnt_row_wr_spm_req_scale_addr (spm_waddr_t'(scale_addr[QNT_ROW_WR])),
      .qnt_row_wr_spm_req_scale_wdata(scale_wdata[QNT_ROW_WR]),
      .spm_qnt_row_wr_grant          (grant[QNT_ROW_WR]),
      .qnt_col_wr_spm_req_valid      (valid[QNT_COL_WR]),
      .spm_qnt_col_wr_req_ready      (ready[QNT_COL_WR]),
      .qnt_col_wr_spm_req            (req[QNT_COL_WR]),
      .qnt_col_wr_spm_req_word_en    (word_en[QNT_COL_WR][0:0]),
      .qnt_col_wr_spm_req_wdata      (wdata[QNT_COL_WR][0:0]),
      .qnt_col_wr_spm_req_wmask      (wmask[QNT_COL_WR][0:0]),
      .qnt_col_wr_spm_req_scale_en   (scale_en[QNT_COL_WR]),
      .qnt_col_wr_spm_req_scale_addr (spm_waddr_t'(scale_addr[QNT_COL_WR])),
      .qnt_col_wr_spm_req_scale_wdata(scale_wdata[QNT_COL_WR]),
      .spm_qnt_col_wr_grant          (grant[QNT_COL_WR]),
      .vpu_rd_spm_req_valid          (valid[VPU_RD]),
      .spm_vpu_rd_req_ready          (ready[VPU_RD]),
      .vpu_rd_spm_req                (req[VPU_RD]),
      .vpu_rd_spm_req_word_en        (word_en[VPU_RD][3:0]),
      .spm_vpu_rd_grant              (grant[VPU_RD]),
      .spm_vpu_rd_rsp_valid          (rsp_valid[VPU_RD]),
      .spm_vpu_rd_rsp_rdata          (rsp_rdata[VPU_RD][3:0]),
      .vpu_wr_spm_req_valid          (valid[VPU_WR]),
      .spm_vpu_wr_req_ready          (ready[VPU_WR]),
      .vpu_wr_spm_req                (req[VPU_WR]),
      .vpu_wr_spm_req_word_en        (word_en[VPU_WR][3:0]),
      .vpu_wr_spm_req_wdata          (wdata[VPU_WR][3:0]),
      .vpu_wr_spm_req_wmask          (wmask[VPU_WR][3:0]),
      .spm_vpu_wr_grant              (grant[VPU_WR]),
      .spm_busy                      (busy)
  );

  for (genvar p = 0; p < PORTS; p++) begin : g_unused
    if (IS_WRITE[p]) begin : g_write
      assign rsp_valid[p] = 1'b0;
      assign rsp_rdata[p] = '0;
    end else begin : g_read
      if (WORDS[p] < MAX_WORDS) begin : g_pad
        assign rsp_rdata[p][MAX_WORDS-1:WORDS[p]] = '0;
      end
    end
  end

  // Bench cycle count, equal to the cycle number while the cycle runs
  always @(posedge clk) begin
    now <= now + 1;
  end

  // Random numbers
  // Every port draws from its own xorshift stream so that one port's traffic
  // does not shift another's when a knob changes.
  function automatic int unsigned draw(int unsigned port, int unsigned range);
    int unsigned x = rng[port];
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    rng[port] = x;
    return (range == 0) ? x : x % range;
  endfunction

  function automatic logic [255:0] draw_word(int unsigned port);
    logic [255:0] word;
    for (int i = 0; i < 8; i++) begin
      word[32*i+:32] = draw(port, 0);
    end
    return word;
  endfunction

  function automatic logic [31:0] draw_mask(int unsigned port);
    int unsigned kind = draw(port, 10);
    if (kind < 5) return '1;
    if (kind < 8) return draw(port, 0);
    if (kind < 9) return '0;
    return 32'd1 << draw(port, 32);
  endfunction

  // A byte mask that is neither full nor empty
  function automatic logic [31:0] draw_partial(int unsigned port);
    return (draw(port, 0) | 32'h1) & 32'h7FFF_FFFF;
  endfunction

  // Word address of word i of a request
  function automatic int unsigned elem_index(logic [15:0] addr, int unsigned i, int unsigned words);
    return ((int'(addr[14:0]) / words) * words + i) % ELEM_WORDS;
  endfunction

  function automatic int unsigned scale_index(logic [15:0] addr);
    return int'(addr[14:0]) % SCALE_WORDS;
  endfunction

  // Element request address with random alias bits above the store
  function automatic logic [15:0] draw_elem_addr(int unsigned port, int unsigned rows);
    int unsigned row = draw(port, rows);
    int unsigned group = draw(port, BANKS / WORDS[port]);
    int unsigned alias_bits = draw(port, 32768 / ELEM_WORDS) * ELEM_WORDS;
    return 16'(alias_bits + row * BANKS + group * WORDS[port]);
  endfunction

  function automatic logic [15:0] draw_scale_addr(int unsigned port, int unsigned words);
    int unsigned alias_bits = draw(port, 32768 / SCALE_WORDS) * SCALE_WORDS;
    return 16'h8000 | 16'(alias_bits + draw(port, words));
  endfunction

  // Addresses of scripted requests: element bank, scale bank, row
  function automatic logic [15:0] elem_at(int unsigned bank, int unsigned row);
    return 16'((row % BANK_WORDS) * BANKS + bank);
  endfunction

  function automatic logic [15:0] scale_at(int unsigned bank, int unsigned row);
    return 16'h8000 | 16'((row % SCALE_BANK_WORDS) * SCALE_BANKS + bank);
  endfunction

  // Drivers
  // Valid and payload come from flops, and ready only loads them, as a client does.
  for (genvar p = 0; p < PORTS; p++) begin : g_driver
    always @(posedge clk) begin
      if (!rst_n && !release_next) begin
        valid[p] <= 1'b0;
      end else if (!valid[p] || ready[p]) begin
        logic issue;
        logic [15:0] addr;
        logic side;
        logic [15:0] side_addr;
        logic [MAX_WORDS-1:0] en;
        spm_word_t [MAX_WORDS-1:0] data;
        spm_mask_t [MAX_WORDS-1:0] mask;
        int unsigned expect_at;

        issue = 1'b0;
        expect_at = 0;
        addr = '0;
        side = 1'b0;
        side_addr = '0;
        en = '0;
        for (int i = 0; i < MAX_WORDS; i++) begin
          data[i] = draw_word(p);
          mask[i] = IS_WRITE[p] ? draw_mask(p) : '0;
        end

        case (phase)
          PHASE_FILL: begin
            int unsigned next_elem;
            int unsigned next_scale;
            next_elem  = fill_elem + ((valid[p] && ready[p]) ? 4 : 0);
            next_scale = fill_scale + ((valid[p] && ready[p]) ? 1 : 0);
            if (p == VPU_WR && next_elem < ELEM_WORDS) begin
              issue = 1'b1;
              addr = 16'(next_elem);
              en = 8'hF;
              mask = '1;
            end else if (p == QNT_ROW_WR && next_scale < SCALE_WORDS) begin
              // The quantizer write ports reach the scale store through their scale side only
              issue = 1'b1;
              side = 1'b1;
              side_addr = 16'h8000 | 16'(next_scale);
            end
          end

          PHASE_RANDOM, PHASE_HOT: begin
            issue = draw(p, 100) >= idle_percent[p];
            if (p == OPF_S) begin
              addr = draw_scale_addr(p, (phase == PHASE_HOT) ? 8 : SCALE_WORDS);
              en   = 8'h1;
            end else if (draw(p, 100) < scale_percent && (p == QNT_ROW_WR || p == QNT_COL_WR)) begin
              side = 1'b1;
              side_addr = draw_scale_addr(p, (phase == PHASE_HOT) ? 8 : SCALE_WORDS);
            end else if (draw(p, 100) < scale_percent && p != QNT_ROW_WR && p != QNT_COL_WR) begin
              addr = draw_scale_addr(p, (phase == PHASE_HOT) ? 8 : SCALE_WORDS);
              en   = 8'h1;
            end else begin
              addr = draw_elem_addr(p, (phase == PHASE_HOT) ? hot_rows : BANK_WORDS);
              en   = MAX_WORDS'(draw(p, 0));
              if (draw(p, 8) != 0) begin
                en |= MAX_WORDS'(1) << draw(p, WORDS[p]);
              end
              // The quantizer write ports may carry a whole scale word beside the element word
              if ((p == QNT_ROW_WR || p == QNT_COL_WR) && draw(p, 100) < 3 * scale_percent) begin
                side = 1'b1;
                side_addr = draw_scale_addr(p, (phase == PHASE_HOT) ? 8 : SCALE_WORDS);
              end
            end
          end

          PHASE_MERGE: begin
            // Each writer keeps one bank of the pair busy every other cycle,
            // the second one cycle behind the first, so the pair is never
            // free together unless the arbiter holds it for the reader.
            if (p == QNT_ROW_WR || (p == QNT_COL_WR && merge_cycle > 0)) begin
              issue = 1'b1;
              addr = 16'((draw(p, 4) * BANKS) + MERGE_BANK + ((p == QNT_COL_WR) ? 1 : 0));
              en = 8'h1;
              mask[0] = 32'h0000_FF00 | 32'(draw(p, 256));
            end else if (p == MERGE_TOP) begin
              issue = 1'b1;
              addr = 16'(draw(p, 4) * BANKS);
              en = '1;
            end
          end

          PHASE_SCRIPT: begin
            if (plan[p].stream || plan[p].at == now + 1) begin
              issue = 1'b1;
              addr  = plan[p].addr;
              if (plan[p].stream) begin
                addr += 16'(draw(p, 8) * (addr[15] ? SCALE_BANKS : BANKS));
              end
              en = '1;
              for (int i = 0; i < MAX_WORDS; i++) begin
                mask[i] = plan[p].partial ? draw_partial(p) : '1;
              end
              side = plan[p].side;
              side_addr = plan[p].side_addr;
              expect_at = plan[p].stream ? 0 : plan[p].expect_grant;
            end
          end

          PHASE_FLOOD: begin
            // Every port on element bank 0 or scale bank 0, writers often partial
            issue = 1'b1;
            if (p == OPF_S || (p != QNT_ROW_WR && p != QNT_COL_WR && draw(p, 2) == 0)) begin
              addr = scale_at(0, draw(p, 16));
              en   = 8'h1;
            end else begin
              addr = elem_at(0, draw(p, 16));
              en = '1;
              side = (p == QNT_ROW_WR || p == QNT_COL_WR) && draw(p, 2) == 0;
              side_addr = scale_at(0, draw(p, 16));
            end
            for (int i = 0; i < MAX_WORDS; i++) begin
              mask[i] = (draw(p, 2) == 0) ? draw_partial(p) : '1;
            end
          end

          default: issue = 1'b0;
        endcase

        if (addr[15] || p == OPF_S) begin
          en = 8'h1;
        end
        for (int i = 0; i < MAX_WORDS; i++) begin
          if (i >= WORDS[p]) begin
            en[i] = 1'b0;
          end
        end

        valid[p] <= issue;
        req[p].write <= IS_WRITE[p];
        req[p].addr <= (p == OPF_S) ? (addr | 16'h8000) : addr;
        word_en[p] <= en;
        wdata[p] <= IS_WRITE[p] ? data : '0;
        wmask[p] <= IS_WRITE[p] ? mask : '0;
        scale_en[p] <= side;
        scale_addr[p] <= side_addr;
        scale_wdata[p] <= draw_word(p);
        expect_grant[p] <= expect_at;
      end
    end
  end

  // Urgency levels, from flops as opf drives them
  always @(posedge clk) begin
    for (int u = 0; u < 3; u++) begin
      if (!rst_n) begin
        urgent[u] <= 1'b0;
      end else if (phase == PHASE_RANDOM || phase == PHASE_HOT) begin
        if (draw(PORTS, 100) < urgent_percent) begin
          urgent[u] <= !urgent[u];
        end
      end else if (phase == PHASE_SCRIPT) begin
        urgent[u] <= (now + 1 >= urgent_from[u]) && (now + 1 < urgent_until[u]);
      end else begin
        urgent[u] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    merge_cycle <= (phase == PHASE_MERGE) ? merge_cycle + 1 : 0;
  end

  // Fill pointers
  always @(posedge clk) begin
    if (phase == PHASE_FILL && rst_n) begin
      if (valid[VPU_WR] && ready[VPU_WR]) begin
        fill_elem <= fill_elem + 4;
      end
      if (valid[QNT_ROW_WR] && ready[QNT_ROW_WR]) begin
        fill_scale <= fill_scale + 1;
      end
    end
  end

  assign fill_done = (fill_elem >= ELEM_WORDS) && (fill_scale >= SCALE_WORDS);

  // Traffic knobs, redrawn by tb_spm between windows
  task automatic draw_knobs(bit heavy);
    for (int p = 0; p < PORTS; p++) begin
      idle_percent[p] = heavy ? draw(PORTS, 20) : draw(PORTS, 90);
    end
    scale_percent = draw(PORTS, 30);
    urgent_percent = draw(PORTS, 25);
    hot_rows = 1 + draw(PORTS, 4);
  endtask

  task automatic fail(string message);
    errors++;
    $error("tb_spm %s: %s", LARGE ? "large" : "small", message);
  endtask

  // Reference memory
  function automatic logic [255:0] model_word(bit scale, int unsigned index);
    return scale ? scale_mem[index] : elem_mem[index];
  endfunction

  function automatic logic [31:0] model_known(bit scale, int unsigned index);
    return scale ? scale_known[index] : elem_known[index];
  endfunction

  function automatic int unsigned word_index(int unsigned port, request_t r, int unsigned i);
    return r.cmd.addr[15] ? scale_index(r.cmd.addr) : elem_index(r.cmd.addr, i, WORDS[port]);
  endfunction

  function automatic bit word_used(int unsigned port, request_t r, int unsigned i);
    if (r.cmd.addr[15] && i != 0) return 1'b0;
    if (i >= WORDS[port] || !r.word_en[i]) return 1'b0;
    return !IS_WRITE[port] || (r.wmask[i] != '0);
  endfunction

  task automatic forget(bit scale, int unsigned index, logic [31:0] mask);
    if (scale) begin
      scale_known[index] &= ~mask;
    end else begin
      elem_known[index] &= ~mask;
    end
  endtask

  // A reset drops the bytes of writes that may or may not have landed: those granted
  // lately, and the head of each write queue, which may have been granted in the cycle
  // whose grant pulse the reset cleared. Later entries must never land.
  task automatic forget_in_flight();
    foreach (recent[k]) begin
      forget(recent[k].scale, recent[k].index, recent[k].mask);
    end
    recent.delete();
    for (int p = 0; p < PORTS; p++) begin
      if (IS_WRITE[p] && queue[p].size() != 0) begin
        request_t r;
        r = queue[p][0];
        for (int i = 0; i < MAX_WORDS; i++) begin
          if (word_used(p, r, i)) begin
            forget(r.cmd.addr[15], word_index(p, r, i), r.wmask[i]);
          end
        end
        if (r.scale_en) begin
          forget(1'b1, scale_index(r.scale_addr), '1);
        end
      end
    end
  endtask

  task automatic expect_idle_outputs(string when);
    if (ready != '0 || grant != '0 || rsp_valid != '0) begin
      fail($sformatf(
           "%s: ready %b, grant %b, response valid %b, expected all low",
           when,
           ready,
           grant,
           rsp_valid
           ));
    end
    checks++;
  endtask

  // Queue, grant and memory model
  // Sampled at the end of each cycle. A grant pulse in cycle c stands for the grant in
  // cycle c - 1 of the oldest request of that port, so the model performs grants one
  // cycle late and in grant order.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forget_in_flight();
      for (int p = 0; p < PORTS; p++) begin
        queue[p].delete();
        expected[p].delete();
        overdue[p] = 1'b0;
        last_grant[p] = 0;
      end
      if (clk) begin
        expect_idle_outputs("in reset");
      end
      in_reset_last = 1'b1;
    end else if (release_next) begin
      expect_idle_outputs("in the cycle reset ends");
      in_reset_last = 1'b1;
    end else begin
      request_t granted[PORTS];
      logic [PORTS-1:0] pulsed;
      logic [MAX_WORDS-1:0][255:0] old_words[PORTS];
      bit first_cycle;
      int unsigned grant_cycle;

      first_cycle = in_reset_last;
      in_reset_last = 1'b0;
      grant_cycle = now - 1;
      pulsed = '0;

      // Grant pulses against the queues
      for (int p = 0; p < PORTS; p++) begin
        if (grant[p]) begin
          checks++;
          if (queue[p].size() == 0) begin
            fail($sformatf("%s grant pulse at cycle %0d without a request", NAMES[p], now));
          end else begin
            int unsigned head_start;
            int unsigned head_wait;
            int unsigned push_wait;
            granted[p] = queue[p].pop_front();
            pulsed[p]  = 1'b1;
            grants[p]++;
            if (granted[p].pushed + 1 > grant_cycle) begin
              fail($sformatf(
                   "%s request pushed in cycle %0d granted in cycle %0d",
                   NAMES[p],
                   granted[p].pushed,
                   grant_cycle
                   ));
            end
            head_start = granted[p].pushed + 1;
            if (last_grant[p] + 1 > head_start) begin
              head_start = last_grant[p] + 1;
            end
            head_wait = grant_cycle - head_start;
            push_wait = grant_cycle - granted[p].pushed;
            if (head_wait > head_wait_max[p]) head_wait_max[p] = head_wait;
            if (push_wait > push_wait_max[p]) push_wait_max[p] = push_wait;
            if (head_wait > HEAD_WAIT_BOUND || push_wait > PUSH_WAIT_BOUND) begin
              fail($sformatf(
                   "%s request pushed in cycle %0d granted in cycle %0d, %0d cycles at the head (bound %0d), %0d from the push (bound %0d)",
                   NAMES[p],
                   granted[p].pushed,
                   grant_cycle,
                   head_wait,
                   HEAD_WAIT_BOUND,
                   push_wait,
                   PUSH_WAIT_BOUND
                   ));
            end
            if (granted[p].expect_grant != 0 && granted[p].expect_grant != grant_cycle) begin
              fail($sformatf(
                   "%s request pushed in cycle %0d granted in cycle %0d, planned for %0d",
                   NAMES[p],
                   granted[p].pushed,
                   grant_cycle,
                   granted[p].expect_grant
                   ));
            end
            if (granted[p].after_reset) begin
              first_grants++;
            end
            if (p == OPF_A && urgent[0] || p == OPF_B && urgent[1] || p == OPF_S && urgent[2]) begin
              urgent_grants++;
            end
            last_grant[p] = grant_cycle;
            overdue[p] = 1'b0;
          end
        end
      end

      // Ready is the queue's room, from a flop
      for (int p = 0; p < PORTS; p++) begin
        checks++;
        if (ready[p] != (queue[p].size() < QUEUE_DEPTH)) begin
          fail($sformatf(
               "%s ready %0b in cycle %0d with %0d requests queued",
               NAMES[p],
               ready[p],
               now,
               queue[p].size()
               ));
        end
        if (queue[p].size() != 0 && !busy) begin
          fail($sformatf("busy low in cycle %0d with a %s request queued", now, NAMES[p]));
        end
      end

      // Reads see the memory before the writes granted in the same cycle
      for (int p = 0; p < PORTS; p++) begin
        if (pulsed[p] && !IS_WRITE[p]) begin
          for (int i = 0; i < MAX_WORDS; i++) begin
            old_words[p][i] = '0;
            if (word_used(p, granted[p], i)) begin
              old_words[p][i] = model_word(granted[p].cmd.addr[15], word_index(p, granted[p], i));
            end
          end
        end
      end

      // Writes
      while (recent.size() > 0 && recent[0].cycle + LATENCY + 2 < grant_cycle) begin
        void'(recent.pop_front());
      end
      for (int p = 0; p < PORTS; p++) begin
        if (pulsed[p] && IS_WRITE[p]) begin
          request_t r;
          r = granted[p];
          for (int i = 0; i < WORDS[p]; i++) begin
            if (word_used(p, r, i)) begin
              int unsigned index;
              bit scale;
              logic [255:0] word;
              index = word_index(p, r, i);
              scale = r.cmd.addr[15];
              word  = model_word(scale, index);
              for (int b = 0; b < 32; b++) begin
                if (r.wmask[i][b]) begin
                  word[8*b+:8] = r.wdata[i][8*b+:8];
                end
              end
              if (scale) begin
                scale_mem[index] = word;
                scale_known[index] |= r.wmask[i];
              end else begin
                elem_mem[index] = word;
                elem_known[index] |= r.wmask[i];
              end
              recent.push_back('{grant_cycle, scale, index, r.wmask[i]});
              if (r.wmask[i] != '1) begin
                rmw_writes++;
                if (phase == PHASE_MERGE) begin
                  merge_partials++;
                end
              end
            end
          end
          if (r.scale_en) begin
            int unsigned index;
            index = scale_index(r.scale_addr);
            scale_mem[index] = r.scale_wdata;
            scale_known[index] = '1;
            recent.push_back('{grant_cycle, 1'b1, index, '1});
            scale_side_writes++;
          end
        end
      end

      // Expected read data
      // A write to the same word in the same cycle would leave either value
      // acceptable, although the arbiter never grants both on one bank.
      for (int p = 0; p < PORTS; p++) begin
        if (pulsed[p] && !IS_WRITE[p]) begin
          expect_t entry;
          entry.due = grant_cycle + LATENCY;
          entry.addr = granted[p].cmd.addr;
          entry.word_en = '0;
          for (int i = 0; i < MAX_WORDS; i++) begin
            entry.old_data[i] = old_words[p][i];
            entry.new_data[i] = '0;
            entry.known[i] = '0;
            if (word_used(p, granted[p], i)) begin
              int unsigned index;
              bit scale;
              scale = granted[p].cmd.addr[15];
              index = word_index(p, granted[p], i);
              entry.word_en[i] = 1'b1;
              entry.new_data[i] = model_word(scale, index);
              entry.known[i] = model_known(scale, index);
              if (entry.new_data[i] != entry.old_data[i]) begin
                free_order++;
              end
            end
          end
          expected[p].push_back(entry);
        end
      end

      // Responses
      for (int p = 0; p < PORTS; p++) begin
        if (!IS_WRITE[p]) begin
          if (rsp_valid[p]) begin
            checks++;
            if (expected[p].size() == 0) begin
              fail($sformatf("%s response in cycle %0d without a granted read", NAMES[p], now));
            end else begin
              expect_t entry;
              entry = expected[p].pop_front();
              if (entry.due != now) begin
                fail($sformatf(
                     "%s response in cycle %0d, due in cycle %0d", NAMES[p], now, entry.due));
              end
              for (int i = 0; i < MAX_WORDS; i++) begin
                if (entry.word_en[i]) begin
                  logic [255:0] care;
                  for (int b = 0; b < 32; b++) begin
                    care[8*b+:8] = {8{entry.known[i][b]}};
                  end
                  if (((rsp_rdata[p][i] ^ entry.old_data[i]) & care) != '0 &&
                      ((rsp_rdata[p][i] ^ entry.new_data[i]) & care) != '0) begin
                    fail($sformatf(
                         "%s address %h word %0d read %h in cycle %0d, expected %h (known bytes %h)",
                         NAMES[p],
                         entry.addr,
                         i,
                         rsp_rdata[p][i],
                         now,
                         entry.new_data[i],
                         entry.known[i]
                         ));
                  end
                  if (entry.known[i] != '0) begin
                    checks++;
                  end
                end
              end
            end
          end else if (expected[p].size() != 0 && expected[p][0].due <= now) begin
            fail($sformatf("%s response missing in cycle %0d", NAMES[p], now));
            void'(expected[p].pop_front());
          end
        end
      end

      // Pushes
      for (int p = 0; p < PORTS; p++) begin
        if (first_cycle && valid[p]) begin
          checks++;
          if (!ready[p]) begin
            fail($sformatf("%s not ready in the first cycle after reset", NAMES[p]));
          end
        end
        if (valid[p] && ready[p]) begin
          request_t r;
          r.pushed = now;
          r.cmd = req[p];
          r.word_en = (p == OPF_S) ? MAX_WORDS'(1) : word_en[p];
          r.wdata = wdata[p];
          r.wmask = wmask[p];
          r.scale_en = scale_en[p];
          r.scale_addr = scale_addr[p];
          r.scale_wdata = scale_wdata[p];
          r.after_reset = first_cycle;
          r.expect_grant = expect_grant[p];
          if (first_cycle) begin
            first_pushes++;
          end
          queue[p].push_back(r);
          pushes[p]++;
          last_push[p] = now;
        end
      end

      // A head request not yet granted past the bound
      for (int p = 0; p < PORTS; p++) begin
        if (queue[p].size() != 0 && !overdue[p]) begin
          int unsigned head_start;
          head_start = queue[p][0].pushed + 1;
          if (last_grant[p] + 1 > head_start) begin
            head_start = last_grant[p] + 1;
          end
          if (now > head_start + HEAD_WAIT_BOUND || now > queue[p][0].pushed + PUSH_WAIT_BOUND) begin
            fail($sformatf(
                 "%s request pushed in cycle %0d still waiting in cycle %0d",
                 NAMES[p],
                 queue[p][0].pushed,
                 now
                 ));
            overdue[p] = 1'b1;
          end
        end
      end
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    now = 0;
    checks = 0;
    errors = 0;
    in_reset_last = 1'b0;
    first_pushes = 0;
    first_grants = 0;
    merge_top_grants = 0;
    merge_partials = 0;
    free_order = 0;
    fill_elem = 0;
    fill_scale = 0;
    scale_percent = 10;
    urgent_percent = 5;
    hot_rows = 2;
    rmw_writes = 0;
    urgent_grants = 0;
    urgency_rounds = 0;
    worst_push_wait = 0;
    worst_head_wait = 0;
    for (int u = 0; u < 3; u++) begin
      urgent_from[u]  = 0;
      urgent_until[u] = 0;
    end
    for (int p = 0; p <= PORTS; p++) begin
      rng[p] = seed * 32'h9E37_79B9 + (p + 1) * 32'h85EB_CA6B + (LARGE ? 32'h1234_5678 : 0);
      if (rng[p] == 0) rng[p] = 1;
    end
    for (int p = 0; p < PORTS; p++) begin
      head_wait_max[p] = 0;
      push_wait_max[p] = 0;
      grants[p] = 0;
      pushes[p] = 0;
      last_push[p] = 0;
      last_grant[p] = 0;
      overdue[p] = 1'b0;
      idle_percent[p] = 50;
      rate_grants[p] = 0;
      rate_window[p] = 0;
      plan[p] = '{1'b0, 0, '0, 1'b0, 1'b0, '0, 0};
    end
    for (int w = 0; w < ELEM_WORDS; w++) begin
      elem_known[w] = '0;
    end
    for (int w = 0; w < SCALE_WORDS; w++) begin
      scale_known[w] = '0;
    end
  end

  // Scripted rounds
  // A task runs in the second half of a cycle, so now is the current cycle and a
  // request planned for cycle now + 1 is presented, and pushed, in that cycle.
  task automatic clear_plan();
    for (int p = 0; p < PORTS; p++) begin
      plan[p] = '{1'b0, 0, '0, 1'b0, 1'b0, '0, 0};
    end
    for (int u = 0; u < 3; u++) begin
      urgent_from[u]  = 0;
      urgent_until[u] = 0;
    end
  endtask

  task automatic shot(int unsigned port, int unsigned at, logic [15:0] addr, bit partial);
    plan[port] = '{1'b0, at, addr, partial, 1'b0, '0, 0};
  endtask

  task automatic wait_cycle(int unsigned cycle);
    while (now < cycle) @(negedge clk);
  endtask

  task automatic wait_granted(int unsigned port, int unsigned pushed_at);
    int unsigned limit;
    limit = pushed_at + PUSH_WAIT_BOUND + 4;
    while ((last_grant[port] <= pushed_at || last_push[port] < pushed_at) && now < limit) begin
      @(negedge clk);
    end
  endtask

  // Pointer position
  // The DMA read port and operand port A ask for bank 0 in the same cycle with nothing
  // else running. A is ranked ahead only as turn holder, so a grant of A before the DMA
  // read port puts the pointer at A. Attempts are 12 cycles apart, which moves the
  // pointer one port further each time.
  task automatic sync_pointer(output int unsigned at_a, output bit found);
    int unsigned start;
    found = 1'b0;
    at_a  = 0;
    @(negedge clk);
    start = now + 2;
    for (int attempt = 0; attempt < SYNC_ATTEMPTS && !found; attempt++) begin
      int unsigned push_at;
      push_at = start + 12 * attempt;
      wait_cycle(push_at - 1);
      shot(DMA_RD, push_at, elem_at(0, draw(PORTS, BANK_WORDS)), 1'b0);
      shot(OPF_A, push_at, elem_at(0, draw(PORTS, BANK_WORDS)), 1'b0);
      wait_cycle(push_at + 4);
      if (last_push[DMA_RD] != push_at || last_push[OPF_A] != push_at) begin
        fail($sformatf(
             "pointer search: requests planned for cycle %0d pushed in %0d and %0d",
             push_at,
             last_push[DMA_RD],
             last_push[OPF_A]
             ));
        return;
      end
      if (last_grant[OPF_A] == push_at + 1 && last_grant[DMA_RD] == push_at + 2) begin
        found = 1'b1;
        at_a  = push_at + 1;
      end else if (!(last_grant[DMA_RD] == push_at + 1 && last_grant[OPF_A] == push_at + 2)) begin
        fail($sformatf(
             "pointer search: %s and %s both asking bank 0 from cycle %0d granted in cycles %0d and %0d",
             NAMES[DMA_RD],
             NAMES[OPF_A],
             push_at + 1,
             last_grant[DMA_RD],
             last_grant[OPF_A]
             ));
        return;
      end
    end
    if (!found) begin
      fail($sformatf(
           "pointer search: %s never ranked ahead of %s in %0d attempts",
           NAMES[OPF_A],
           NAMES[DMA_RD],
           SYNC_ATTEMPTS
           ));
    end
  endtask

  // Urgency rounds
  // The DMA read port streams on the banks of one operand port, whose single request
  // reaches the queue head in cycle h with the pointer placed so that the DMA port is
  // ranked ahead of it in cycles h and h + 1. Without urgency the operand port is
  // granted in h + 2, once it has aged. A level raised in cycle h takes effect in h + 1,
  // and one raised in h - 1 takes effect in h. Operand port S meets the DMA port on scale
  // bank 0 with the pointer at the DMA write port in cycle h, A and B on element bank 0
  // with the pointer at the accumulator port.
  task automatic run_urgency();
    for (int u = 0; u < 3; u++) begin
      for (int variant = 0; variant < 3; variant++) begin
        int unsigned at_a;
        bit found;
        int unsigned port;
        int unsigned pointer_at_h;
        int unsigned h;
        int unsigned expect_at;
        logic [15:0] port_addr;
        logic [15:0] dma_addr;

        port = URGENCY_PORTS[u];
        clear_plan();
        sync_pointer(at_a, found);
        if (!found) return;
        pointer_at_h = (port == OPF_S) ? DMA_WR : ACC_WR + 1;
        h = now + 8;
        while ((OPF_A + h - at_a) % PORTS != pointer_at_h) h++;
        if (port == OPF_S) begin
          port_addr = scale_at(0, draw(PORTS, SCALE_BANK_WORDS));
          dma_addr  = scale_at(0, draw(PORTS, 8));
        end else begin
          port_addr = elem_at(0, draw(PORTS, BANK_WORDS));
          dma_addr  = elem_at(0, draw(PORTS, 8));
        end

        wait_cycle(h - 6);
        plan[DMA_RD] = '{1'b1, 0, dma_addr, 1'b0, 1'b0, '0, 0};
        if (variant == 1) begin
          urgent_from[u]  = h;
          urgent_until[u] = h + 6;
        end else if (variant == 2) begin
          urgent_from[u]  = h - 1;
          urgent_until[u] = h + 6;
        end
        wait_cycle(h - 2);
        shot(port, h - 1, port_addr, 1'b0);
        wait_cycle(h + 3);
        plan[DMA_RD].stream = 1'b0;
        wait_granted(port, h - 1);
        urgent_until[u] = 0;

        expect_at = (variant == 0) ? h + 2 : (variant == 1) ? h + 1 : h;
        checks++;
        urgency_rounds++;
        if (last_push[port] != h - 1 || last_grant[port] != expect_at) begin
          fail($sformatf(
               "urgency round of %s (%s): request pushed in cycle %0d granted in cycle %0d, expected push in %0d and grant in %0d",
               NAMES[port],
               (variant == 0) ? "not urgent" :
                         (variant == 1) ? "urgent from the head cycle" :
                         "urgent from the push cycle",
               last_push[port],
               last_grant[port],
               h - 1,
               expect_at
               ));
        end
        repeat (12) @(negedge clk);
      end
    end
    clear_plan();
  endtask

  // Worst case of the wait bound
  // The quantizer read port (the target) asks for the top two element banks just after the
  // pointer has left it, and a second request follows in the next cycle. The two quantizer
  // writers keep one of the target's banks held in every cycle by read-modify-writes on
  // the other one, alternating, until the target's own turn. Every other port asks for a
  // bank held by a read-modify-write granted in the cycle before its turn, so its turn
  // lasts two cycles. The target is refused in the first cycle of its turn, on its held
  // bank, and granted in the second, 21 cycles after reaching the head. The second request
  // then goes through the same round and is granted 43 cycles after its push. Each
  // scripted request carries its planned grant cycle, which the model checks.
  task automatic worst_shot(int unsigned port, int unsigned at, logic [15:0] addr, bit partial,
                            int unsigned expect_at);
    plan[port] = '{1'b0, at, addr, partial, 1'b0, '0, expect_at};
  endtask

  task automatic worst_pushes(int unsigned base, int signed offset, bit first_round);
    int unsigned at;
    int unsigned row;
    logic [15:0] target_bank;
    logic [15:0] other_bank;
    at = base + offset;
    row = draw(PORTS, BANK_WORDS);
    target_bank = BANKS - 2;
    other_bank = BANKS - 1;
    case (offset)
      -2: worst_shot(DMA_WR, at, scale_at(1, row), 1'b1, at + 1);
      -1: begin
        if (first_round) worst_shot(QNT_RD, at, elem_at(target_bank, row), 1'b0, at + 22);
        plan[QNT_ROW_WR] = '{
            1'b0,
            at,
            elem_at(target_bank, row),
            1'b1,
            1'b1,
            scale_at(1, row + 1),
            at + 2
        };
        worst_shot(QNT_COL_WR, at, elem_at(other_bank, row), 1'b1, at + 1);
      end
      0: if (first_round) worst_shot(QNT_RD, at, elem_at(target_bank, row + 1), 1'b0, at + 43);
      1: begin
        worst_shot(QNT_COL_WR, at, elem_at(target_bank, row), 1'b1, at + 2);
        worst_shot(QNT_ROW_WR, at, elem_at(other_bank, row), 1'b1, at + 1);
      end
      2: worst_shot(DMA_WR, at, elem_at(0, row), 1'b1, at + 1);
      3: worst_shot(VPU_RD, at, elem_at(0, row), 1'b0, at + 2);
      4: worst_shot(ACC_WR, at, elem_at(4, row), 1'b1, at + 1);
      5: worst_shot(VPU_WR, at, elem_at(4, row), 1'b0, at + 2);
      6: worst_shot(DMA_WR, at, scale_at(0, row), 1'b1, at + 1);
      7: worst_shot(OPF_S, at, scale_at(0, row), 1'b0, at + 2);
      8: worst_shot(ACC_WR, at, elem_at(2 * OPF, row), 1'b1, at + 1);
      9: worst_shot(DMA_WR, at, elem_at(2 * OPF, row), 1'b1, at + 2);
      11: worst_shot(DMA_RD, at, elem_at(2 * OPF, row), 1'b0, at + 2);
      12: worst_shot(ACC_WR, at, elem_at(0, row), 1'b1, at + 1);
      13: worst_shot(OPF_A, at, elem_at(0, row), 1'b0, at + 2);
      14: worst_shot(DMA_WR, at, elem_at(OPF, row), 1'b1, at + 1);
      15: worst_shot(OPF_B, at, elem_at(OPF, row), 1'b0, at + 2);
      16: worst_shot(DMA_WR, at, elem_at(2 * OPF + WIDE, row), 1'b1, at + 1);
      17: worst_shot(ACC_WR, at, elem_at(2 * OPF + WIDE, row), 1'b0, at + 2);
      default: ;
    endcase

    // Target chain from the third cycle on: the row writer on odd offsets, the column
    // writer on even ones
    if (offset >= 3 && offset <= 17 && offset % 2 == 1) begin
      worst_shot(QNT_ROW_WR, at, elem_at(other_bank, row + 2), 1'b1, at + 1);
    end else if (offset >= 4 && offset <= 18 && offset % 2 == 0) begin
      worst_shot(QNT_COL_WR, at, elem_at(target_bank, row + 2), 1'b1, at + 1);
    end
  endtask

  task automatic run_worst();
    int unsigned at_a;
    bit found;
    int unsigned h;
    clear_plan();
    sync_pointer(at_a, found);
    if (!found) return;
    h = now + 8;
    while ((OPF_A + h - at_a) % PORTS != QNT_ROW_WR) h++;
    for (int round = 0; round < 2; round++) begin
      int unsigned base;
      base = h + 22 * round;
      for (int offset = -2; offset <= 19; offset++) begin
        wait_cycle(base + offset - 1);
        worst_pushes(base, offset, round == 0);
      end
    end
    wait_cycle(h + 48);
    checks++;
    if (last_push[QNT_RD] != h) begin
      fail($sformatf(
           "worst case: second target request pushed in cycle %0d, planned for %0d",
           last_push[QNT_RD],
           h
           ));
    end else begin
      worst_push_wait = last_grant[QNT_RD] - h;
      worst_head_wait = last_grant[QNT_RD] - (h + 22);
      if (worst_push_wait != PUSH_WAIT_BOUND || worst_head_wait != HEAD_WAIT_BOUND) begin
        fail($sformatf(
             "worst case: target waited %0d cycles from push and %0d at the head, expected %0d and %0d",
             worst_push_wait,
             worst_head_wait,
             PUSH_WAIT_BOUND,
             HEAD_WAIT_BOUND
             ));
      end
    end
    clear_plan();
  endtask

  // Sustained rate
  // Two groups of ports, each on banks of its own, push in every cycle with whole masks.
  // With no conflict every port must be granted in every cycle, with ready high throughout.
  task automatic run_rate(int unsigned group);
    logic [PORTS-1:0] active;
    int unsigned start;
    clear_plan();
    active = '0;
    if (group == 0) begin
      plan[OPF_S]  = '{1'b1, 0, scale_at(0, 0), 1'b0, 1'b0, '0, 0};
      plan[DMA_WR] = '{1'b1, 0, scale_at(1, 0), 1'b0, 1'b0, '0, 0};
      plan[DMA_RD] = '{1'b1, 0, scale_at(2, 0), 1'b0, 1'b0, '0, 0};
      plan[ACC_WR] = '{1'b1, 0, scale_at(3, 0), 1'b0, 1'b0, '0, 0};
      plan[OPF_A]  = '{1'b1, 0, elem_at(0, 0), 1'b0, 1'b0, '0, 0};
      plan[OPF_B]  = '{1'b1, 0, elem_at(OPF, 0), 1'b0, 1'b0, '0, 0};
      plan[VPU_RD] = '{1'b1, 0, elem_at(2 * OPF, 0), 1'b0, 1'b0, '0, 0};
      plan[VPU_WR] = '{1'b1, 0, elem_at(2 * OPF + 4, 0), 1'b0, 1'b0, '0, 0};
    end else begin
      plan[QNT_RD] = '{1'b1, 0, elem_at(0, 0), 1'b0, 1'b0, '0, 0};
      plan[QNT_ROW_WR] = '{1'b1, 0, elem_at(2, 0), 1'b0, 1'b1, scale_at(1, 0), 0};
      plan[QNT_COL_WR] = '{1'b1, 0, elem_at(3, 0), 1'b0, 1'b1, scale_at(2, 0), 0};
      plan[DMA_WR] = '{1'b1, 0, elem_at(4, 0), 1'b0, 1'b0, '0, 0};
      plan[DMA_RD] = '{1'b1, 0, elem_at(4 + WIDE, 0), 1'b0, 1'b0, '0, 0};
      plan[ACC_WR] = '{1'b1, 0, elem_at(4 + 2 * WIDE, 0), 1'b0, 1'b0, '0, 0};
      plan[OPF_A] = '{1'b1, 0, elem_at(2 * OPF, 0), 1'b0, 1'b0, '0, 0};
      plan[OPF_B] = '{1'b1, 0, elem_at(3 * OPF, 0), 1'b0, 1'b0, '0, 0};
      plan[OPF_S] = '{1'b1, 0, scale_at(0, 0), 1'b0, 1'b0, '0, 0};
    end
    for (int p = 0; p < PORTS; p++) begin
      active[p] = plan[p].stream;
    end
    @(negedge clk);
    start = now;
    while (now < start + RATE_CYCLES) begin
      @(negedge clk);
      if (now >= start + RATE_WARMUP) begin
        for (int p = 0; p < PORTS; p++) begin
          if (active[p]) begin
            checks++;
            rate_window[p]++;
            if (grant[p]) begin
              rate_grants[p]++;
            end else begin
              fail($sformatf("rate group %0d: %s not granted in cycle %0d", group, NAMES[p], now - 1
                   ));
            end
            if (!ready[p] || !valid[p]) begin
              fail($sformatf(
                   "rate group %0d: %s valid %0b ready %0b in cycle %0d",
                   group,
                   NAMES[p],
                   valid[p],
                   ready[p],
                   now
                   ));
            end
          end
        end
      end
    end
    clear_plan();
  endtask

  // Reset with every queue full
  task automatic wait_all_full(output bit full);
    int unsigned limit;
    full  = 1'b0;
    limit = now + 2000;
    while (!full && now < limit) begin
      @(negedge clk);
      full = (ready == '0) && (valid == '1);
    end
    if (!full) begin
      fail("flood: the queues of all ports were never full together");
    end
  endtask

  task automatic report();
    string name;
    name = LARGE ? "large" : "small";
    $display("tb_spm %s: per port grants, most cycles at the queue head, most from push to grant:",
             name);
    for (int p = 0; p < PORTS; p++) begin
      $display("  %s: %0d grants, head wait %0d, push to grant %0d, rate %0d of %0d cycles",
               NAMES[p], grants[p], head_wait_max[p], push_wait_max[p], rate_grants[p],
               rate_window[p]);
    end
    $display("tb_spm %s: merge test top grants %0d, partial writes %0d", name, merge_top_grants,
             merge_partials);
    $display("tb_spm %s: %0d scale words written beside element words, %0d read-modify-writes",
             name, scale_side_writes, rmw_writes);
    $display("tb_spm %s: %0d urgency rounds, %0d grants while urgent", name, urgency_rounds,
             urgent_grants);
    $display("tb_spm %s: worst case %0d cycles from push to grant, %0d at the head", name,
             worst_push_wait, worst_head_wait);
    if (scale_side_writes == 0) begin
      fail("no scale word was written beside an element word");
    end
    if (merge_partials == 0) begin
      fail("merge test issued no partial writes");
    end
    if (merge_top_grants == 0) begin
      fail("merge test reader was never granted");
    end
    if (worst_push_wait == 0) begin
      fail("the worst case was not measured");
    end
    if (urgency_rounds != 9) begin
      fail($sformatf("%0d of 9 urgency rounds ran", urgency_rounds));
    end
    for (int p = 0; p < PORTS; p++) begin
      if (rate_window[p] == 0) begin
        fail($sformatf("%s had no rate window", NAMES[p]));
      end
    end
    if (free_order != 0) begin
      $display("tb_spm %s: %0d reads met a write in the same cycle", name, free_order);
    end
  endtask

  function automatic bit drained();
    for (int p = 0; p < PORTS; p++) begin
      if (queue[p].size() != 0 || expected[p].size() != 0) return 1'b0;
    end
    return !busy && valid == '0;
  endfunction

  function automatic int unsigned outstanding();
    int unsigned count = 0;
    for (int p = 0; p < PORTS; p++) begin
      count += queue[p].size() + expected[p].size();
    end
    return count;
  endfunction

  // Merge reader grants
  always @(posedge clk) begin
    if (phase == PHASE_MERGE && rst_n && grant[MERGE_TOP]) begin
      merge_top_grants++;
    end
  end

endmodule
