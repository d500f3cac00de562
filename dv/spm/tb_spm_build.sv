// Scratchpad bench for one build: drivers, memory model and wait measurement
module tb_spm_build #(
    parameter czn_pkg::czn_build_e BUILD = czn_pkg::CZN_BUILD_SMALL
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              release_next,
    input  logic        [2:0] phase,
    output logic              fill_done,
    output logic              worst_done,
    output int unsigned       checks,
    output int unsigned       errors
);

  import czn_pkg::*;

  // Phases driven by tb_spm
  localparam logic [2:0] PHASE_IDLE = 3'd0;
  localparam logic [2:0] PHASE_FILL = 3'd1;
  localparam logic [2:0] PHASE_RANDOM = 3'd2;
  localparam logic [2:0] PHASE_HOT = 3'd3;
  localparam logic [2:0] PHASE_MERGE = 3'd4;
  localparam logic [2:0] PHASE_WORST = 3'd5;
  localparam logic [2:0] PHASE_PRECEDENCE = 3'd6;

  // Geometry and port shapes
  localparam bit LARGE = (BUILD == CZN_BUILD_LARGE);
  localparam int unsigned PORTS = 10;
  localparam int unsigned MAX_WORDS = 8;
  localparam int unsigned BANKS = LARGE ? 32 : 16;
  localparam int unsigned BANK_WORDS = LARGE ? 1024 : 512;
  localparam int unsigned SCALE_BANK_WORDS = LARGE ? 256 : 64;
  localparam int unsigned ELEM_WORDS = BANKS * BANK_WORDS;
  localparam int unsigned SCALE_WORDS = 4 * SCALE_BANK_WORDS;
  localparam int unsigned WIDE = LARGE ? 2 : 1;
  localparam int unsigned OPF = LARGE ? 8 : 4;
  localparam int unsigned LATENCY = 4;
  localparam int unsigned WAIT_BOUND = 19;
  localparam int unsigned AGE_LIMIT = 2;
  localparam int unsigned WORDS[PORTS] = '{WIDE, WIDE, OPF, OPF, WIDE, 2, 1, 1, 4, 4};
  localparam bit IS_WRITE[PORTS] = '{1, 0, 0, 0, 1, 0, 1, 1, 0, 1};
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
      "vpu_wr"
  };

  // Ports of the directed merge test
  localparam int unsigned MERGE_TOP = 2;
  localparam int unsigned MERGE_ROW_WR = 6;
  localparam int unsigned MERGE_COL_WR = 7;
  localparam int unsigned MERGE_BANK = 2;

  // Operand port A against the DMA write port on bank 0
  localparam int unsigned PRECEDENCE_HIGH = 2;
  localparam int unsigned PRECEDENCE_LOW = 0;
  localparam int unsigned PRECEDENCE_MIN_GRANTS = 3;

  // Worst-case wait of the vector read port behind read-modify-writes
  localparam int unsigned WORST_PORT = 8;
  localparam int unsigned WORST_SYNC_WRITER = 7;
  localparam int unsigned WORST_SYNC_BANK = 4;
  localparam int unsigned WORST_ROUNDS = 4;
  localparam int unsigned WORST_LAST = 20;
  localparam int unsigned WORST_SYNC_LIMIT = 200;
  localparam logic [1:0] WORST_SYNC = 2'd0;
  localparam logic [1:0] WORST_RUN = 2'd1;
  localparam logic [1:0] WORST_DONE = 2'd2;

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

  logic [PORTS-1:0] valid;
  logic [PORTS-1:0] ready;
  spm_cmd_t [PORTS-1:0] req;
  logic [PORTS-1:0][MAX_WORDS-1:0] word_en;
  spm_word_t [PORTS-1:0][MAX_WORDS-1:0] wdata;
  spm_mask_t [PORTS-1:0][MAX_WORDS-1:0] wmask;
  logic [PORTS-1:0] scale_en;
  logic [PORTS-1:0][15:0] scale_addr;
  spm_word_t [PORTS-1:0] scale_wdata;
  logic [PORTS-1:0] rsp_valid;
  spm_word_t [PORTS-1:0][MAX_WORDS-1:0] rsp_rdata;
  logic busy;

  logic [255:0] elem_mem[ELEM_WORDS];
  logic [31:0] elem_known[ELEM_WORDS];
  logic [255:0] scale_mem[SCALE_WORDS];
  logic [31:0] scale_known[SCALE_WORDS];
  expect_t expected[PORTS][$];
  write_record_t recent[$];

  int unsigned seed;
  int unsigned cycle;
  int unsigned rng[PORTS+1];
  int unsigned wait_count[PORTS];
  int unsigned wait_max[PORTS];
  int unsigned grants[PORTS];
  int unsigned merge_top_grants;
  int unsigned merge_top_wait_max;
  int unsigned merge_partials;
  int unsigned merge_cycle;
  int unsigned free_order;
  int unsigned fill_elem;
  int unsigned fill_scale;
  int unsigned idle_percent[PORTS];
  int unsigned scale_percent;
  int unsigned hot_rows;
  int unsigned scale_side_writes;
  logic [1:0] worst_state;
  int worst_at;
  int unsigned worst_round;
  int unsigned worst_row;
  int unsigned worst_sync_cycles;
  int unsigned worst_full_waits;
  int unsigned worst_wait;
  logic [PORTS-1:0] worst_expected[WORST_LAST+1];
  bit precedence_synced;
  int unsigned precedence_wait;
  int unsigned precedence_turn_grants;
  int unsigned precedence_age_grants;
  int unsigned model_pointer;
  bit model_promoted;
  int unsigned model_age;

  // Device under test
  czn_spm #(
      .BUILD(BUILD)
  ) u_dut (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .dma_wr_spm_req_valid          (valid[0]),
      .spm_dma_wr_req_ready          (ready[0]),
      .dma_wr_spm_req                (req[0]),
      .dma_wr_spm_req_word_en        (word_en[0][WIDE-1:0]),
      .dma_wr_spm_req_wdata          (wdata[0][WIDE-1:0]),
      .dma_wr_spm_req_wmask          (wmask[0][WIDE-1:0]),
      .dma_rd_spm_req_valid          (valid[1]),
      .spm_dma_rd_req_ready          (ready[1]),
      .dma_rd_spm_req                (req[1]),
      .dma_rd_spm_req_word_en        (word_en[1][WIDE-1:0]),
      .spm_dma_rd_rsp_valid          (rsp_valid[1]),
      .spm_dma_rd_rsp_rdata          (rsp_rdata[1][WIDE-1:0]),
      .opf_a_spm_req_valid           (valid[2]),
      .spm_opf_a_req_ready           (ready[2]),
      .opf_a_spm_req                 (req[2]),
      .opf_a_spm_req_word_en         (word_en[2][OPF-1:0]),
      .spm_opf_a_rsp_valid           (rsp_valid[2]),
      .spm_opf_a_rsp_rdata           (rsp_rdata[2][OPF-1:0]),
      .opf_b_spm_req_valid           (valid[3]),
      .spm_opf_b_req_ready           (ready[3]),
      .opf_b_spm_req                 (req[3]),
      .opf_b_spm_req_word_en         (word_en[3][OPF-1:0]),
      .spm_opf_b_rsp_valid           (rsp_valid[3]),
      .spm_opf_b_rsp_rdata           (rsp_rdata[3][OPF-1:0]),
      .acc_wr_spm_req_valid          (valid[4]),
      .spm_acc_wr_req_ready          (ready[4]),
      .acc_wr_spm_req                (req[4]),
      .acc_wr_spm_req_word_en        (word_en[4][WIDE-1:0]),
      .acc_wr_spm_req_wdata          (wdata[4][WIDE-1:0]),
      .acc_wr_spm_req_wmask          (wmask[4][WIDE-1:0]),
      .qnt_rd_spm_req_valid          (valid[5]),
      .spm_qnt_rd_req_ready          (ready[5]),
      .qnt_rd_spm_req                (req[5]),
      .qnt_rd_spm_req_word_en        (word_en[5][1:0]),
      .spm_qnt_rd_rsp_valid          (rsp_valid[5]),
      .spm_qnt_rd_rsp_rdata          (rsp_rdata[5][1:0]),
      .qnt_row_wr_spm_req_valid      (valid[6]),
      .spm_qnt_row_wr_req_ready      (ready[6]),
      .qnt_row_wr_spm_req            (req[6]),
      .qnt_row_wr_spm_req_word_en    (word_en[6][0:0]),
      .qnt_row_wr_spm_req_wdata      (wdata[6][0:0]),
      .qnt_row_wr_spm_req_wmask      (wmask[6][0:0]),
      .qnt_row_wr_spm_req_scale_en   (scale_en[6]),
      .qnt_row_wr_spm_req_scale_addr (spm_waddr_t'(scale_addr[6])),
      .qnt_row_wr_spm_req_scale_wdata(scale_wdata[6]),
      .qnt_col_wr_spm_req_valid      (valid[7]),
      .spm_qnt_col_wr_req_ready      (ready[7]),
      .qnt_col_wr_spm_req            (req[7]),
      .qnt_col_wr_spm_req_word_en    (word_en[7][0:0]),
      .qnt_col_wr_spm_req_wdata      (wdata[7][0:0]),
      .qnt_col_wr_spm_req_wmask      (wmask[7][0:0]),
      .qnt_col_wr_spm_req_scale_en   (scale_en[7]),
      .qnt_col_wr_spm_req_scale_addr (spm_waddr_t'(scale_addr[7])),
      .qnt_col_wr_spm_req_scale_wdata(scale_wdata[7]),
      .vpu_rd_spm_req_valid          (valid[8]),
      .spm_vpu_rd_req_ready          (ready[8]),
      .vpu_rd_spm_req                (req[8]),
      .vpu_rd_spm_req_word_en        (word_en[8][3:0]),
      .spm_vpu_rd_rsp_valid          (rsp_valid[8]),
      .spm_vpu_rd_rsp_rdata          (rsp_rdata[8][3:0]),
      .vpu_wr_spm_req_valid          (valid[9]),
      .spm_vpu_wr_req_ready          (ready[9]),
      .vpu_wr_spm_req                (req[9]),
      .vpu_wr_spm_req_word_en        (word_en[9][3:0]),
      .vpu_wr_spm_req_wdata          (wdata[9][3:0]),
      .vpu_wr_spm_req_wmask          (wmask[9][3:0]),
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


  // Worst case of the wait bound
  // The vector read port asks for banks 0 to 3 just as the pointer leaves it. Each of the nine
  // other ports then asks for one of those banks in the cycle it becomes the top port and finds
  // a bank held by a read-modify-write granted the cycle before, so it keeps the pointer two
  // cycles. The held bank comes from the previous top port when that one writes, otherwise from
  // a one-cycle partial write of a quantizer port on a bank that the next port does not yet
  // request. The last write is the column writer's own, as top port, on a bank the vector read
  // port is waiting for, which holds it a 19th cycle.
  function automatic void worst_plan(input int unsigned port, input logic [1:0] state, input int at,
                                     output bit issue, output int unsigned offset,
                                     output bit partial);
    issue   = 1'b0;
    offset  = 0;
    partial = 1'b0;
    if (state == WORST_SYNC || (state == WORST_RUN && at < 0)) begin
      issue  = (port == WORST_SYNC_WRITER || port == WORST_PORT);
      offset = WORST_SYNC_BANK;
      return;
    end
    if (state != WORST_RUN) return;
    partial = IS_WRITE[port];
    case (at)
      0: begin
        issue  = (port == 6);
        offset = 0;
      end
      1: begin
        issue  = (port == 9 || port == WORST_PORT);
        offset = 0;
      end
      3: begin
        issue  = (port == 0);
        offset = 0;
      end
      5: begin
        issue  = (port == 1);
        offset = 0;
      end
      6: begin
        issue  = (port == 6);
        offset = 2;
      end
      7: begin
        issue  = (port == 2);
        offset = 0;
      end
      8: begin
        issue  = (port == 7);
        offset = OPF;
      end
      9: begin
        issue  = (port == 3 || port == 6);
        offset = (port == 3) ? OPF : 0;
      end
      10: begin
        issue  = (port == 7);
        offset = 1;
      end
      11: begin
        issue  = (port == 4);
        offset = (WIDE == 1) ? 1 : 0;
      end
      13: begin
        issue  = (port == 5);
        offset = 0;
      end
      14: begin
        issue  = (port == 7);
        offset = 2;
      end
      15: begin
        issue  = (port == 6);
        offset = 2;
      end
      17: begin
        issue  = (port == 7);
        offset = 2;
      end
      default: issue = 1'b0;
    endcase
  endfunction

  // Drivers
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

        issue = 1'b0;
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
            if (p == 9 && next_elem < ELEM_WORDS) begin
              issue = 1'b1;
              addr = 16'(next_elem);
              en = 8'hF;
              mask = '1;
            end else if (p == 6 && next_scale < SCALE_WORDS) begin
              // The quantizer write ports reach the scale store through their scale side only
              issue = 1'b1;
              side = 1'b1;
              side_addr = 16'h8000 | 16'(next_scale);
            end
          end

          PHASE_RANDOM, PHASE_HOT: begin
            issue = draw(p, 100) >= idle_percent[p];
            if (draw(p, 100) < scale_percent && (p == 6 || p == 7)) begin
              side = 1'b1;
              side_addr = draw_scale_addr(p, (phase == PHASE_HOT) ? 8 : SCALE_WORDS);
            end else if (draw(p, 100) < scale_percent && p != 6 && p != 7) begin
              addr = draw_scale_addr(p, (phase == PHASE_HOT) ? 8 : SCALE_WORDS);
              en   = 8'h1;
            end else begin
              addr = draw_elem_addr(p, (phase == PHASE_HOT) ? hot_rows : BANK_WORDS);
              en   = MAX_WORDS'(draw(p, 0));
              if (draw(p, 8) != 0) begin
                en |= MAX_WORDS'(1) << draw(p, WORDS[p]);
              end
              // The quantizer write ports may carry a whole scale word beside the element word
              if ((p == 6 || p == 7) && draw(p, 100) < 3 * scale_percent) begin
                side = 1'b1;
                side_addr = draw_scale_addr(p, (phase == PHASE_HOT) ? 8 : SCALE_WORDS);
              end
            end
          end

          PHASE_MERGE: begin
            // Each writer keeps one bank of the pair busy every other cycle,
            // the second one cycle behind the first, so the pair is never
            // free together unless the arbiter holds it for the reader.
            if (p == MERGE_ROW_WR || (p == MERGE_COL_WR && merge_cycle > 0)) begin
              issue = 1'b1;
              addr = 16'((draw(p, 4) * BANKS) + MERGE_BANK + ((p == MERGE_COL_WR) ? 1 : 0));
              en = 8'h1;
              mask[0] = 32'h0000_FF00 | 32'(draw(p, 256));
            end else if (p == MERGE_TOP) begin
              issue = 1'b1;
              addr = 16'(draw(p, 4) * BANKS);
              en = '1;
            end
          end

          PHASE_PRECEDENCE: begin
            // The writer pauses now and then, which moves its grants against the pointer
            if (p == PRECEDENCE_HIGH || (p == PRECEDENCE_LOW && draw(p, 8) != 0)) begin
              issue = 1'b1;
              addr = 16'(draw(p, BANK_WORDS) * BANKS);
              en = '1;
              mask = '1;
            end
          end

          PHASE_WORST: begin
            int unsigned offset;
            bit partial;
            worst_plan(p, worst_state, worst_at + 1, issue, offset, partial);
            addr = 16'(worst_row * BANKS + offset);
            en   = '1;
            for (int i = 0; i < MAX_WORDS; i++) begin
              mask[i] = partial ? ((draw(p, 0) | 32'h1) & 32'h7FFF_FFFF) : '1;
            end
          end

          default: issue = 1'b0;
        endcase

        for (int i = 0; i < MAX_WORDS; i++) begin
          if (i >= WORDS[p]) begin
            en[i] = 1'b0;
          end
        end

        valid[p] <= issue;
        req[p].write <= IS_WRITE[p];
        req[p].addr <= addr;
        word_en[p] <= en;
        wdata[p] <= IS_WRITE[p] ? data : '0;
        wmask[p] <= IS_WRITE[p] ? mask : '0;
        scale_en[p] <= side;
        scale_addr[p] <= side_addr;
        scale_wdata[p] <= draw_word(p);
      end
    end
  end

  always @(posedge clk) begin
    merge_cycle <= (phase == PHASE_MERGE) ? merge_cycle + 1 : 0;
  end

  // Worst-case rounds
  // A grant of the vector read port while the column writer asks for the same bank shows that
  // the pointer is at the vector read port, so it is there again ten cycles later. Every grant
  // of the round is then checked against the arbitration rules, cycle by cycle.
  always @(posedge clk) begin
    logic [PORTS-1:0] granted;
    granted = valid & ready;
    if (phase != PHASE_WORST || !rst_n) begin
      worst_state <= WORST_SYNC;
      worst_at <= 0;
      worst_sync_cycles <= 0;
    end else begin
      case (worst_state)
        WORST_SYNC: begin
          worst_sync_cycles <= worst_sync_cycles + 1;
          if (granted[WORST_PORT] && valid[WORST_SYNC_WRITER] && !ready[WORST_SYNC_WRITER] &&
              (valid & ~(PORTS'(1) << WORST_PORT) & ~(PORTS'(1) << WORST_SYNC_WRITER)) == '0) begin
            worst_state <= WORST_RUN;
            worst_at <= -9;
            worst_wait <= 0;
          end else if (worst_sync_cycles > WORST_SYNC_LIMIT) begin
            fail($sformatf(
                 "worst case round %0d found no pointer position in %0d cycles",
                 worst_round,
                 WORST_SYNC_LIMIT
                 ));
            worst_state <= WORST_DONE;
          end
        end

        WORST_RUN: begin
          worst_at <= worst_at + 1;
          if (worst_at < 0) begin
            if (granted[WORST_PORT]) begin
              fail($sformatf(
                   "worst case round %0d: %s granted at step %0d, before its turn",
                   worst_round,
                   NAMES[WORST_PORT],
                   worst_at
                   ));
              worst_state <= WORST_DONE;
            end
          end else begin
            checks++;
            if (worst_at >= 1 && valid[WORST_PORT] && !granted[WORST_PORT]) begin
              worst_wait <= worst_wait + 1;
            end
            if (granted != worst_expected[worst_at]) begin
              fail($sformatf(
                   "worst case round %0d step %0d (cycle %0d): granted %b, expected %b (ports 9 to 0)",
                   worst_round,
                   worst_at,
                   cycle,
                   granted,
                   worst_expected[worst_at]
                   ));
              worst_state <= WORST_DONE;
            end else if (worst_at == WORST_LAST) begin
              if (worst_wait != WAIT_BOUND) begin
                fail($sformatf(
                     "worst case round %0d: %s waited %0d cycles, expected %0d",
                     worst_round,
                     NAMES[WORST_PORT],
                     worst_wait,
                     WAIT_BOUND
                     ));
              end else begin
                worst_full_waits <= worst_full_waits + 1;
              end
              worst_round <= worst_round + 1;
              worst_row <= (worst_row + 37) % BANK_WORDS;
              worst_sync_cycles <= 0;
              worst_state <= (worst_round + 1 < WORST_ROUNDS) ? WORST_SYNC : WORST_DONE;
            end
          end
        end

        default: worst_state <= WORST_DONE;
      endcase
    end
  end

  assign worst_done = (worst_state == WORST_DONE);

  // Precedence rounds
  // A requests banks 0 up in every cycle and the DMA writer bank 0 in most, both with whole
  // masks, so exactly one of them is granted while both ask. A small model of the arbitration
  // rules for these two ports predicts which. The writer wins when it has waited AGE_LIMIT
  // cycles, or in the second cycle of its own turn, and A wins otherwise. Only a turn grant
  // shows where the pointer is, so the model starts at the first grant of the writer after a
  // shorter wait.
  always @(posedge clk) begin
    logic [PORTS-1:0] granted;
    logic low_expected;
    logic low_valid;
    logic advance;
    granted   = valid & ready;
    low_valid = valid[PRECEDENCE_LOW];
    if (phase != PHASE_PRECEDENCE || !rst_n) begin
      precedence_synced <= 1'b0;
      precedence_wait   <= 0;
    end else begin
      if (valid[PRECEDENCE_LOW]) begin
        precedence_wait <= granted[PRECEDENCE_LOW] ? 0 : precedence_wait + 1;
      end
      if (valid[PRECEDENCE_LOW] && valid[PRECEDENCE_HIGH]) begin
        checks++;
        if (granted[PRECEDENCE_LOW] == granted[PRECEDENCE_HIGH]) begin
          fail($sformatf(
               "precedence cycle %0d: granted %b, expected exactly one of %s and %s",
               cycle,
               granted,
               NAMES[PRECEDENCE_LOW],
               NAMES[PRECEDENCE_HIGH]
               ));
        end
      end
      if (!precedence_synced) begin
        if (granted[PRECEDENCE_LOW] && precedence_wait < AGE_LIMIT) begin
          precedence_synced <= 1'b1;
          model_pointer <= PRECEDENCE_LOW + 1;
          model_promoted <= 1'b0;
          model_age <= 0;
        end
      end else begin
        if (!low_valid || model_pointer == PRECEDENCE_HIGH) begin
          low_expected = 1'b0;
        end else if (model_pointer == PRECEDENCE_LOW && model_promoted) begin
          low_expected = 1'b1;
        end else begin
          low_expected = (model_age == AGE_LIMIT);
        end
        if (granted[PRECEDENCE_LOW] != low_expected) begin
          fail($sformatf(
               "precedence cycle %0d: %s granted %0b, expected %0b (pointer %0d)",
               cycle,
               NAMES[PRECEDENCE_LOW],
               granted[PRECEDENCE_LOW],
               low_expected,
               model_pointer
               ));
        end
        if (low_expected && model_pointer == PRECEDENCE_LOW) begin
          precedence_turn_grants++;
        end else if (low_expected) begin
          precedence_age_grants++;
        end
        advance = (model_pointer != PRECEDENCE_LOW) || !low_valid || low_expected;
        model_pointer  <= advance ? (model_pointer + 1) % PORTS : model_pointer;
        model_promoted <= !advance;
        if (!low_valid || low_expected) begin
          model_age <= 0;
        end else if (model_age < AGE_LIMIT) begin
          model_age <= model_age + 1;
        end
      end
    end
  end

  // Fill pointers
  always @(posedge clk) begin
    if (phase == PHASE_FILL && rst_n) begin
      if (valid[9] && ready[9]) begin
        fill_elem <= fill_elem + 4;
      end
      if (valid[6] && ready[6]) begin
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

  function automatic int unsigned word_index(int unsigned port, int unsigned i);
    return req[port].addr[15] ? scale_index(req[port].addr) :
        elem_index(req[port].addr, i, WORDS[port]);
  endfunction

  function automatic bit word_used(int unsigned port, int unsigned i);
    if (req[port].addr[15] && i != 0) return 1'b0;
    if (!word_en[port][i]) return 1'b0;
    return !IS_WRITE[port] || (wmask[port][i] != '0);
  endfunction

  task automatic forget_recent();
    foreach (recent[k]) begin
      if (recent[k].scale) begin
        scale_known[recent[k].index] &= ~recent[k].mask;
      end else begin
        elem_known[recent[k].index] &= ~recent[k].mask;
      end
    end
    recent.delete();
  endtask

  // Grants, model updates and response checks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // Writes still in the pipeline may or may not land
      forget_recent();
      for (int p = 0; p < PORTS; p++) begin
        expected[p].delete();
        wait_count[p] = 0;
      end
    end else begin
      expect_t entry;
      logic [PORTS-1:0] granted;
      logic [MAX_WORDS-1:0][255:0] old_words[PORTS];

      cycle++;
      granted = valid & ready;

      // Reads see the memory before this cycle's writes
      for (int p = 0; p < PORTS; p++) begin
        if (granted[p] && !IS_WRITE[p]) begin
          for (int i = 0; i < MAX_WORDS; i++) begin
            old_words[p][i] = '0;
            if (word_used(p, i)) begin
              old_words[p][i] = model_word(req[p].addr[15], word_index(p, i));
            end
          end
        end
      end

      // Writes
      while (recent.size() > 0 && recent[0].cycle + LATENCY < cycle) begin
        void'(recent.pop_front());
      end
      for (int p = 0; p < PORTS; p++) begin
        if (granted[p] && IS_WRITE[p]) begin
          for (int i = 0; i < WORDS[p]; i++) begin
            if (word_used(p, i)) begin
              int unsigned index;
              bit scale;
              logic [255:0] word;
              index = word_index(p, i);
              scale = req[p].addr[15];
              word  = model_word(scale, index);
              for (int b = 0; b < 32; b++) begin
                if (wmask[p][i][b]) begin
                  word[8*b+:8] = wdata[p][i][8*b+:8];
                end
              end
              if (scale) begin
                scale_mem[index] = word;
                scale_known[index] |= wmask[p][i];
              end else begin
                elem_mem[index] = word;
                elem_known[index] |= wmask[p][i];
              end
              recent.push_back('{cycle, scale, index, wmask[p][i]});
              if (phase == PHASE_MERGE && wmask[p][i] != '1) begin
                merge_partials++;
              end
            end
          end
          if (scale_en[p]) begin
            int unsigned index;
            index = scale_index(scale_addr[p]);
            scale_mem[index] = scale_wdata[p];
            scale_known[index] = '1;
            recent.push_back('{cycle, 1'b1, index, '1});
            scale_side_writes++;
          end
        end
      end

      // Expected read data
      // A write to the same word in the same cycle would leave either value
      // acceptable, although the arbiter never grants both on one bank.
      for (int p = 0; p < PORTS; p++) begin
        if (granted[p] && !IS_WRITE[p]) begin
          entry.due = cycle + LATENCY;
          entry.addr = req[p].addr;
          entry.word_en = '0;
          for (int i = 0; i < MAX_WORDS; i++) begin
            entry.old_data[i] = old_words[p][i];
            entry.new_data[i] = '0;
            entry.known[i] = '0;
            if (word_used(p, i)) begin
              entry.word_en[i] = 1'b1;
              entry.new_data[i] = model_word(req[p].addr[15], word_index(p, i));
              entry.known[i] = model_known(req[p].addr[15], word_index(p, i));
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
            if (expected[p].size() == 0) begin
              fail($sformatf("%s response without a read", NAMES[p]));
            end else begin
              entry = expected[p].pop_front();
              if (entry.due != cycle) begin
                fail($sformatf("%s response at cycle %0d, due at %0d", NAMES[p], cycle, entry.due));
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
                         "%s address %h word %0d read %h, expected %h (known bytes %h)",
                         NAMES[p],
                         entry.addr,
                         i,
                         rsp_rdata[p][i],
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
          end else if (expected[p].size() != 0 && expected[p][0].due <= cycle) begin
            fail($sformatf("%s response missing at cycle %0d", NAMES[p], cycle));
            void'(expected[p].pop_front());
          end
        end
      end

      // Waiting time
      for (int p = 0; p < PORTS; p++) begin
        if (granted[p]) begin
          grants[p]++;
          if (wait_count[p] > wait_max[p]) begin
            wait_max[p] = wait_count[p];
          end
          if (wait_count[p] > WAIT_BOUND) begin
            fail($sformatf("%s waited %0d cycles", NAMES[p], wait_count[p]));
          end
          checks++;
          if (phase == PHASE_MERGE && p == MERGE_TOP) begin
            merge_top_grants++;
            if (wait_count[p] > merge_top_wait_max) begin
              merge_top_wait_max = wait_count[p];
            end
          end
          wait_count[p] = 0;
        end else if (valid[p]) begin
          wait_count[p]++;
          if (wait_count[p] == WAIT_BOUND + 1) begin
            fail($sformatf("%s still waiting after %0d cycles", NAMES[p], WAIT_BOUND));
          end
        end
      end
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    cycle = 0;
    checks = 0;
    errors = 0;
    merge_top_grants = 0;
    merge_top_wait_max = 0;
    merge_partials = 0;
    free_order = 0;
    fill_elem = 0;
    fill_scale = 0;
    scale_percent = 10;
    hot_rows = 2;
    worst_round = 0;
    worst_row = seed % BANK_WORDS;
    worst_full_waits = 0;
    precedence_turn_grants = 0;
    precedence_age_grants = 0;
    for (int n = 0; n <= WORST_LAST; n++) begin
      worst_expected[n] = '0;
    end
    worst_expected[0]  = PORTS'(1) << 6 | PORTS'(1) << WORST_PORT;
    worst_expected[2]  = PORTS'(1) << 9;
    worst_expected[4]  = PORTS'(1) << 0;
    worst_expected[6]  = PORTS'(1) << 1 | PORTS'(1) << 6;
    worst_expected[8]  = PORTS'(1) << 2 | PORTS'(1) << 7;
    worst_expected[9]  = PORTS'(1) << 6;
    worst_expected[10] = PORTS'(1) << 3 | PORTS'(1) << 7;
    worst_expected[12] = PORTS'(1) << 4;
    worst_expected[14] = PORTS'(1) << 5 | PORTS'(1) << 7;
    worst_expected[16] = PORTS'(1) << 6;
    worst_expected[18] = PORTS'(1) << 7;
    worst_expected[20] = PORTS'(1) << WORST_PORT;
    for (int p = 0; p <= PORTS; p++) begin
      rng[p] = seed * 32'h9E37_79B9 + (p + 1) * 32'h85EB_CA6B + (LARGE ? 32'h1234_5678 : 0);
      if (rng[p] == 0) rng[p] = 1;
    end
    for (int p = 0; p < PORTS; p++) begin
      wait_count[p] = 0;
      wait_max[p] = 0;
      grants[p] = 0;
      idle_percent[p] = 50;
    end
    for (int w = 0; w < ELEM_WORDS; w++) begin
      elem_known[w] = '0;
    end
    for (int w = 0; w < SCALE_WORDS; w++) begin
      scale_known[w] = '0;
    end
  end

  // Checks after the ready-low cycles around reset
  always @(posedge clk) begin
    if (release_next || !rst_n) begin
      if (ready != '0) begin
        fail("ready asserted in reset or in the cycle it is released");
      end
      checks++;
    end
  end

  task automatic report();
    $display("tb_spm %s: waits (max cycles, grants) per port:", LARGE ? "large" : "small");
    for (int p = 0; p < PORTS; p++) begin
      $display("  %s: max wait %0d cycles, %0d grants", NAMES[p], wait_max[p], grants[p]);
    end
    $display("tb_spm %s: merge test top grants %0d, top max wait %0d, partial writes %0d",
             LARGE ? "large" : "small", merge_top_grants, merge_top_wait_max, merge_partials);
    $display("tb_spm %s: %0d scale words written beside element words", LARGE ? "large" : "small",
             scale_side_writes);
    if (scale_side_writes == 0) begin
      fail("no scale word was written beside an element word");
    end
    if (merge_partials == 0) begin
      fail("merge test issued no partial writes");
    end
    if (merge_top_grants == 0) begin
      fail("merge test reader was never granted");
    end
    $display("tb_spm %s: worst case reached a wait of %0d cycles in %0d of %0d rounds",
             LARGE ? "large" : "small", WAIT_BOUND, worst_full_waits, WORST_ROUNDS);
    if (worst_full_waits != WORST_ROUNDS) begin
      fail($sformatf(
           "worst case reached the full wait in %0d of %0d rounds", worst_full_waits, WORST_ROUNDS
           ));
    end
    $display("tb_spm %s: precedence phase granted %s %0d times on its turn and %0d times aged",
             LARGE ? "large" : "small", NAMES[PRECEDENCE_LOW], precedence_turn_grants,
             precedence_age_grants);
    if (precedence_turn_grants < PRECEDENCE_MIN_GRANTS ||
        precedence_age_grants < PRECEDENCE_MIN_GRANTS) begin
      fail($sformatf(
           "precedence phase checked %0d turn and %0d aged grants, expected %0d of each",
           precedence_turn_grants,
           precedence_age_grants,
           PRECEDENCE_MIN_GRANTS
           ));
    end
    if (free_order != 0) begin
      $display("tb_spm %s: %0d reads met a write in the same cycle", LARGE ? "large" : "small",
               free_order);
    end
  endtask

  function automatic bit drained();
    for (int p = 0; p < PORTS; p++) begin
      if (expected[p].size() != 0) return 1'b0;
    end
    return !busy;
  endfunction

endmodule
