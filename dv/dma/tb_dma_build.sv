// DMA bench for one build: DRAM and scratchpad models, job and command drivers, reference model
module tb_dma_build #(
    parameter czn_pkg::czn_build_e BUILD = czn_pkg::CZN_BUILD_SMALL
) (
    input  logic        clk,
    input  int unsigned seed,
    input  logic        start,
    output logic        finished,
    output int unsigned checks,
    output int unsigned errors
);
  timeunit 1ns; timeprecision 1ps;

  import czn_pkg::*;

  localparam bit LARGE = (BUILD == CZN_BUILD_LARGE);
  localparam int unsigned DATA_W = build_axi_data_w(BUILD);
  localparam int unsigned BYTES = DATA_W / 8;
  localparam int unsigned WORDS = build_wide_port_words(BUILD);
  localparam string NAME = LARGE ? "large" : "small";

  // Memory map used by the tests
  localparam longint unsigned DRAM_JOB_BASE = 64'h10_0000_0000 >> 4;
  localparam longint unsigned DRAM_SLOT = 64'h10_0000;
  localparam longint unsigned DRAM_CMD_BASE = 64'h8000_0000;
  localparam longint unsigned DRAM_CQ_BASE = 64'h8010_0000;
  localparam int unsigned SPM_SLOT = 32'h1_0000;
  localparam int unsigned SPM_SLOT_ROOM = 32'hC000;
  localparam int unsigned SPM_SCALE_BYTES = LARGE ? 32768 : 8192;
  localparam int unsigned SPM_BYTE_MASK = 32'h1F_FFFF;

  // Packing modes and bit offsets of the packing test
  typedef struct {
    pack_e      pack;
    logic [2:0] offset;
  } pack_case_t;
  pack_case_t ref_offsets[6];
  initial begin
    ref_offsets[0] = '{PACK_FP6, 3'd0};
    ref_offsets[1] = '{PACK_FP6, 3'd2};
    ref_offsets[2] = '{PACK_FP6, 3'd4};
    ref_offsets[3] = '{PACK_FP6, 3'd6};
    ref_offsets[4] = '{PACK_FP4, 3'd0};
    ref_offsets[5] = '{PACK_FP4, 3'd4};
  end

  // Bench settings
  int unsigned rounds;
  int unsigned spm_grant_pct;
  bit cmd_traffic_on;
  logic [63:0] random_state;
  logic rst_n;

  // DUT ports
  logic [AXI_ID_W-1:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [AXI_LEN_W-1:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic [3:0] m_axi_awqos;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [DATA_W-1:0] m_axi_wdata;
  logic [DATA_W/8-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [AXI_ID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [AXI_ID_W-1:0] m_axi_arid;
  logic [AXI_ADDR_W-1:0] m_axi_araddr;
  logic [AXI_LEN_W-1:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arlock;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic [3:0] m_axi_arqos;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [AXI_ID_W-1:0] m_axi_rid;
  logic [DATA_W-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic cmd_dma_rd_req_valid;
  logic cmd_dma_rd_req_ready;
  cmd_rd_req_t cmd_dma_rd_req;
  logic dma_cmd_rd_rsp_valid;
  logic cmd_dma_rd_rsp_ready;
  cmd_rd_rsp_t dma_cmd_rd_rsp;
  logic cmd_dma_wr_req_valid;
  logic cmd_dma_wr_req_ready;
  cmd_wr_req_t cmd_dma_wr_req;
  logic dma_cmd_wr_rsp_valid;
  logic cmd_dma_wr_rsp_ready;
  cmd_wr_rsp_t dma_cmd_wr_rsp;
  logic cmd_load_job_valid;
  logic load_cmd_job_ready;
  job_t cmd_load_job;
  logic load_cmd_done_valid;
  logic cmd_load_done_ready;
  job_done_t load_cmd_done;
  logic cmd_store_job_valid;
  logic store_cmd_job_ready;
  job_t cmd_store_job;
  logic store_cmd_done_valid;
  logic cmd_store_done_ready;
  job_done_t store_cmd_done;
  logic dma_wr_spm_req_valid;
  logic spm_dma_wr_req_ready;
  logic spm_dma_wr_grant;
  spm_cmd_t dma_wr_spm_req;
  logic [WORDS-1:0] dma_wr_spm_req_word_en;
  spm_word_t [WORDS-1:0] dma_wr_spm_req_wdata;
  spm_mask_t [WORDS-1:0] dma_wr_spm_req_wmask;
  logic dma_rd_spm_req_valid;
  logic spm_dma_rd_req_ready;
  spm_cmd_t dma_rd_spm_req;
  logic [WORDS-1:0] dma_rd_spm_req_word_en;
  logic spm_dma_rd_rsp_valid;
  spm_word_t [WORDS-1:0] spm_dma_rd_rsp_rdata;
  logic [1:0] dma_busy;
  logic dma_pwr_outstanding;

  // Request channels as the DRAM model sees them, behind the stall shaper
  logic dram_awvalid;
  logic dram_awready;
  logic dram_wvalid;
  logic dram_wready;
  logic dram_arvalid;
  logic dram_arready;

  czn_dma #(
      .BUILD(BUILD)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .m_axi_awid            (m_axi_awid),
      .m_axi_awaddr          (m_axi_awaddr),
      .m_axi_awlen           (m_axi_awlen),
      .m_axi_awsize          (m_axi_awsize),
      .m_axi_awburst         (m_axi_awburst),
      .m_axi_awlock          (m_axi_awlock),
      .m_axi_awcache         (m_axi_awcache),
      .m_axi_awprot          (m_axi_awprot),
      .m_axi_awqos           (m_axi_awqos),
      .m_axi_awvalid         (m_axi_awvalid),
      .m_axi_awready         (m_axi_awready),
      .m_axi_wdata           (m_axi_wdata),
      .m_axi_wstrb           (m_axi_wstrb),
      .m_axi_wlast           (m_axi_wlast),
      .m_axi_wvalid          (m_axi_wvalid),
      .m_axi_wready          (m_axi_wready),
      .m_axi_bid             (m_axi_bid),
      .m_axi_bresp           (m_axi_bresp),
      .m_axi_bvalid          (m_axi_bvalid),
      .m_axi_bready          (m_axi_bready),
      .m_axi_arid            (m_axi_arid),
      .m_axi_araddr          (m_axi_araddr),
      .m_axi_arlen           (m_axi_arlen),
      .m_axi_arsize          (m_axi_arsize),
      .m_axi_arburst         (m_axi_arburst),
      .m_axi_arlock          (m_axi_arlock),
      .m_axi_arcache         (m_axi_arcache),
      .m_axi_arprot          (m_axi_arprot),
      .m_axi_arqos           (m_axi_arqos),
      .m_axi_arvalid         (m_axi_arvalid),
      .m_axi_arready         (m_axi_arready),
      .m_axi_rid             (m_axi_rid),
      .m_axi_rdata           (m_axi_rdata),
      .m_axi_rresp           (m_axi_rresp),
      .m_axi_rlast           (m_axi_rlast),
      .m_axi_rvalid          (m_axi_rvalid),
      .m_axi_rready          (m_axi_rready),
      .cmd_dma_rd_req_valid  (cmd_dma_rd_req_valid),
      .cmd_dma_rd_req_ready  (cmd_dma_rd_req_ready),
      .cmd_dma_rd_req        (cmd_dma_rd_req),
      .dma_cmd_rd_rsp_valid  (dma_cmd_rd_rsp_valid),
      .cmd_dma_rd_rsp_ready  (cmd_dma_rd_rsp_ready),
      .dma_cmd_rd_rsp        (dma_cmd_rd_rsp),
      .cmd_dma_wr_req_valid  (cmd_dma_wr_req_valid),
      .cmd_dma_wr_req_ready  (cmd_dma_wr_req_ready),
      .cmd_dma_wr_req        (cmd_dma_wr_req),
      .dma_cmd_wr_rsp_valid  (dma_cmd_wr_rsp_valid),
      .cmd_dma_wr_rsp_ready  (cmd_dma_wr_rsp_ready),
      .dma_cmd_wr_rsp        (dma_cmd_wr_rsp),
      .cmd_load_job_valid    (cmd_load_job_valid),
      .load_cmd_job_ready    (load_cmd_job_ready),
      .cmd_load_job          (cmd_load_job),
      .load_cmd_done_valid   (load_cmd_done_valid),
      .cmd_load_done_ready   (cmd_load_done_ready),
      .load_cmd_done         (load_cmd_done),
      .cmd_store_job_valid   (cmd_store_job_valid),
      .store_cmd_job_ready   (store_cmd_job_ready),
      .cmd_store_job         (cmd_store_job),
      .store_cmd_done_valid  (store_cmd_done_valid),
      .cmd_store_done_ready  (cmd_store_done_ready),
      .store_cmd_done        (store_cmd_done),
      .dma_wr_spm_req_valid  (dma_wr_spm_req_valid),
      .spm_dma_wr_req_ready  (spm_dma_wr_req_ready),
      .spm_dma_wr_grant      (spm_dma_wr_grant),
      .dma_wr_spm_req        (dma_wr_spm_req),
      .dma_wr_spm_req_word_en(dma_wr_spm_req_word_en),
      .dma_wr_spm_req_wdata  (dma_wr_spm_req_wdata),
      .dma_wr_spm_req_wmask  (dma_wr_spm_req_wmask),
      .dma_rd_spm_req_valid  (dma_rd_spm_req_valid),
      .spm_dma_rd_req_ready  (spm_dma_rd_req_ready),
      .dma_rd_spm_req        (dma_rd_spm_req),
      .dma_rd_spm_req_word_en(dma_rd_spm_req_word_en),
      .spm_dma_rd_rsp_valid  (spm_dma_rd_rsp_valid),
      .spm_dma_rd_rsp_rdata  (spm_dma_rd_rsp_rdata),
      .dma_busy              (dma_busy),
      .dma_pwr_outstanding   (dma_pwr_outstanding)
  );

  czn_tb_axi_dram #(
      .DATA_W         (DATA_W),
      .MAX_OUTSTANDING(64),
      .DEFAULT_LATENCY(80)
  ) u_dram (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awid   (m_axi_awid),
      .s_axi_awaddr (m_axi_awaddr),
      .s_axi_awlen  (m_axi_awlen),
      .s_axi_awsize (m_axi_awsize),
      .s_axi_awburst(m_axi_awburst),
      .s_axi_awlock (m_axi_awlock),
      .s_axi_awcache(m_axi_awcache),
      .s_axi_awprot (m_axi_awprot),
      .s_axi_awqos  (m_axi_awqos),
      .s_axi_awvalid(dram_awvalid),
      .s_axi_awready(dram_awready),
      .s_axi_wdata  (m_axi_wdata),
      .s_axi_wstrb  (m_axi_wstrb),
      .s_axi_wlast  (m_axi_wlast),
      .s_axi_wvalid (dram_wvalid),
      .s_axi_wready (dram_wready),
      .s_axi_bid    (m_axi_bid),
      .s_axi_bresp  (m_axi_bresp),
      .s_axi_bvalid (m_axi_bvalid),
      .s_axi_bready (m_axi_bready),
      .s_axi_arid   (m_axi_arid),
      .s_axi_araddr (m_axi_araddr),
      .s_axi_arlen  (m_axi_arlen),
      .s_axi_arsize (m_axi_arsize),
      .s_axi_arburst(m_axi_arburst),
      .s_axi_arlock (m_axi_arlock),
      .s_axi_arcache(m_axi_arcache),
      .s_axi_arprot (m_axi_arprot),
      .s_axi_arqos  (m_axi_arqos),
      .s_axi_arvalid(dram_arvalid),
      .s_axi_arready(dram_arready),
      .s_axi_rid    (m_axi_rid),
      .s_axi_rdata  (m_axi_rdata),
      .s_axi_rresp  (m_axi_rresp),
      .s_axi_rlast  (m_axi_rlast),
      .s_axi_rvalid (m_axi_rvalid),
      .s_axi_rready (m_axi_rready)
  );

  czn_tb_axi_chk #(
      .DATA_W(DATA_W)
  ) u_axi_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awlock (m_axi_awlock),
      .awcache(m_axi_awcache),
      .awprot (m_axi_awprot),
      .awqos  (m_axi_awqos),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arlock (m_axi_arlock),
      .arcache(m_axi_arcache),
      .arprot (m_axi_arprot),
      .arqos  (m_axi_arqos),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready)
  );

  // Random numbers, one stream per build
  function automatic int unsigned rnd();
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 7);
    random_state = random_state ^ (random_state << 17);
    return random_state[31:0];
  endfunction

  function automatic int unsigned rnd_range(int unsigned lo, int unsigned hi);
    return lo + (rnd() % (hi - lo + 1));
  endfunction

  function automatic bit chance(int unsigned pct);
    return (rnd() % 100) < pct;
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("tb_dma %s: %s", NAME, message);
  endfunction

  // Stall shaper: while stall_on is set, AW, W and AR each stall in runs of one to eight
  // cycles, about 30% of the time. A stalled channel hides valid from the DRAM model and
  // ready from the DUT, so the DUT side stays a legal AXI handshake. The shaper and the
  // latency changes below draw from their own stream, so they leave the tests' draws alone.
  localparam int unsigned STALL_START_PCT = 9;
  localparam int unsigned STALL_RUN_MAX = 8;
  localparam int unsigned CHURN_LATENCY_MAX = 128;

  bit stall_on;
  logic [63:0] stall_state;
  int unsigned aw_stall_left;
  int unsigned w_stall_left;
  int unsigned ar_stall_left;
  logic aw_stall_q;
  logic w_stall_q;
  logic ar_stall_q;
  longint unsigned stall_cycles;
  longint unsigned stalled_cycles;

  function automatic int unsigned stall_rnd();
    stall_state = stall_state ^ (stall_state << 13);
    stall_state = stall_state ^ (stall_state >> 7);
    stall_state = stall_state ^ (stall_state << 17);
    return stall_state[31:0];
  endfunction

  function automatic bit next_stall(ref int unsigned left);
    if (left == 0 && (stall_rnd() % 100) < STALL_START_PCT) left = 1 + stall_rnd() % STALL_RUN_MAX;
    if (left == 0) return 1'b0;
    left--;
    return 1'b1;
  endfunction

  assign dram_awvalid  = m_axi_awvalid && !aw_stall_q;
  assign m_axi_awready = dram_awready && !aw_stall_q;
  assign dram_wvalid   = m_axi_wvalid && !w_stall_q;
  assign m_axi_wready  = dram_wready && !w_stall_q;
  assign dram_arvalid  = m_axi_arvalid && !ar_stall_q;
  assign m_axi_arready = dram_arready && !ar_stall_q;

  // Every cycle a new read and write latency of 1 to 128 cycles, which the DRAM model's
  // reorder jitter spreads to about 200
  always @(posedge clk) begin
    if (!stall_on) begin
      aw_stall_left = 0;
      w_stall_left  = 0;
      ar_stall_left = 0;
      aw_stall_q <= 1'b0;
      w_stall_q  <= 1'b0;
      ar_stall_q <= 1'b0;
    end else begin
      bit aw_stall;
      bit w_stall;
      bit ar_stall;
      aw_stall = next_stall(aw_stall_left);
      w_stall  = next_stall(w_stall_left);
      ar_stall = next_stall(ar_stall_left);
      aw_stall_q <= aw_stall;
      w_stall_q  <= w_stall;
      ar_stall_q <= ar_stall;
      stall_cycles += 3;
      stalled_cycles += aw_stall + w_stall + ar_stall;
      u_dram.set_latency(1 + stall_rnd() % CHURN_LATENCY_MAX, 1 + stall_rnd() % CHURN_LATENCY_MAX);
    end
  end

  // Scratchpad model: element and scale bytes by local byte address
  // Each port has a two-entry request queue with a registered ready. The head is granted
  // at random from the cycle after its push, a write is performed at its grant, the grant
  // pulse follows one cycle later and read data four cycles after the grant.
  typedef struct {
    spm_cmd_t              cmd;
    logic [WORDS-1:0]      word_en;
    spm_word_t [WORDS-1:0] wdata;
    spm_mask_t [WORDS-1:0] wmask;
  } spm_request_t;

  localparam int unsigned SPM_QUEUE_DEPTH = 2;

  // Reads of the source area of the failed store test
  int unsigned watch_spm_lo;
  int unsigned watch_spm_hi;
  int unsigned watch_spm_reads;

  logic [7:0] spm_mem[int unsigned];
  spm_request_t wr_queue[$];
  spm_request_t rd_queue[$];
  logic wr_ready_q;
  logic rd_ready_q;
  logic wr_grant_q;
  logic rd_pipe_valid_q[SPM_RD_LATENCY];
  spm_word_t [WORDS-1:0] rd_pipe_data_q[SPM_RD_LATENCY];
  int unsigned spm_wr_grants;
  int unsigned spm_rd_grants;
  int unsigned spm_wr_pushes;
  int unsigned spm_rd_pushes;

  function automatic logic [7:0] spm_byte(int unsigned addr);
    addr = addr & SPM_BYTE_MASK;
    return spm_mem.exists(addr) ? spm_mem[addr] : 8'h00;
  endfunction

  function automatic void spm_write(spm_request_t request);
    if (!request.cmd.write) fail("write port request without write");
    if (request.cmd.addr[SPM_WADDR_W-1] && request.word_en != WORDS'(1)) begin
      fail($sformatf("scale write with word_en %b", request.word_en));
    end
    if (!request.cmd.addr[SPM_WADDR_W-1] && LARGE && request.cmd.addr[0]) begin
      fail("element write not aligned to the port width");
    end
    for (int word = 0; word < WORDS; word++) begin
      if (!request.word_en[word]) continue;
      for (int lane = 0; lane < SPM_WORD_BYTES; lane++) begin
        if (request.wmask[word][lane]) begin
          spm_mem[(int'(request.cmd.addr + spm_waddr_t'(word)) * SPM_WORD_BYTES + lane) &
                  SPM_BYTE_MASK] = request.wdata[word][lane*8+:8];
        end
      end
    end
  endfunction

  function automatic spm_word_t [WORDS-1:0] spm_read(spm_request_t request);
    spm_word_t [WORDS-1:0] data;
    if (request.cmd.write) fail("read port request with write");
    if (request.cmd.addr[SPM_WADDR_W-1] && request.word_en != WORDS'(1)) begin
      fail($sformatf("scale read with word_en %b", request.word_en));
    end
    if (!request.cmd.addr[SPM_WADDR_W-1] && LARGE && request.cmd.addr[0]) begin
      fail("element read not aligned to the port width");
    end
    for (int word = 0; word < WORDS; word++) begin
      for (int lane = 0; lane < SPM_WORD_BYTES; lane++) begin
        data[word][lane*8+:8] = request.word_en[word] ? spm_byte(
            (int'(request.cmd.addr + spm_waddr_t'(word)) * SPM_WORD_BYTES) + lane) : 8'hxx;
      end
    end
    if (int'(request.cmd.addr) * SPM_WORD_BYTES >= watch_spm_lo &&
        int'(request.cmd.addr) * SPM_WORD_BYTES < watch_spm_hi) begin
      watch_spm_reads++;
    end
    return data;
  endfunction

  assign spm_dma_wr_req_ready = wr_ready_q;
  assign spm_dma_rd_req_ready = rd_ready_q;
  assign spm_dma_wr_grant = wr_grant_q;
  assign spm_dma_rd_rsp_valid = rd_pipe_valid_q[SPM_RD_LATENCY-1];
  assign spm_dma_rd_rsp_rdata = rd_pipe_data_q[SPM_RD_LATENCY-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_queue.delete();
      rd_queue.delete();
      wr_ready_q <= 1'b0;
      rd_ready_q <= 1'b0;
      wr_grant_q <= 1'b0;
      for (int stage = 0; stage < SPM_RD_LATENCY; stage++) rd_pipe_valid_q[stage] <= 1'b0;
    end else begin
      spm_word_t [WORDS-1:0] data;
      bit wr_grant;
      bit rd_grant;

      // Grants of queue heads, never in their push cycle
      wr_grant = (wr_queue.size() > 0) && chance(spm_grant_pct);
      rd_grant = (rd_queue.size() > 0) && chance(spm_grant_pct);
      if (wr_grant) begin
        spm_wr_grants++;
        spm_write(wr_queue.pop_front());
      end
      data = 'x;
      if (rd_grant) begin
        spm_rd_grants++;
        data = spm_read(rd_queue.pop_front());
      end
      wr_grant_q <= wr_grant;

      // Pushes
      if (dma_wr_spm_req_valid && wr_ready_q) begin
        spm_wr_pushes++;
        if (wr_queue.size() >= SPM_QUEUE_DEPTH) fail("write pushed into a full queue");
        wr_queue.push_back('{dma_wr_spm_req, dma_wr_spm_req_word_en, dma_wr_spm_req_wdata,
                             dma_wr_spm_req_wmask});
      end
      if (dma_rd_spm_req_valid && rd_ready_q) begin
        spm_rd_pushes++;
        if (rd_queue.size() >= SPM_QUEUE_DEPTH) fail("read pushed into a full queue");
        rd_queue.push_back('{dma_rd_spm_req, dma_rd_spm_req_word_en, '0, '0});
      end
      wr_ready_q <= (wr_queue.size() < SPM_QUEUE_DEPTH);
      rd_ready_q <= (rd_queue.size() < SPM_QUEUE_DEPTH);

      rd_pipe_valid_q[0] <= rd_grant;
      rd_pipe_data_q[0]  <= data;
      for (int stage = 1; stage < SPM_RD_LATENCY; stage++) begin
        rd_pipe_valid_q[stage] <= rd_pipe_valid_q[stage-1];
        rd_pipe_data_q[stage]  <= rd_pipe_data_q[stage-1];
      end
    end
  end

  // Nothing accepted or offered in reset and in the cycle it is released
  logic rst_n_q;
  always @(posedge clk) rst_n_q <= rst_n;
  always @(posedge clk) begin
    if (!rst_n || !rst_n_q) begin
      if (load_cmd_job_ready || store_cmd_job_ready || cmd_dma_rd_req_ready ||
          cmd_dma_wr_req_ready || load_cmd_done_valid || store_cmd_done_valid ||
          dma_cmd_rd_rsp_valid || dma_cmd_wr_rsp_valid || dma_wr_spm_req_valid ||
          dma_rd_spm_req_valid) begin
        fail($sformatf(
             "a ready or valid output is high in reset: %b",
             {
               load_cmd_job_ready,
               store_cmd_job_ready,
               cmd_dma_rd_req_ready,
               cmd_dma_wr_req_ready,
               load_cmd_done_valid,
               store_cmd_done_valid,
               dma_cmd_rd_rsp_valid,
               dma_cmd_wr_rsp_valid,
               dma_wr_spm_req_valid,
               dma_rd_spm_req_valid
             }
             ));
      end else begin
        checks++;
      end
    end
  end

  // Job drivers and done monitors
  job_t load_queue[$];
  job_t store_queue[$];
  job_done_t load_dones[$];
  job_done_t store_dones[$];
  int unsigned done_ready_pct;

  always @(posedge clk) begin
    bit fire;
    fire = cmd_load_job_valid && load_cmd_job_ready;
    if (fire) void'(load_queue.pop_front());
    cmd_load_job_valid <= (load_queue.size() > 0);
    if (load_queue.size() > 0) cmd_load_job <= load_queue[0];
    fire = cmd_store_job_valid && store_cmd_job_ready;
    if (fire) void'(store_queue.pop_front());
    cmd_store_job_valid <= (store_queue.size() > 0);
    if (store_queue.size() > 0) cmd_store_job <= store_queue[0];
    if (rst_n && load_cmd_done_valid && cmd_load_done_ready) load_dones.push_back(load_cmd_done);
    if (rst_n && store_cmd_done_valid && cmd_store_done_ready) begin
      store_dones.push_back(store_cmd_done);
    end
    cmd_load_done_ready  <= chance(done_ready_pct);
    cmd_store_done_ready <= chance(done_ready_pct);
  end

  // Command traffic: descriptor reads and completion writes
  typedef struct {
    logic [RING_W-1:0]     ring;
    logic                  slot;
    logic [AXI_ADDR_W-1:0] addr;
  } fetch_expect_t;

  typedef struct {
    logic [RING_W-1:0]     ring;
    logic [AXI_ADDR_W-1:0] addr;
    cq_record_t            record;
  } record_expect_t;  // One faulty descriptor and one faulty record area while the error test runs
  bit cmd_faults_on;
  localparam longint unsigned DRAM_CMD_FAULT = DRAM_CMD_BASE + 64 * 7;
  localparam longint unsigned DRAM_CQ_FAULT_LO = DRAM_CQ_BASE + 8 * 4096;
  localparam longint unsigned DRAM_CQ_FAULT_HI = DRAM_CQ_BASE + 8 * 4096 + 8 * 4095;

  function automatic axi_resp_e cmd_fault_resp(longint unsigned addr, bit is_write);
    if (!cmd_faults_on) return AXI_RESP_OKAY;
    if (!is_write && addr >= DRAM_CMD_FAULT && addr < DRAM_CMD_FAULT + 64) return AXI_RESP_DECERR;
    if (is_write && addr >= DRAM_CQ_FAULT_LO && addr <= DRAM_CQ_FAULT_HI) return AXI_RESP_SLVERR;
    return AXI_RESP_OKAY;
  endfunction

  fetch_expect_t fetch_expect[$];
  record_expect_t record_expect[$];
  record_expect_t record_written[$];
  int unsigned record_count;
  int unsigned cmd_fetches;
  int unsigned cmd_errors;
  int unsigned job_errors;
  int unsigned cmd_records;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_dma_rd_req_valid <= 1'b0;
      cmd_dma_wr_req_valid <= 1'b0;
      fetch_expect.delete();
      record_expect.delete();
    end else begin
      if (cmd_dma_rd_req_valid && cmd_dma_rd_req_ready) begin
        fetch_expect_t entry;
        entry.ring = cmd_dma_rd_req.ring;
        entry.slot = cmd_dma_rd_req.slot;
        entry.addr = cmd_dma_rd_req.addr;
        fetch_expect.push_back(entry);
        cmd_dma_rd_req_valid <= 1'b0;
      end
      if (cmd_dma_wr_req_valid && cmd_dma_wr_req_ready) begin
        record_expect_t entry;
        entry.ring   = cmd_dma_wr_req.ring;
        entry.addr   = cmd_dma_wr_req.addr;
        entry.record = cmd_dma_wr_req.record;
        record_expect.push_back(entry);
        if (cmd_fault_resp(entry.addr, 1'b1) == AXI_RESP_OKAY) record_written.push_back(entry);
        cmd_dma_wr_req_valid <= 1'b0;
      end
      if (cmd_traffic_on && !cmd_dma_rd_req_valid && chance(4)) begin
        cmd_dma_rd_req_valid <= 1'b1;
        cmd_dma_rd_req.ring  <= RING_W'(rnd());
        cmd_dma_rd_req.slot  <= 1'(rnd());
        if (cmd_faults_on && chance(20)) begin
          cmd_dma_rd_req.addr <= AXI_ADDR_W'(DRAM_CMD_FAULT);
        end else begin
          cmd_dma_rd_req.addr <= AXI_ADDR_W'(DRAM_CMD_BASE + 64 * rnd_range(0, 63));
        end
      end
      if (cmd_traffic_on && !cmd_dma_wr_req_valid && chance(4)) begin
        cmd_dma_wr_req_valid <= 1'b1;
        cmd_dma_wr_req.ring  <= RING_W'(rnd());
        if (cmd_faults_on && chance(30)) begin
          cmd_dma_wr_req.addr <= AXI_ADDR_W'(DRAM_CQ_FAULT_LO + 8 * (record_count % 4096));
        end else begin
          cmd_dma_wr_req.addr <= AXI_ADDR_W'(DRAM_CQ_BASE + 8 * (record_count % 4096));
        end
        cmd_dma_wr_req.record <= {rnd(), rnd()};
        record_count++;
      end
      if (dma_cmd_rd_rsp_valid && cmd_dma_rd_rsp_ready) begin
        if (fetch_expect.size() == 0) begin
          fail("descriptor response without a request");
        end else begin
          fetch_expect_t entry;
          logic [DESC_W-1:0] expected;
          axi_resp_e wanted_resp;
          entry = fetch_expect.pop_front();
          for (int i = 0; i < DESC_BYTES; i++) begin
            expected[i*8+:8] = u_dram.read_byte(entry.addr + AXI_ADDR_W'(i));
          end
          wanted_resp = cmd_fault_resp(entry.addr, 1'b0);
          if (dma_cmd_rd_rsp.ring != entry.ring || dma_cmd_rd_rsp.slot != entry.slot ||
              dma_cmd_rd_rsp.resp != wanted_resp ||
              (wanted_resp == AXI_RESP_OKAY && dma_cmd_rd_rsp.desc != expected)) begin
            fail($sformatf(
                 "descriptor read at %h: ring %0d slot %0d resp %0d data match %0d",
                 entry.addr,
                 dma_cmd_rd_rsp.ring,
                 dma_cmd_rd_rsp.slot,
                 dma_cmd_rd_rsp.resp,
                 dma_cmd_rd_rsp.desc == expected
                 ));
          end else begin
            checks++;
          end
          cmd_fetches++;
          if (dma_cmd_rd_rsp.resp != AXI_RESP_OKAY) cmd_errors++;
        end
      end
      if (dma_cmd_wr_rsp_valid && cmd_dma_wr_rsp_ready) begin
        if (record_expect.size() == 0) begin
          fail("completion write response without a request");
        end else begin
          record_expect_t entry;
          axi_resp_e wanted_resp;
          entry = record_expect.pop_front();
          wanted_resp = cmd_fault_resp(entry.addr, 1'b1);
          if (dma_cmd_wr_rsp.ring != entry.ring || dma_cmd_wr_rsp.resp != wanted_resp) begin
            fail($sformatf(
                 "completion write at %h: ring %0d resp %0d",
                 entry.addr,
                 dma_cmd_wr_rsp.ring,
                 dma_cmd_wr_rsp.resp
                 ));
          end else begin
            checks++;
          end
          cmd_records++;
          if (dma_cmd_wr_rsp.resp != AXI_RESP_OKAY) cmd_errors++;
        end
      end
      cmd_dma_rd_rsp_ready <= chance(80);
      cmd_dma_wr_rsp_ready <= chance(80);
    end
  end

  // Traffic counters for the rate, outstanding and error tests
  longint unsigned cycle_count;
  int unsigned r_job_beats;
  int unsigned w_job_beats;
  longint unsigned r_first_cycle;
  longint unsigned r_last_cycle;
  longint unsigned w_first_cycle;
  longint unsigned w_last_cycle;
  longint unsigned watch_lo;
  longint unsigned watch_hi;
  int unsigned watch_ar;
  int unsigned watch_aw;
  bit watch_failed;
  int unsigned watch_late_ar;
  int unsigned watch_late_aw;

  // Bursts of the failed jobs of the stalled error test, each counted once in the cycle
  // it is first presented. The cycle of the job's first error response and the one after
  // it do not count.
  longint unsigned late_store_lo;
  longint unsigned late_store_hi;
  longint unsigned late_load_lo;
  longint unsigned late_load_hi;
  longint unsigned store_error_cycle;
  longint unsigned load_error_cycle;
  int unsigned store_presented;
  int unsigned load_presented;
  int unsigned store_late;
  int unsigned load_late;
  logic aw_waiting_q;
  logic ar_waiting_q;

  always @(posedge clk) begin
    cycle_count++;
    if (rst_n && m_axi_rvalid && m_axi_rready && m_axi_rid == AXI_ID_JOB) begin
      if (r_job_beats == 0) r_first_cycle = cycle_count;
      r_last_cycle = cycle_count;
      r_job_beats++;
    end
    if (rst_n && m_axi_rvalid && m_axi_rready && m_axi_rlast && m_axi_rid == AXI_ID_JOB &&
        m_axi_rresp[1]) begin
      job_errors++;
    end
    if (rst_n && m_axi_bvalid && m_axi_bready && m_axi_bid == AXI_ID_JOB && m_axi_bresp[1]) begin
      job_errors++;
    end
    if (rst_n && m_axi_wvalid && m_axi_wready) begin
      if (w_job_beats == 0) w_first_cycle = cycle_count;
      w_last_cycle = cycle_count;
      w_job_beats++;
    end
    if (rst_n && m_axi_arvalid && m_axi_arready && m_axi_arid == AXI_ID_JOB &&
        m_axi_araddr >= watch_lo && m_axi_araddr < watch_hi) begin
      watch_ar++;
    end
    if (rst_n && m_axi_awvalid && m_axi_awready && m_axi_awid == AXI_ID_JOB &&
        m_axi_awaddr >= watch_lo && m_axi_awaddr < watch_hi) begin
      watch_aw++;
    end

    // Requests after the job's first error response, which counts from the next cycle
    if (rst_n && watch_failed && m_axi_arvalid && m_axi_arready && m_axi_arid == AXI_ID_JOB &&
        m_axi_araddr >= watch_lo && m_axi_araddr < watch_hi) begin
      watch_late_ar++;
    end
    if (rst_n && watch_failed && m_axi_awvalid && m_axi_awready && m_axi_awid == AXI_ID_JOB &&
        m_axi_awaddr >= watch_lo && m_axi_awaddr < watch_hi) begin
      watch_late_aw++;
    end
    if (rst_n && m_axi_rvalid && m_axi_rready && m_axi_rid == AXI_ID_JOB && m_axi_rresp[1]) begin
      watch_failed = 1'b1;
    end
    if (rst_n && m_axi_bvalid && m_axi_bready && m_axi_bid == AXI_ID_JOB && m_axi_bresp[1]) begin
      watch_failed = 1'b1;
    end

    // Bursts first presented from the cycle after the error response count as late
    if (rst_n && m_axi_awvalid && !aw_waiting_q && m_axi_awid == AXI_ID_JOB &&
        m_axi_awaddr >= late_store_lo && m_axi_awaddr < late_store_hi) begin
      store_presented++;
      if (store_error_cycle != 0 && cycle_count > store_error_cycle) store_late++;
    end
    if (rst_n && m_axi_arvalid && !ar_waiting_q && m_axi_arid == AXI_ID_JOB &&
        m_axi_araddr >= late_load_lo && m_axi_araddr < late_load_hi) begin
      load_presented++;
      if (load_error_cycle != 0 && cycle_count > load_error_cycle) load_late++;
    end
    aw_waiting_q <= rst_n && m_axi_awvalid && !m_axi_awready;
    ar_waiting_q <= rst_n && m_axi_arvalid && !m_axi_arready;
    if (rst_n && store_error_cycle == 0 && late_store_hi != 0 && m_axi_bvalid && m_axi_bready &&
        m_axi_bid == AXI_ID_JOB && m_axi_bresp[1]) begin
      store_error_cycle = cycle_count;
    end
    if (rst_n && load_error_cycle == 0 && late_load_hi != 0 && m_axi_rvalid && m_axi_rready &&
        m_axi_rid == AXI_ID_JOB && m_axi_rresp[1]) begin
      load_error_cycle = cycle_count;
    end
  end

  // Reference model of LOAD and STORE, written from the descriptor rules
  class transfer;
    bit is_store;
    dma_body_t body;
    job_tag_t tag;
    bit expect_invalid;
    bit skip_data;
    status_e expect_status;
    logic [7:0] expected[longint unsigned];
    logic [7:0] original[longint unsigned];
    longint unsigned lo;
    longint unsigned hi;
  endclass

  function automatic logic [7:0] dram_byte(longint unsigned addr);
    return u_dram.read_byte(AXI_ADDR_W'(addr));
  endfunction

  // Bits [first, first+count) of a packed DRAM row, LSB first
  function automatic logic [7:0] dram_bits(longint unsigned row, longint unsigned first,
                                           int unsigned count);
    logic [7:0] value;
    value = '0;
    for (int unsigned bit_index = 0; bit_index < count; bit_index++) begin
      longint unsigned position;
      position = first + bit_index;
      value[bit_index] = dram_byte(row + position / 8) [position%8];
    end
    return value;
  endfunction

  function automatic void put(transfer t, longint unsigned addr, logic [7:0] value);
    if (t.expected.exists(addr) && t.expected[addr] !== value) begin
      $warning("tb_dma %s: job %0d writes %h twice", NAME, t.tag, addr);
    end
    t.expected[addr] = value;
    if (t.expected.size() == 1 || addr < t.lo) t.lo = addr;
    if (t.expected.size() == 1 || addr > t.hi) t.hi = addr;
  endfunction

  function automatic void reference(transfer t);
    dma_body_t   b;
    int unsigned esize;
    b = t.body;
    esize = 1 << b.elem_size_log2;
    t.expected.delete();
    if (t.expect_invalid) return;
    if (b.transpose) begin
      for (longint unsigned i = 0; i < b.count1; i++) begin
        for (longint unsigned j = 0; j < b.row_len; j++) begin
          for (int unsigned k = 0; k < esize; k++) begin
            if (!t.is_store) begin
              put(t, (b.spm_addr + j * b.spm_stride1 + i * esize + k) & SPM_BYTE_MASK, dram_byte(
                  b.dram_addr + i * b.dram_stride1 + j * esize + k));
            end else begin
              put(t, b.dram_addr + j * b.dram_stride1 + i * esize + k, spm_byte(
                  b.spm_addr + i * b.spm_stride1 + j * esize + k));
            end
          end
        end
      end
      return;
    end
    for (longint unsigned i3 = 0; i3 < b.count3; i3++) begin
      for (longint unsigned i2 = 0; i2 < b.count2; i2++) begin
        for (longint unsigned i1 = 0; i1 < b.count1; i1++) begin
          longint unsigned dram_row;
          longint unsigned spm_row;
          dram_row = b.dram_addr + i1 * b.dram_stride1 + i2 * b.dram_stride2 + i3 * b.dram_stride3;
          spm_row  = b.spm_addr + i1 * b.spm_stride1 + i2 * b.spm_stride2 + i3 * b.spm_stride3;
          if (b.pack == PACK_NONE) begin
            for (longint unsigned k = 0; k < b.row_len; k++) begin
              if (!t.is_store) put(t, (spm_row + k) & SPM_BYTE_MASK, dram_byte(dram_row + k));
              else put(t, dram_row + k, spm_byte(spm_row + k));
            end
          end else if (!t.is_store) begin
            longint unsigned padded;
            padded = ((b.row_len + 31) / 32) * 32;
            if (b.pack == PACK_FP6) begin
              for (longint unsigned e = 0; e < padded; e++) begin
                put(t, (spm_row + e) & SPM_BYTE_MASK, (e < b.row_len) ? dram_bits(
                    dram_row, b.dram_bit_offset + 6 * e, 6) : 8'h00);
              end
            end else begin
              for (longint unsigned j = 0; j < padded / 2; j++) begin
                logic [3:0] low;
                logic [3:0] high;
                low = (2 * j < b.row_len) ? 4'(dram_bits(dram_row, b.dram_bit_offset + 8 * j, 4)) :
                    4'h0;
                high = (2 * j + 1 < b.row_len) ?
                    4'(dram_bits(dram_row, b.dram_bit_offset + 8 * j + 4, 4)) : 4'h0;
                put(t, (spm_row + j) & SPM_BYTE_MASK, {high, low});
              end
            end
          end else begin
            int unsigned bits;
            longint unsigned row_bytes;
            logic [7:0] packed_row[];
            bits = (b.pack == PACK_FP6) ? 6 : 4;
            row_bytes = (b.row_len * bits + 7) / 8;
            packed_row = new[row_bytes];
            foreach (packed_row[j]) packed_row[j] = 8'h00;
            for (longint unsigned e = 0; e < b.row_len; e++) begin
              logic [5:0] value;
              if (b.pack == PACK_FP6) value = spm_byte(spm_row + e) [5:0];
              else value = 6'((spm_byte(spm_row + e / 2) >> (4 * (e % 2))) & 8'h0f);
              for (int unsigned bit_index = 0; bit_index < bits; bit_index++) begin
                longint unsigned position;
                position = e * bits + bit_index;
                packed_row[position/8][position%8] = value[bit_index];
              end
            end
            foreach (packed_row[j]) put(t, dram_row + j, packed_row[j]);
          end
        end
      end
    end
  endfunction

  // Destination bytes around the expected ones, taken before the job runs
  function automatic void snapshot(transfer t);
    t.original.delete();
    if (t.expected.size() == 0) return;
    for (longint unsigned addr = (t.lo >= 64) ? t.lo - 64 : 0; addr <= t.hi + 64; addr++) begin
      t.original[addr] = t.is_store ? dram_byte(addr) : spm_byte(int'(addr));
    end
  endfunction

  function automatic void check_transfer(transfer t, job_done_t done);
    int unsigned mismatches;
    if (done.status != t.expect_status) begin
      fail($sformatf(
           "%s job %0d ended with status %0d, expected %0d",
           t.is_store ? "store" : "load",
           t.tag,
           done.status,
           t.expect_status
           ));
      return;
    end
    checks++;
    if (t.skip_data || t.expect_status != STATUS_OK) return;
    mismatches = 0;
    foreach (t.original[addr]) begin
      logic [7:0] actual;
      logic [7:0] wanted;
      actual = t.is_store ? dram_byte(addr) : spm_byte(int'(addr));
      wanted = t.expected.exists(addr) ? t.expected[addr] : t.original[addr];
      if (actual !== wanted) begin
        mismatches++;
        if (mismatches <= 8) begin
          fail($sformatf(
               "%s job %0d byte %h is %h, expected %h%s",
               t.is_store ? "store" : "load",
               t.tag,
               addr,
               actual,
               wanted,
               t.expected.exists(
                   addr
               ) ? "" : " (outside the destination)"
               ));
        end
      end else begin
        checks++;
      end
    end
    if (mismatches > 8) fail($sformatf("job %0d: %0d mismatching bytes", t.tag, mismatches));
  endfunction

  // Job construction
  int unsigned next_tag;
  int unsigned interleaved_beats;
  transfer active[$];

  function automatic transfer new_transfer(bit is_store);
    transfer t;
    t = new();
    t.is_store = is_store;
    t.body = '0;
    t.body.count1 = 1;
    t.body.count2 = 1;
    t.body.count3 = 1;
    t.tag = job_tag_t'(next_tag);
    next_tag++;
    t.expect_status = STATUS_OK;
    return t;
  endfunction

  function automatic job_t make_job(transfer t);
    job_t job;
    job = '0;
    job.tag = t.tag;
    job.desc.ctrl.opcode = t.is_store ? OP_STORE : OP_LOAD;
    job.desc.body = t.body;
    return job;
  endfunction

  // Fill a source area with random bytes
  task automatic fill_dram(longint unsigned lo, longint unsigned bytes);
    for (longint unsigned addr = lo; addr < lo + bytes; addr++) begin
      u_dram.write_byte(AXI_ADDR_W'(addr), 8'(rnd()));
    end
  endtask

  task automatic fill_spm(int unsigned lo, int unsigned bytes);
    for (int unsigned addr = lo; addr < lo + bytes; addr++) begin
      spm_mem[addr&SPM_BYTE_MASK] = 8'(rnd());
    end
  endtask

  // Extent of one side of a job in bytes from its first address
  function automatic longint unsigned footprint(dma_body_t b, bit dram_side, bit is_store);
    longint unsigned row_bytes;
    longint unsigned extent;
    int unsigned esize;
    esize = 1 << b.elem_size_log2;
    if (b.transpose) begin
      // Source rows are count1 rows of row_len elements, destination rows row_len of count1
      if (dram_side == is_store) begin
        return (b.row_len - 1) * (dram_side ? b.dram_stride1 : b.spm_stride1) + b.count1 * esize;
      end
      return (b.count1 - 1) * (dram_side ? b.dram_stride1 : b.spm_stride1) + b.row_len * esize;
    end
    if (dram_side) begin
      row_bytes = (b.pack == PACK_NONE) ? b.row_len :
          (b.row_len * ((b.pack == PACK_FP6) ? 6 : 4) + b.dram_bit_offset + 7) / 8;
      extent = (b.count1 - 1) * b.dram_stride1 + (b.count2 - 1) * b.dram_stride2 +
          (b.count3 - 1) * b.dram_stride3;
    end else begin
      row_bytes = b.row_len;
      if (b.pack == PACK_FP6 && !is_store) row_bytes = ((b.row_len + 31) / 32) * 32;
      if (b.pack == PACK_FP4) begin
        row_bytes = is_store ? (b.row_len + 1) / 2 : ((b.row_len + 31) / 32) * 16;
      end
      extent = (b.count1 - 1) * b.spm_stride1 + (b.count2 - 1) * b.spm_stride2 +
          (b.count3 - 1) * b.spm_stride3;
    end
    return extent + row_bytes;
  endfunction

  // Strides that keep rows apart: each level clears the one inside it
  function automatic void pick_strides(ref dma_body_t b, input longint unsigned dram_row,
                                       input longint unsigned spm_row, input int unsigned align);
    longint unsigned step;
    step = dram_row + rnd_range(0, 3) * rnd_range(0, 70);
    b.dram_stride1 = 32'(step);
    b.dram_stride2 = 32'(step * b.count1 + rnd_range(0, 200));
    b.dram_stride3 = 32'(b.dram_stride2 * b.count2 + rnd_range(0, 200));
    step = ((spm_row + rnd_range(0, 3) * rnd_range(0, 40) + align - 1) / align) * align;
    b.spm_stride1 = 24'(step);
    b.spm_stride2 = 24'(((step * b.count1 + rnd_range(0, 100) + align - 1) / align) * align);
    b.spm_stride3 =
        24'(((b.spm_stride2 * b.count2 + rnd_range(0, 100) + align - 1) / align) * align);
  endfunction

  // A random job of the given kind in DRAM slot and scratchpad slot
  // kind: 0 plain 4-D, 1 transposed, 2 packed
  function automatic transfer random_transfer(bit is_store, int unsigned kind,
                                              int unsigned dram_slot, int unsigned spm_slot);
    transfer t;
    dma_body_t b;
    longint unsigned dram_row;
    longint unsigned spm_row;
    int unsigned align;
    int unsigned tries;
    t = new_transfer(is_store);
    for (tries = 0; tries < 100; tries++) begin
      b = t.body;
      b.dram_addr = AXI_ADDR_W'(DRAM_JOB_BASE + dram_slot * DRAM_SLOT + rnd_range(0, 4095));
      b.spm_addr = 24'(spm_slot * SPM_SLOT + rnd_range(0, 511));
      if (kind == 1) begin
        b.transpose = 1'b1;
        b.elem_size_log2 = 2'(rnd_range(0, 2));
        b.count1 = 16'(rnd_range(1, 40));
        b.row_len = 24'(rnd_range(1, 80));
        if (!is_store) begin
          b.dram_stride1 = 32'((b.row_len << b.elem_size_log2) + rnd_range(0, 100));
          b.spm_stride1  = 24'((b.count1 << b.elem_size_log2) + rnd_range(0, 100));
        end else begin
          b.spm_stride1  = 24'((b.row_len << b.elem_size_log2) + rnd_range(0, 100));
          b.dram_stride1 = 32'((b.count1 << b.elem_size_log2) + rnd_range(0, 100));
        end
      end else begin
        b.count1 = 16'(rnd_range(1, 4));
        b.count2 = 16'(rnd_range(1, 3));
        b.count3 = 16'(rnd_range(1, 2));
        align = 1;
        if (kind == 2) begin
          b.pack = chance(50) ? PACK_FP6 : PACK_FP4;
          align = (b.pack == PACK_FP6) ? 32 : 16;
          b.spm_addr = 24'(spm_slot * SPM_SLOT + align * rnd_range(0, 15));
          if (!is_store) begin
            b.dram_bit_offset = (b.pack == PACK_FP6) ? 3'(2 * rnd_range(0, 3)) :
                3'(4 * rnd_range(0, 1));
          end
        end
        b.row_len = 24'(chance(20) ? rnd_range(1, 40) : rnd_range(1, 700));
        dram_row = (b.pack == PACK_NONE) ? b.row_len :
            (b.row_len * ((b.pack == PACK_FP6) ? 6 : 4) + b.dram_bit_offset + 7) / 8;
        spm_row = b.row_len;
        if (b.pack == PACK_FP6 && !is_store) spm_row = ((b.row_len + 31) / 32) * 32;
        if (b.pack == PACK_FP4)
          spm_row = is_store ? (b.row_len + 1) / 2 : ((b.row_len + 31) / 32) * 16;
        pick_strides(b, dram_row, spm_row, align);
      end
      if (footprint(
              b, 1'b0, is_store
          ) + (b.spm_addr % SPM_SLOT) <= SPM_SLOT_ROOM && footprint(
              b, 1'b1, is_store
          ) + 4096 <= DRAM_SLOT) begin
        break;
      end
    end
    t.body = b;
    return t;
  endfunction

  // Prepare source data, expected bytes and the snapshot, then queue the job
  task automatic launch(transfer t);
    dma_body_t b;
    b = t.body;
    if (!t.expect_invalid) begin
      if (!t.is_store) fill_dram(b.dram_addr, footprint(b, 1'b1, 1'b0) + 64);
      else fill_spm(b.spm_addr, int'(footprint(b, 1'b0, 1'b1)) + 64);
    end
    reference(t);
    snapshot(t);
    active.push_back(t);
    if (t.is_store) store_queue.push_back(make_job(t));
    else load_queue.push_back(make_job(t));
  endtask

  // Wait for every active job and check it
  task automatic finish_all(int unsigned timeout);
    longint unsigned deadline;
    deadline = cycle_count + timeout;
    while (active.size() > 0) begin
      @(posedge clk);
      while (load_dones.size() > 0 || store_dones.size() > 0) begin
        job_done_t done;
        bit is_store;
        bit found;
        is_store = (load_dones.size() == 0);
        done = is_store ? store_dones.pop_front() : load_dones.pop_front();
        found = 1'b0;
        foreach (active[i]) begin
          if (active[i].tag == done.tag && active[i].is_store == is_store) begin
            check_transfer(active[i], done);
            active.delete(i);
            found = 1'b1;
            break;
          end
        end
        if (!found)
          fail($sformatf("done for unknown %s tag %0d", is_store ? "store" : "load", done.tag));
      end
      if (cycle_count > deadline) begin
        fail($sformatf("%0d jobs not done after %0d cycles", active.size(), timeout));
        foreach (active[i]) begin
          $display("tb_dma %s: waiting for %s tag %0d", NAME,
                   active[i].is_store ? "store" : "load", active[i].tag);
        end
        active.delete();
      end
    end
  endtask

  task automatic wait_idle();
    int unsigned quiet;
    quiet = 0;
    while (quiet < 20) begin
      @(posedge clk);
      quiet = (fetch_expect.size() == 0 && record_expect.size() == 0 && !cmd_dma_rd_req_valid &&
               !cmd_dma_wr_req_valid && dma_busy == 2'b00 && !dma_pwr_outstanding) ? quiet + 1 : 0;
    end
  endtask

  task automatic check_records();
    foreach (record_written[i]) begin
      logic [63:0] actual;
      for (int k = 0; k < 8; k++) actual[k*8+:8] = dram_byte(record_written[i].addr + k);
      if (actual !== record_written[i].record) begin
        // A later record to the same address wins
        bit overwritten;
        overwritten = 1'b0;
        for (int later = i + 1; later < record_written.size(); later++) begin
          if (record_written[later].addr == record_written[i].addr) overwritten = 1'b1;
        end
        if (!overwritten) begin
          fail($sformatf(
               "completion record at %h is %h, expected %h",
               record_written[i].addr,
               actual,
               record_written[i].record
               ));
        end
      end else begin
        checks++;
      end
    end
    record_written.delete();
  endtask

  task automatic apply_reset(int unsigned cycles);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #0.3 rst_n = 1'b1;
  endtask

  // Tests
  task automatic test_full_rate();
    transfer t;
    real rate;
    spm_grant_pct  = 100;
    done_ready_pct = 100;
    u_dram.set_latency(80, 80);
    u_dram.set_backpressure(0);
    u_dram.set_reorder(1'b0);
    u_dram.clear_counters();

    // Contiguous load
    t = new_transfer(1'b0);
    t.body.dram_addr = AXI_ADDR_W'(DRAM_JOB_BASE);
    t.body.spm_addr = 24'(0);
    t.body.row_len = 24'(512 * BYTES);
    launch(t);
    r_job_beats = 0;
    finish_all(20000);
    rate = real'(r_job_beats) / real'(r_last_cycle - r_first_cycle + 1);
    $display(
        "tb_dma %s: contiguous load %0d beats at %0.3f beats per cycle, peak %0d reads outstanding",
        NAME, r_job_beats, rate, u_dram.peak_reads_outstanding);
    if (r_job_beats != 512 || rate < 0.95) fail($sformatf("load rate %0.3f", rate));
    else checks++;
    if (u_dram.peak_reads_outstanding != AXI_MAX_OUTSTANDING) begin
      fail($sformatf("peak reads outstanding %0d", u_dram.peak_reads_outstanding));
    end else begin
      checks++;
    end

    // Contiguous store
    t = new_transfer(1'b1);
    t.body.dram_addr = AXI_ADDR_W'(DRAM_JOB_BASE + DRAM_SLOT);
    t.body.spm_addr = 24'(0);
    t.body.row_len = 24'(512 * BYTES);
    launch(t);
    w_job_beats = 0;
    finish_all(20000);
    rate = real'(w_job_beats) / real'(w_last_cycle - w_first_cycle + 1);
    $display(
        "tb_dma %s: contiguous store %0d beats at %0.3f beats per cycle, peak %0d writes outstanding",
        NAME, w_job_beats, rate, u_dram.peak_writes_outstanding);
    if (w_job_beats != 512 || rate < 0.95) fail($sformatf("store rate %0.3f", rate));
    else checks++;
    if (u_dram.peak_writes_outstanding != AXI_MAX_OUTSTANDING) begin
      fail($sformatf("peak writes outstanding %0d", u_dram.peak_writes_outstanding));
    end else begin
      checks++;
    end
  endtask

  task automatic test_random(int unsigned rounds, int unsigned kind_mask);
    spm_grant_pct  = 70;
    done_ready_pct = 70;
    u_dram.set_latency(rnd_range(10, 80), rnd_range(10, 80));
    u_dram.set_backpressure(20);
    u_dram.set_reorder(1'b1);
    u_dram.clear_counters();
    cmd_traffic_on = 1'b1;
    for (int unsigned round = 0; round < rounds; round++) begin
      for (int unsigned slot = 0; slot < 4; slot++) begin
        int unsigned kind;
        transfer t;
        do kind = rnd_range(0, 2); while (!kind_mask[kind]);
        t = random_transfer(slot >= 2, kind, slot, slot);

        // Now and then an invalid job among valid ones
        if (chance(8)) begin
          t.body.count3 = '0;
          t.expect_invalid = 1'b1;
          t.expect_status = STATUS_INVALID;
        end
        launch(t);
      end
      finish_all(200000);
    end
    cmd_traffic_on = 1'b0;
    wait_idle();
    check_records();
    if (u_dram.reordered_responses == 0) fail("the DRAM model never reordered a response");
    else checks++;
    interleaved_beats += u_dram.interleaved_beats;
  endtask

  task automatic test_packing();
    spm_grant_pct  = 80;
    done_ready_pct = 90;
    u_dram.set_latency(30, 30);
    u_dram.set_backpressure(10);
    foreach (ref_offsets[i]) begin
      transfer t;
      t = new_transfer(1'b0);
      t.body.pack = ref_offsets[i].pack;
      t.body.dram_bit_offset = ref_offsets[i].offset;
      t.body.dram_addr = AXI_ADDR_W'(DRAM_JOB_BASE + 2 * DRAM_SLOT + rnd_range(0, 63));
      t.body.spm_addr = 24'(SPM_SLOT + 32 * rnd_range(0, 8));
      t.body.row_len = 24'(rnd_range(1, 300));
      t.body.count1 = 16'(rnd_range(1, 3));
      t.body.dram_stride1 = 32'(footprint(t.body, 1'b1, 1'b0) + rnd_range(0, 9));
      t.body.spm_stride1 = 24'(((t.body.row_len + 31) / 32) * 32 + 32 * rnd_range(0, 2));
      launch(t);
      finish_all(50000);
    end
    for (int pack = 1; pack <= 2; pack++) begin
      for (int len = 1; len <= 70; len += 23) begin
        transfer t;
        t = new_transfer(1'b1);
        t.body.pack = pack_e'(pack);
        t.body.dram_addr = AXI_ADDR_W'(DRAM_JOB_BASE + 3 * DRAM_SLOT + rnd_range(0, 63));
        t.body.spm_addr = 24'(2 * SPM_SLOT + 32 * rnd_range(0, 8));
        t.body.row_len = 24'(len + rnd_range(0, 3));
        t.body.count1 = 16'(rnd_range(1, 3));
        t.body.dram_stride1 = 32'(t.body.row_len + rnd_range(0, 9));
        t.body.spm_stride1 = 24'(((t.body.row_len + 31) / 32) * 32 + 32 * rnd_range(0, 2));
        launch(t);
        finish_all(50000);
      end
    end
  endtask


  task automatic test_transpose();
    spm_grant_pct  = 80;
    done_ready_pct = 90;
    u_dram.set_latency(20, 20);
    u_dram.set_backpressure(10);
    for (int size = 0; size < 3; size++) begin
      for (int dir = 0; dir < 2; dir++) begin
        transfer t;
        t = random_transfer(dir == 1, 1, 0, 1);
        t.body.elem_size_log2 = 2'(size);
        t.body.count1 = 16'(rnd_range(20, 45));
        t.body.row_len = 24'(rnd_range(20, 70));
        if (dir == 0) begin
          t.body.dram_stride1 = 32'((t.body.row_len << size) + rnd_range(0, 50));
          t.body.spm_stride1  = 24'((t.body.count1 << size) + rnd_range(0, 50));
        end else begin
          t.body.spm_stride1  = 24'((t.body.row_len << size) + rnd_range(0, 50));
          t.body.dram_stride1 = 32'((t.body.count1 << size) + rnd_range(0, 50));
        end
        launch(t);
        finish_all(100000);
      end
    end

    // Scale table: row-major DRAM scales into the K-block-major scale store and back
    for (int dir = 0; dir < 2; dir++) begin
      transfer t;
      t = new_transfer(dir == 1);
      t.body.transpose = 1'b1;
      t.body.elem_size_log2 = 2'd0;
      t.body.count1 = 16'(rnd_range(30, 64));
      t.body.row_len = 24'(rnd_range(2, 8));
      t.body.dram_addr = AXI_ADDR_W'(DRAM_JOB_BASE + 4 * DRAM_SLOT + rnd_range(0, 255));
      t.body.spm_addr = 24'(SPM_SCALE_BASE + 32 * rnd_range(0, 16));
      if (dir == 0) begin
        t.body.dram_stride1 = 32'(t.body.row_len);
        t.body.spm_stride1  = 24'(64);
      end else begin
        t.body.spm_stride1 = 24'(64);
        t.body.dram_stride1 = 32'(t.body.count1);
        t.body.count1 = 16'(rnd_range(2, 8));
        t.body.row_len = 24'(rnd_range(30, 64));
      end
      launch(t);
      finish_all(100000);
    end
  endtask

  // Tiles of a transposed job: E rows of 4E elements on a load, 4E rows of E on a store,
  // with E elements to an AXI word
  function automatic int unsigned tile_rows(bit is_store, int unsigned size);
    return (is_store ? 4 * BYTES : BYTES) >> size;
  endfunction

  function automatic int unsigned tile_cols(bit is_store, int unsigned size);
    return (is_store ? BYTES : 4 * BYTES) >> size;
  endfunction

  // Two row blocks and two column blocks of tiles each way, the second of each an edge
  task automatic test_transpose_tiles();
    spm_grant_pct  = 80;
    done_ready_pct = 90;
    u_dram.set_latency(30, 30);
    u_dram.set_backpressure(10);
    for (int size = 0; size < 3; size++) begin
      for (int dir = 0; dir < 2; dir++) begin
        transfer t;
        int unsigned rows;
        int unsigned cols;
        rows = tile_rows(dir == 1, size);
        cols = tile_cols(dir == 1, size);
        t = new_transfer(dir == 1);
        t.body.transpose = 1'b1;
        t.body.elem_size_log2 = 2'(size);
        t.body.count1 = 16'(rows + rnd_range(1, rows - 1));
        t.body.row_len = 24'(cols + rnd_range(1, cols - 1));
        while ((int'(t.body.count1) * int'(t.body.row_len) << size) > 40 * 1024) begin
          t.body.row_len = t.body.row_len - 24'd1;
        end
        t.body.dram_addr = AXI_ADDR_W'(DRAM_JOB_BASE + 4 * DRAM_SLOT + rnd_range(0, 255));
        t.body.spm_addr  = 24'(SPM_SLOT + rnd_range(0, 255));
        if (dir == 0) begin
          t.body.dram_stride1 = 32'((t.body.row_len << size) + rnd_range(0, 40));
          t.body.spm_stride1  = 24'((t.body.count1 << size) + rnd_range(0, 40));
        end else begin
          t.body.spm_stride1  = 24'((t.body.row_len << size) + rnd_range(0, 40));
          t.body.dram_stride1 = 32'((t.body.count1 << size) + rnd_range(0, 40));
        end
        launch(t);
        finish_all(200000);
      end
    end
  endtask

  // Back-to-back jobs on one engine: each element size in turn, so that a tile of one job
  // fills while the last tile of the one before drains, then an untransposed job behind
  // them. Then a transposed job that fails in mid-tile, followed by a good one.
  task automatic test_transpose_overlap();
    spm_grant_pct  = 90;
    done_ready_pct = 90;
    u_dram.set_latency(40, 40);
    u_dram.set_backpressure(10);
    for (int dir = 0; dir < 2; dir++) begin
      for (int size = 2; size >= 0; size--) begin
        transfer t;
        t = new_transfer(dir == 1);
        t.body.transpose = 1'b1;
        t.body.elem_size_log2 = 2'(size);
        t.body.count1 = 16'(tile_rows(dir == 1, size) + rnd_range(1, 9));
        t.body.row_len = 24'(rnd_range(10, 40));
        t.body.dram_addr = AXI_ADDR_W'(DRAM_JOB_BASE + (4 + size) * DRAM_SLOT + rnd_range(0, 63));
        t.body.spm_addr = 24'(size * SPM_SLOT + rnd_range(0, 63));
        if (dir == 0) begin
          t.body.dram_stride1 = 32'((t.body.row_len << size) + rnd_range(0, 20));
          t.body.spm_stride1  = 24'((t.body.count1 << size) + rnd_range(0, 20));
        end else begin
          t.body.spm_stride1  = 24'((t.body.row_len << size) + rnd_range(0, 20));
          t.body.dram_stride1 = 32'((t.body.count1 << size) + rnd_range(0, 20));
        end
        launch(t);
      end
      launch(random_transfer(dir == 1, 0, 7, 3));
      finish_all(200000);
    end

    for (int dir = 0; dir < 2; dir++) begin
      transfer t;
      longint unsigned base;
      base = DRAM_JOB_BASE + 5 * DRAM_SLOT;
      t = new_transfer(dir == 1);
      t.body.transpose = 1'b1;
      t.body.elem_size_log2 = 2'd1;
      t.body.count1 = 16'(2 * tile_rows(dir == 1, 1));
      t.body.row_len = 24'(2 * tile_cols(dir == 1, 1));
      t.body.dram_addr = AXI_ADDR_W'(base);
      t.body.spm_addr = 24'(0);
      if (dir == 0) begin
        t.body.dram_stride1 = 32'(t.body.row_len << 1);
        t.body.spm_stride1  = 24'(t.body.count1 << 1);
      end else begin
        t.body.spm_stride1  = 24'(t.body.row_len << 1);
        t.body.dram_stride1 = 32'(t.body.count1 << 1);
      end
      // Row 3 of the first tile on a load, column 3 on a store
      t.expect_status = STATUS_SLVERR;
      u_dram.add_fault(AXI_ADDR_W'(base + 3 * t.body.dram_stride1),
                       AXI_ADDR_W'(base + 3 * t.body.dram_stride1), AXI_RESP_SLVERR,
                       (dir == 0) ? "R" : "W");
      launch(t);
      t = random_transfer(dir == 1, 1, 6, 2);
      launch(t);
      finish_all(200000);
      u_dram.clear_faults();
    end
  endtask

  // One transposed job of rows x 256 bytes at 80 cycles of latency, timed from its hand-over
  // to its done
  task automatic time_transpose(bit is_store, int unsigned size, int unsigned rows,
                                output longint unsigned cycles);
    transfer t;
    longint unsigned start_cycle;
    t = new_transfer(is_store);
    t.body.transpose = 1'b1;
    t.body.elem_size_log2 = 2'(size);
    t.body.count1 = 16'(rows);
    t.body.row_len = 24'(256 >> size);
    t.body.dram_addr = AXI_ADDR_W'(DRAM_JOB_BASE + 9 * DRAM_SLOT);
    t.body.spm_addr = 24'(0);
    if (!is_store) begin
      t.body.dram_stride1 = 32'(256);
      t.body.spm_stride1  = 24'(rows << size);
    end else begin
      t.body.spm_stride1  = 24'(256);
      t.body.dram_stride1 = 32'(rows << size);
    end
    wait_idle();
    launch(t);
    start_cycle = cycle_count;
    finish_all(100000);
    cycles = cycle_count - start_cycle;
  endtask

  // The target is half the AXI data rate for every element size and direction, on a job of
  // 64 KiB in 256 rows (enough for the tallest tile, 4E rows of a 1-byte store on the large
  // build) and on the sustained rate, the difference of 128 KiB and 64 KiB jobs. A 32 KiB job
  // of 128 rows is only reported, because the first fill and the last drain weigh more in it.
  task automatic test_transpose_rate();
    spm_grant_pct  = 100;
    done_ready_pct = 100;
    u_dram.set_latency(80, 80);
    u_dram.set_backpressure(0);
    u_dram.set_reorder(1'b0);
    for (int size = 2; size >= 0; size--) begin
      for (int dir = 0; dir < 2; dir++) begin
        longint unsigned short_cycles;
        longint unsigned job_cycles;
        longint unsigned long_cycles;
        real short_rate;
        real job_rate;
        real sustained_rate;
        string name;
        time_transpose(dir == 1, size, 128, short_cycles);
        time_transpose(dir == 1, size, 256, job_cycles);
        time_transpose(dir == 1, size, 512, long_cycles);
        short_rate = 32768.0 / real'(short_cycles) / real'(BYTES);
        job_rate = 65536.0 / real'(job_cycles) / real'(BYTES);
        sustained_rate = 65536.0 / real'(long_cycles - job_cycles) / real'(BYTES);
        name = $sformatf("%0d-byte %s", 1 << size, dir ? "store" : "load");
        $display(
            "tb_dma %s: transposed %s, 64 KiB in %0d cycles, %0.3f of AXI, sustained %0.3f, 32 KiB %0.3f",
            NAME, name, job_cycles, job_rate, sustained_rate, short_rate);
        if (job_rate < 0.5) fail($sformatf("transposed %s rate %0.3f of AXI", name, job_rate));
        else checks++;
        if (sustained_rate < 0.5) begin
          fail($sformatf("transposed %s sustained rate %0.3f of AXI", name, sustained_rate));
        end else begin
          checks++;
        end
      end
    end

    // A row-major scale table of 512 rows of 16 K blocks into the scale store. Each row is
    // one short burst, so this shape stays far below the target (a known issue). Reported only.
    begin
      transfer t;
      longint unsigned start_cycle;
      longint unsigned cycles;
      t = new_transfer(1'b0);
      t.body.transpose = 1'b1;
      t.body.elem_size_log2 = 2'd0;
      t.body.count1 = 16'd512;
      t.body.row_len = 24'd16;
      t.body.dram_addr = AXI_ADDR_W'(DRAM_JOB_BASE + 9 * DRAM_SLOT);
      t.body.dram_stride1 = 32'd16;
      t.body.spm_addr = 24'(SPM_SCALE_BASE);
      t.body.spm_stride1 = 24'd512;
      wait_idle();
      launch(t);
      start_cycle = cycle_count;
      finish_all(100000);
      cycles = cycle_count - start_cycle;
      $display("tb_dma %s: transposed scale table load, 8 KiB in %0d cycles, %0.3f of AXI", NAME,
               cycles, 8192.0 / real'(cycles) / real'(BYTES));
    end
  endtask

  // Rows that step across 1 MiB and 4 GiB boundaries in DRAM
  task automatic test_crossing();
    spm_grant_pct  = 80;
    done_ready_pct = 90;
    u_dram.set_latency(20, 20);
    u_dram.set_backpressure(10);
    for (int dir = 0; dir < 2; dir++) begin
      transfer t;
      t = new_transfer(dir == 1);
      t.body.dram_addr = AXI_ADDR_W'(64'h2_0000_0000 - 6000 + rnd_range(0, 63) + dir * 64'h10_0000);
      t.body.spm_addr = 24'(2 * dir * SPM_SLOT + rnd_range(0, 63));
      t.body.row_len = 24'(rnd_range(200, 400));
      t.body.count1 = 16'(4);
      t.body.count2 = 16'(3);
      t.body.dram_stride1 = 32'(1000 + rnd_range(0, 9));
      t.body.dram_stride2 = 32'(5000 + rnd_range(0, 9));
      t.body.spm_stride1 = 24'(512);
      t.body.spm_stride2 = 24'(2048);
      launch(t);
      finish_all(50000);
    end
  endtask

  // Plain rows in the scale store, so that a wide word there needs both halves
  task automatic test_scale_rows();
    for (int dir = 0; dir < 2; dir++) begin
      transfer t;
      t = new_transfer(dir == 1);
      t.body.dram_addr = AXI_ADDR_W'(DRAM_JOB_BASE + 4 * DRAM_SLOT + 8192 + rnd_range(0, 63));
      t.body.spm_addr = 24'(SPM_SCALE_BASE + 1024 + rnd_range(0, 63));
      t.body.row_len = 24'(rnd_range(100, 300));
      t.body.count1 = 16'(2);
      t.body.dram_stride1 = 32'(512);
      t.body.spm_stride1 = 24'(512);
      launch(t);
      finish_all(50000);
    end
  endtask

  task automatic test_invalid();
    int unsigned ar_before;
    int unsigned aw_before;
    int unsigned wr_before;
    int unsigned rd_before;
    spm_grant_pct  = 80;
    done_ready_pct = 90;
    wait_idle();
    ar_before = u_dram.ar_bursts;
    aw_before = u_dram.aw_bursts;
    wr_before = spm_wr_grants;
    rd_before = spm_rd_grants;
    for (int unsigned rule = 0; rule < 12; rule++) begin
      transfer t;
      t = new_transfer(rule % 2 == 1);
      t.body.dram_addr = AXI_ADDR_W'(DRAM_JOB_BASE);
      t.body.row_len = 24'(64);
      t.body.dram_stride1 = 32'(64);
      t.body.spm_stride1 = 24'(64);
      case (rule)
        0: t.body.count1 = '0;
        1: begin  // FP4 store at an odd nibble
          t.body.pack = PACK_FP4;
          t.body.dram_bit_offset = 3'd4;
        end
        2: t.body.count3 = '0;
        3: begin
          t.body.pack = PACK_FP6;
          t.body.dram_bit_offset = 3'd2;
        end
        4: begin
          t.body.pack = PACK_FP6;
          t.body.dram_bit_offset = 3'd3;
        end
        5: begin
          t.body.transpose = 1'b1;
          t.body.pack = PACK_FP4;
        end
        6: begin
          t.body.transpose = 1'b1;
          t.body.elem_size_log2 = 2'd3;
        end
        7: begin
          t.body.transpose = 1'b1;
          t.body.count2 = 16'd2;
        end
        8: t.body.dram_bit_offset = 3'd1;
        9: t.body.pack = pack_e'(2'd3);
        10: begin
          t.body.pack = PACK_FP4;
          t.body.spm_addr = 24'h8;
        end
        default: begin
          t.body.pack = PACK_FP6;
          t.body.spm_stride2 = 24'h10;
        end
      endcase
      t.expect_invalid = 1'b1;
      t.expect_status  = STATUS_INVALID;
      launch(t);
    end
    finish_all(1000);
    if (u_dram.ar_bursts != ar_before || u_dram.aw_bursts != aw_before ||
        spm_wr_grants != wr_before || spm_rd_grants != rd_before) begin
      fail("an invalid job made traffic");
    end else begin
      checks++;
    end
  endtask

  // SLVERR and DECERR in the middle of long jobs, with a job behind each and command traffic
  task automatic test_errors(bit swap);
    axi_resp_e load_first;
    axi_resp_e load_second;
    transfer failing_load;
    transfer failing_store;
    transfer next_load;
    transfer next_store;
    longint unsigned load_base;
    longint unsigned store_base;
    int unsigned job_bursts;
    spm_grant_pct  = 80;
    done_ready_pct = 90;
    u_dram.set_latency(60, 60);
    u_dram.set_backpressure(10);
    u_dram.set_reorder(1'b1);
    u_dram.clear_counters();
    cmd_traffic_on = 1'b1;
    job_bursts = (48 * 1024 / BYTES) / AXI_MAX_BEATS;
    job_errors = 0;
    cmd_errors = 0;
    load_first = swap ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
    load_second = swap ? AXI_RESP_DECERR : AXI_RESP_SLVERR;

    load_base = DRAM_JOB_BASE + 5 * DRAM_SLOT;
    failing_load = new_transfer(1'b0);
    failing_load.body.dram_addr = AXI_ADDR_W'(load_base);
    failing_load.body.spm_addr = 24'(0);
    failing_load.body.row_len = 24'(48 * 1024);
    failing_load.expect_status = swap ? STATUS_SLVERR : STATUS_DECERR;

    // A second, later fault must not replace the first error
    u_dram.add_fault(AXI_ADDR_W'(load_base + 8 * 1024), AXI_ADDR_W'(load_base + 8 * 1024 + 7),
                     load_first, "R");
    u_dram.add_fault(AXI_ADDR_W'(load_base + 8 * 1024 + 2 * BYTES * AXI_MAX_BEATS),
                     AXI_ADDR_W'(load_base + 8 * 1024 + 2 * BYTES * AXI_MAX_BEATS), load_second,
                     "R");
    next_load = random_transfer(1'b0, 0, 6, 1);

    store_base = DRAM_JOB_BASE + 7 * DRAM_SLOT;
    failing_store = new_transfer(1'b1);
    failing_store.body.dram_addr = AXI_ADDR_W'(store_base);
    failing_store.body.spm_addr = 24'(2 * SPM_SLOT);
    failing_store.body.row_len = 24'(40 * 1024);
    failing_store.expect_status = swap ? STATUS_DECERR : STATUS_SLVERR;
    u_dram.add_fault(AXI_ADDR_W'(store_base + 6 * 1024), AXI_ADDR_W'(store_base + 6 * 1024),
                     load_second, "W");
    u_dram.add_fault(AXI_ADDR_W'(store_base + 6 * 1024 + 2 * BYTES * AXI_MAX_BEATS),
                     AXI_ADDR_W'(store_base + 6 * 1024 + 2 * BYTES * AXI_MAX_BEATS), load_first,
                     "W");
    next_store = random_transfer(1'b1, 0, 8, 3);
    u_dram.add_fault(AXI_ADDR_W'(DRAM_CMD_FAULT), AXI_ADDR_W'(DRAM_CMD_FAULT + 63), AXI_RESP_DECERR,
                     "R");
    u_dram.add_fault(AXI_ADDR_W'(DRAM_CQ_FAULT_LO), AXI_ADDR_W'(DRAM_CQ_FAULT_HI + 7),
                     AXI_RESP_SLVERR, "W");
    cmd_faults_on = 1'b1;
    watch_lo = load_base;
    watch_hi = load_base + 48 * 1024;
    watch_ar = 0;
    watch_spm_lo = 2 * SPM_SLOT;
    watch_spm_hi = 2 * SPM_SLOT + 40 * 1024;
    watch_spm_reads = 0;
    launch(failing_load);
    launch(next_load);
    launch(failing_store);
    launch(next_store);
    finish_all(200000);
    $display(
        "tb_dma %s: failed load issued %0d of its %0d bursts, %0d job and %0d command error responses",
        NAME, watch_ar, job_bursts, job_errors, cmd_errors);
    if (job_errors < 3) fail("the second fault of a job was never answered");
    else checks++;
    if (cmd_errors < 2) fail("no command transfer met a fault");
    else checks++;
    if (watch_ar >= job_bursts) fail("the failed load kept issuing bursts");
    else checks++;
    $display("tb_dma %s: failed store read %0d of its %0d source words", NAME, watch_spm_reads,
             40 * 1024 / BYTES);
    if (watch_spm_reads >= 40 * 1024 / BYTES) fail("the failed store kept reading its source");
    else checks++;
    cmd_traffic_on = 1'b0;
    wait_idle();
    check_records();
    cmd_faults_on = 1'b0;
    u_dram.clear_faults();
  endtask

  // A failed load whose last word is synthetic while its real words still wait for the
  // scratchpad: 16 bursts in flight when the error arrives, and the one-word 17th after it
  task automatic test_error_tail();
    transfer t;
    longint unsigned base;
    int unsigned length;
    spm_grant_pct  = 15;
    done_ready_pct = 100;
    u_dram.set_latency(60, 60);
    u_dram.set_backpressure(0);
    u_dram.set_reorder(1'b0);
    u_dram.clear_counters();
    base = DRAM_JOB_BASE + 5 * DRAM_SLOT;
    length = 16 * BYTES * AXI_MAX_BEATS + BYTES;
    t = new_transfer(1'b0);
    t.body.dram_addr = AXI_ADDR_W'(base);
    t.body.spm_addr = 24'(0);
    t.body.row_len = 24'(length);
    t.expect_status = STATUS_SLVERR;
    u_dram.add_fault(AXI_ADDR_W'(base), AXI_ADDR_W'(base + 7), AXI_RESP_SLVERR, "R");
    watch_lo = base;
    watch_hi = base + length;
    watch_ar = 0;
    launch(t);
    finish_all(200000);
    $display("tb_dma %s: failed tail load issued %0d of its 17 bursts", NAME, watch_ar);
    if (watch_ar != 16) fail("the failed tail load did not end on one synthetic burst");
    else checks++;
    wait_idle();
    check_records();
    u_dram.clear_faults();
    spm_grant_pct = 100;
  endtask

  // A 40-burst job whose first burst fails, at 80 cycles of latency. Once the error
  // response is in, at most the two bursts already queued may still be requested.
  task automatic test_error_stop(bit is_store, axi_resp_e resp);
    transfer t;
    longint unsigned base;
    int unsigned length;
    int unsigned late;
    spm_grant_pct  = 100;
    done_ready_pct = 100;
    u_dram.set_latency(80, 80);
    u_dram.set_backpressure(0);
    u_dram.set_reorder(1'b0);
    u_dram.clear_counters();
    base = DRAM_JOB_BASE + (is_store ? 7 : 5) * DRAM_SLOT;
    length = 40 * BYTES * AXI_MAX_BEATS;
    t = new_transfer(is_store);
    t.body.dram_addr = AXI_ADDR_W'(base);
    t.body.spm_addr = is_store ? 24'(2 * SPM_SLOT) : 24'(0);
    t.body.row_len = 24'(length);
    t.expect_status = (resp == AXI_RESP_SLVERR) ? STATUS_SLVERR : STATUS_DECERR;
    u_dram.add_fault(AXI_ADDR_W'(base), AXI_ADDR_W'(base + 7), resp, is_store ? "W" : "R");
    watch_lo = base;
    watch_hi = base + length;
    watch_failed = 1'b0;
    watch_late_ar = 0;
    watch_late_aw = 0;
    launch(t);
    finish_all(200000);
    late = is_store ? watch_late_aw : watch_late_ar;
    $display("tb_dma %s: failed %s with %s, requests after its error response: %0d", NAME,
             is_store ? "store" : "load", resp.name(), late);
    if (!watch_failed) fail("the failing job met no error response");
    else if (late > 2) fail("the failed job issued more than two bursts after its error");
    else checks++;
    watch_failed = 1'b0;
    wait_idle();
    check_records();
    u_dram.clear_faults();
  endtask

  // A failing job of 16 to 28 rows of 1 KiB at an odd DRAM offset. The second or third
  // whole 4 KiB page of its range answers with an error.
  function automatic transfer failing_transfer(bit is_store, int unsigned dram_slot,
                                               int unsigned spm_slot, axi_resp_e resp,
                                               output longint unsigned page);
    transfer t;
    t = new_transfer(is_store);
    t.body.dram_addr =
        AXI_ADDR_W'(DRAM_JOB_BASE + dram_slot * DRAM_SLOT + 2 * rnd_range(0, 2047) + 1);
    t.body.spm_addr = 24'(spm_slot * SPM_SLOT + rnd_range(0, 511));
    t.body.row_len = 24'(1024);
    t.body.count1 = 16'(rnd_range(16, 28));
    t.body.dram_stride1 = 32'(1024);
    t.body.spm_stride1 = 24'(1024);
    t.expect_status = (resp == AXI_RESP_SLVERR) ? STATUS_SLVERR : STATUS_DECERR;
    page = ((64'(t.body.dram_addr) + 4095) / 4096 + rnd_range(1, 2)) * 4096;
    return t;
  endfunction

  // A failing store and a failing load under AW, W and AR stalls, random latency and
  // command traffic, each with a good job of the same engine in flight beside it. Once
  // a failed job's first error response is in, at most two of its bursts may still be
  // presented, not counting the cycle right after the response.
  task automatic test_error_stalls(axi_resp_e resp);
    transfer good_load;
    transfer failing_load;
    transfer failing_store;
    transfer good_store;
    longint unsigned load_page;
    longint unsigned store_page;
    real stall_share;
    longint unsigned start_cycle;
    spm_grant_pct  = 60;
    done_ready_pct = 90;
    u_dram.set_backpressure(0);
    u_dram.set_reorder(1'b1);
    u_dram.clear_counters();
    stall_cycles   = 0;
    stalled_cycles = 0;
    stall_on       = 1'b1;
    cmd_traffic_on = 1'b1;

    good_load      = random_transfer(1'b0, 0, 6, 1);
    failing_load   = failing_transfer(1'b0, 5, 0, resp, load_page);
    failing_store  = failing_transfer(1'b1, 7, 2, resp, store_page);
    good_store     = random_transfer(1'b1, 0, 8, 3);
    u_dram.add_fault(AXI_ADDR_W'(load_page), AXI_ADDR_W'(load_page + 4095), resp, "R");
    u_dram.add_fault(AXI_ADDR_W'(store_page), AXI_ADDR_W'(store_page + 4095), resp, "W");
    late_load_lo = failing_load.body.dram_addr;
    late_load_hi = late_load_lo + 1024 * failing_load.body.count1;
    late_store_lo = failing_store.body.dram_addr;
    late_store_hi = late_store_lo + 1024 * failing_store.body.count1;
    load_error_cycle = 0;
    store_error_cycle = 0;
    load_presented = 0;
    store_presented = 0;
    load_late = 0;
    store_late = 0;
    launch(good_load);
    launch(failing_load);
    launch(failing_store);
    launch(good_store);
    start_cycle = cycle_count;
    finish_all(150000);
    stall_on = 1'b0;
    stall_share = real'(stalled_cycles) / real'(stall_cycles);

    $display(
        "tb_dma %s: %s under stalls, %0d cycles with %0.2f of AW, W and AR cycles stalled: failed store presented %0d of %0d bursts after its error response, failed load %0d of %0d",
        NAME, resp.name(), cycle_count - start_cycle, stall_share, store_late, store_presented,
        load_late, load_presented);
    if (stall_share < 0.2 || stall_share > 0.4) begin
      fail($sformatf("stall share %0.2f is not about 30%%", stall_share));
    end else begin
      checks++;
    end
    if (store_error_cycle == 0 || load_error_cycle == 0) begin
      fail("a failing job of the stalled error test met no error response");
    end else begin
      checks++;
    end
    if (store_late > 2) begin
      fail($sformatf("failed store presented %0d bursts after its error response", store_late));
    end else begin
      checks++;
    end
    if (load_late > 2) begin
      fail($sformatf("failed load presented %0d bursts after its error response", load_late));
    end else begin
      checks++;
    end
    late_load_hi   = 0;
    late_store_hi  = 0;
    cmd_traffic_on = 1'b0;
    wait_idle();
    check_records();
    u_dram.clear_faults();
  endtask

  // A 1-byte transpose of 128 x 128 elements in place of a 16 KiB row
  function automatic void make_square_transpose(transfer t);
    t.body.transpose = 1'b1;
    t.body.elem_size_log2 = 2'd0;
    t.body.count1 = 16'd128;
    t.body.row_len = 24'd128;
    t.body.dram_stride1 = 32'd128;
    t.body.spm_stride1 = 24'd128;
  endfunction

  // Reset with traffic in flight, then jobs presented in the first cycle after release.
  // With transposed set, the jobs in flight and those after the reset are 1-byte
  // transposes, so the reset comes in mid-tile.
  task automatic test_reset(bit transposed);
    transfer t;
    spm_grant_pct  = 70;
    done_ready_pct = 90;
    u_dram.set_latency(40, 40);
    u_dram.set_backpressure(10);
    cmd_traffic_on = 1'b1;
    launch(random_transfer(1'b0, 0, 0, 0));
    t = new_transfer(1'b0);
    t.body.dram_addr = AXI_ADDR_W'(DRAM_JOB_BASE + DRAM_SLOT);
    t.body.spm_addr = 24'(SPM_SLOT);
    t.body.row_len = 24'(16 * 1024);
    if (transposed) make_square_transpose(t);
    launch(t);
    t = new_transfer(1'b1);
    t.body.dram_addr = AXI_ADDR_W'(DRAM_JOB_BASE + 2 * DRAM_SLOT);
    t.body.spm_addr = 24'(2 * SPM_SLOT);
    t.body.row_len = 24'(16 * 1024);
    if (transposed) make_square_transpose(t);
    launch(t);
    repeat (rnd_range(150, 400)) @(posedge clk);
    if (!dma_pwr_outstanding || dma_busy != 2'b11) fail("reset test found nothing in flight");
    else checks++;
    cmd_traffic_on = 1'b0;
    active.delete();
    load_queue.delete();
    store_queue.delete();
    #0.3 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    load_dones.delete();
    store_dones.delete();
    record_written.delete();

    // Queued now so that valid is high in the cycle reset is released
    launch(random_transfer(1'b0, transposed ? 1 : 0, 3, 0));
    launch(random_transfer(1'b1, transposed ? 1 : 0, 4, 2));
    #0.3 rst_n = 1'b1;
    finish_all(100000);
    wait_idle();
  endtask

  initial begin
    // An edge on rst_n before the first clock, whatever the start state
    rst_n = 1'b1;
    #0.1 rst_n = 1'b0;
    finished = 1'b0;
    checks = 0;
    errors = 0;
    next_tag = 0;
    interleaved_beats = 0;
    spm_grant_pct = 100;
    done_ready_pct = 100;
    cmd_traffic_on = 1'b0;
    cmd_faults_on = 1'b0;
    cmd_load_job_valid = 1'b0;
    cmd_store_job_valid = 1'b0;
    cmd_dma_rd_req_valid = 1'b0;
    cmd_dma_wr_req_valid = 1'b0;
    cmd_dma_rd_rsp_ready = 1'b0;
    cmd_dma_wr_rsp_ready = 1'b0;
    watch_lo = 0;
    watch_hi = 0;
    stall_on = 1'b0;
    late_load_hi = 0;
    late_store_hi = 0;
    watch_spm_lo = 0;
    watch_spm_hi = 0;
    if (!$value$plusargs("dma_rounds=%d", rounds)) rounds = 6;
    wait (start);
    random_state = (64'(seed) * 64'h9E37_79B9_7F4A_7C15) | 64'h1;
    stall_state  = (64'(seed) * 64'hC2B2_AE3D_27D4_EB4F) | 64'h1;
    u_dram.set_seed(seed);
    u_dram.set_interleave(!$test$plusargs("dram_interleave=0"));
    fill_dram(DRAM_CMD_BASE, 64 * 64);
    apply_reset(4);
    repeat (2) @(posedge clk);

    test_full_rate();
    $display("tb_dma %s: full rate done, %0d checks", NAME, checks);
    test_crossing();
    test_scale_rows();
    test_invalid();
    $display("tb_dma %s: invalid done, %0d checks", NAME, checks);
    test_packing();
    $display("tb_dma %s: packing done, %0d checks", NAME, checks);
    test_transpose();
    test_transpose_tiles();
    test_transpose_overlap();
    test_transpose_rate();
    $display("tb_dma %s: transpose done, %0d checks", NAME, checks);
    test_random(6, 3'b001);
    test_random(rounds, 3'b111);
    $display("tb_dma %s: random done, %0d checks", NAME, checks);
    test_errors(1'b0);
    test_errors(1'b1);
    test_error_tail();
    test_error_stop(1'b1, AXI_RESP_SLVERR);
    test_error_stop(1'b1, AXI_RESP_DECERR);
    test_error_stop(1'b0, AXI_RESP_SLVERR);
    test_error_stop(1'b0, AXI_RESP_DECERR);
    $display("tb_dma %s: errors done, %0d checks", NAME, checks);
    test_reset(1'b0);
    test_reset(1'b1);
    $display("tb_dma %s: reset done, %0d checks", NAME, checks);
    test_random(2, 3'b111);
    $display("tb_dma %s: %0d read beats interleaved with a burst of another ID", NAME,
             interleaved_beats);
    if (u_dram.interleave && interleaved_beats == 0) begin
      fail("the DRAM model never interleaved read data");
    end else begin
      checks++;
    end
    for (int round = 0; round < 5; round++) begin
      test_error_stalls(AXI_RESP_DECERR);
      test_error_stalls(AXI_RESP_SLVERR);
    end
    $display("tb_dma %s: stalled errors done, %0d checks", NAME, checks);
    $display("tb_dma %s: %0d checks, %0d errors, %0d descriptor reads, %0d records", NAME, checks,
             errors, cmd_fetches, cmd_records);
    finished = 1'b1;
  end

endmodule
