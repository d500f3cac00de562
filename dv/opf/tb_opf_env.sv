// Operand fetch of one build against a model of the grid stream it must produce from
// scratchpad contents
module tb_opf_env #(
    parameter czn_pkg::czn_build_e BUILD = czn_pkg::CZN_BUILD_SMALL
);
  import czn_pkg::*;

  localparam int unsigned GRID = build_grid(BUILD);
  localparam int unsigned WORDS = build_opf_port_words(BUILD);
  localparam int unsigned COLS = 2 * GRID;
  localparam int unsigned RANDOM_JOBS = 40;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned SCALE_BASE_WORD = SPM_SCALE_BASE / SPM_WORD_BYTES;
  localparam int unsigned UTIL_K = 512;
  localparam int unsigned UTIL_TARGET_PERCENT = 95;
  // A queue head waits at most this long for its grant, the arbiter's bound with 11 ports
  localparam int unsigned GRANT_WAIT_MAX = 21;
  localparam int unsigned PORTS = 3;
  localparam int unsigned CONTENDED_GRANT_PERCENT = 30;
  localparam int unsigned SPARSE_PERCENT = 40;

  typedef struct {
    grid_ctrl_t ctrl;
    opnd_bus_t  a_bus[GRID];
    opnd_bus_t  b_bus[GRID];
    opnd_meta_t b_meta[GRID];
    logic       a_low_valid[GRID];
    logic       a_high_valid[GRID];
    logic       b_low_valid[GRID];
    logic       b_high_valid[GRID];
  } issue_t;

  typedef struct {
    acc_tile_t   tile;
    logic [31:0] bias[TILE_COLS_MAX];
  } tile_t;

  logic                                  clk;
  logic                                  rst_n;
  int unsigned                           seed;
  int unsigned                           cycle;
  int unsigned                           checks;
  int unsigned                           errors;
  bit                                    done;

  // Scratchpad contents, filled with random words on first touch
  spm_word_t                             memory                [int unsigned];

  // DUT ports
  logic                                  cmd_gemm_job_valid;
  logic                                  gemm_cmd_job_ready;
  job_t                                  cmd_gemm_job;
  logic                                  opf_cmd_done_valid;
  logic                                  cmd_opf_done_ready;
  job_done_t                             opf_cmd_done;
  logic                                  opf_cmd_busy;
  logic        [             15:0]       opf_cmd_macs;
  logic                                  opf_a_spm_req_valid;
  logic                                  spm_opf_a_req_ready;
  spm_cmd_t                              opf_a_spm_req;
  logic        [        WORDS-1:0]       opf_a_spm_req_word_en;
  logic                                  spm_opf_a_grant;
  logic                                  spm_opf_a_rsp_valid;
  spm_word_t   [        WORDS-1:0]       spm_opf_a_rsp_rdata;
  logic                                  opf_a_spm_urgent;
  logic                                  opf_b_spm_req_valid;
  logic                                  spm_opf_b_req_ready;
  spm_cmd_t                              opf_b_spm_req;
  logic        [        WORDS-1:0]       opf_b_spm_req_word_en;
  logic                                  spm_opf_b_grant;
  logic                                  spm_opf_b_rsp_valid;
  spm_word_t   [        WORDS-1:0]       spm_opf_b_rsp_rdata;
  logic                                  opf_b_spm_urgent;
  logic                                  opf_s_spm_req_valid;
  logic                                  spm_opf_s_req_ready;
  spm_cmd_t                              opf_s_spm_req;
  logic                                  spm_opf_s_grant;
  logic                                  spm_opf_s_rsp_valid;
  spm_word_t                             spm_opf_s_rsp_rdata;
  logic                                  opf_s_spm_urgent;
  opnd_bus_t   [         GRID-1:0]       opf_dpe_a_bus;
  opnd_bus_t   [         GRID-1:0]       opf_dpe_b_bus;
  opnd_meta_t  [         GRID-1:0]       opf_dpe_b_meta;
  grid_ctrl_t                            opf_dpe_ctrl;
  logic                                  opf_acc_tile_valid;
  logic                                  acc_opf_tile_ready;
  acc_tile_t                             opf_acc_tile;
  logic        [TILE_COLS_MAX-1:0][31:0] opf_acc_tile_bias;
  logic                                  acc_opf_credit;

  czn_opf #(
      .BUILD(BUILD)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cmd_gemm_job_valid   (cmd_gemm_job_valid),
      .gemm_cmd_job_ready   (gemm_cmd_job_ready),
      .cmd_gemm_job         (cmd_gemm_job),
      .opf_cmd_done_valid   (opf_cmd_done_valid),
      .cmd_opf_done_ready   (cmd_opf_done_ready),
      .opf_cmd_done         (opf_cmd_done),
      .opf_cmd_busy         (opf_cmd_busy),
      .opf_cmd_macs         (opf_cmd_macs),
      .opf_a_spm_req_valid  (opf_a_spm_req_valid),
      .spm_opf_a_req_ready  (spm_opf_a_req_ready),
      .opf_a_spm_req        (opf_a_spm_req),
      .opf_a_spm_req_word_en(opf_a_spm_req_word_en),
      .spm_opf_a_grant      (spm_opf_a_grant),
      .spm_opf_a_rsp_valid  (spm_opf_a_rsp_valid),
      .spm_opf_a_rsp_rdata  (spm_opf_a_rsp_rdata),
      .opf_a_spm_urgent     (opf_a_spm_urgent),
      .opf_b_spm_req_valid  (opf_b_spm_req_valid),
      .spm_opf_b_req_ready  (spm_opf_b_req_ready),
      .opf_b_spm_req        (opf_b_spm_req),
      .opf_b_spm_req_word_en(opf_b_spm_req_word_en),
      .spm_opf_b_grant      (spm_opf_b_grant),
      .spm_opf_b_rsp_valid  (spm_opf_b_rsp_valid),
      .spm_opf_b_rsp_rdata  (spm_opf_b_rsp_rdata),
      .opf_b_spm_urgent     (opf_b_spm_urgent),
      .opf_s_spm_req_valid  (opf_s_spm_req_valid),
      .spm_opf_s_req_ready  (spm_opf_s_req_ready),
      .opf_s_spm_req        (opf_s_spm_req),
      .spm_opf_s_grant      (spm_opf_s_grant),
      .spm_opf_s_rsp_valid  (spm_opf_s_rsp_valid),
      .spm_opf_s_rsp_rdata  (spm_opf_s_rsp_rdata),
      .opf_s_spm_urgent     (opf_s_spm_urgent),
      .opf_dpe_a_bus        (opf_dpe_a_bus),
      .opf_dpe_b_bus        (opf_dpe_b_bus),
      .opf_dpe_b_meta       (opf_dpe_b_meta),
      .opf_dpe_ctrl         (opf_dpe_ctrl),
      .opf_acc_tile_valid   (opf_acc_tile_valid),
      .acc_opf_tile_ready   (acc_opf_tile_ready),
      .opf_acc_tile         (opf_acc_tile),
      .opf_acc_tile_bias    (opf_acc_tile_bias),
      .acc_opf_credit       (acc_opf_credit)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  // Scratchpad model
  function automatic spm_word_t word_at(int unsigned word_addr);
    int unsigned key;
    key = word_addr & 32'hFFFF;
    if (!memory.exists(key)) begin
      spm_word_t value;
      for (int b = 0; b < SPM_WORD_W / 32; b++) begin
        value[32*b+:32] = $urandom;
      end
      memory[key] = value;
    end
    return memory[key];
  endfunction

  function automatic logic [7:0] byte_at(int unsigned byte_addr);
    spm_word_t word;
    word = word_at((byte_addr >> 5) & 32'hFFFF);
    return word[8*(byte_addr%32)+:8];
  endfunction

  // GEMM reads alias within their store: bit 20 is dropped for operands and set for scales
  function automatic logic [7:0] element_byte(int unsigned byte_addr);
    return byte_at(byte_addr & (SPM_SCALE_BASE - 1));
  endfunction

  function automatic logic [7:0] scale_byte(int unsigned byte_addr);
    return byte_at(SPM_SCALE_BASE | (byte_addr & (SPM_SCALE_BASE - 1)));
  endfunction

  // Each port enters a two-entry queue with a registered ready. A queue head is granted at
  // random, within GRANT_WAIT_MAX cycles, and at once while the port's urgency (registered
  // once more, as in the scratchpad) is high. The grant pulse follows in the next cycle and
  // the data SPM_RD_LATENCY cycles after the grant.
  int unsigned port_grant_percent;
  bit          urgency_honoured;
  int unsigned urgent_cycles      [PORTS];

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    typedef struct {
      spm_cmd_t         cmd;
      logic [WORDS-1:0] word_en;
    } entry_t;

    logic                           req_valid;
    spm_cmd_t                       req;
    logic        [       WORDS-1:0] word_en;
    logic                           urgent;
    logic                           ready;
    logic                           grant_pulse;
    logic                           urgent_seen;
    logic        [SPM_RD_LATENCY:0] pending_valid;
    spm_word_t   [       WORDS-1:0] pending_data  [SPM_RD_LATENCY+1];
    entry_t                         queue         [               $];
    int unsigned                    head_wait;
    int unsigned                    requests;
    logic                           held_valid;
    spm_cmd_t                       held_req;
    logic        [       WORDS-1:0] held_word_en;

    if (p == 0) begin : g_a
      assign req_valid = opf_a_spm_req_valid;
      assign req = opf_a_spm_req;
      assign word_en = opf_a_spm_req_word_en;
      assign urgent = opf_a_spm_urgent;
      assign spm_opf_a_req_ready = ready;
      assign spm_opf_a_grant = grant_pulse;
      assign spm_opf_a_rsp_valid = pending_valid[SPM_RD_LATENCY-1];
      assign spm_opf_a_rsp_rdata = pending_data[SPM_RD_LATENCY-1];
    end else if (p == 1) begin : g_b
      assign req_valid = opf_b_spm_req_valid;
      assign req = opf_b_spm_req;
      assign word_en = opf_b_spm_req_word_en;
      assign urgent = opf_b_spm_urgent;
      assign spm_opf_b_req_ready = ready;
      assign spm_opf_b_grant = grant_pulse;
      assign spm_opf_b_rsp_valid = pending_valid[SPM_RD_LATENCY-1];
      assign spm_opf_b_rsp_rdata = pending_data[SPM_RD_LATENCY-1];
    end else begin : g_s
      assign req_valid = opf_s_spm_req_valid;
      assign req = opf_s_spm_req;
      assign word_en = WORDS'(1);
      assign urgent = opf_s_spm_urgent;
      assign spm_opf_s_req_ready = ready;
      assign spm_opf_s_grant = grant_pulse;
      assign spm_opf_s_rsp_valid = pending_valid[SPM_RD_LATENCY-1];
      assign spm_opf_s_rsp_rdata = pending_data[SPM_RD_LATENCY-1][0];
    end

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ready <= 1'b0;
        grant_pulse <= 1'b0;
        urgent_seen <= 1'b0;
        pending_valid <= '0;
        queue.delete();
        head_wait  <= 0;
        requests   <= 0;
        held_valid <= 1'b0;
      end else begin
        spm_word_t [WORDS-1:0] data;
        logic grant;
        int unsigned left;
        data  = '0;
        grant = 1'b0;
        left  = queue.size();

        // Grant of the queue head, which was pushed in an earlier cycle
        if (queue.size() != 0 && (head_wait >= GRANT_WAIT_MAX || $urandom_range(
                99
            ) < port_grant_percent || (urgency_honoured && urgent_seen))) begin
          entry_t head;
          head  = queue.pop_front();
          grant = 1'b1;
          left--;
          for (int w = 0; w < WORDS; w++) begin
            data[w] = head.word_en[w] ?
                word_at(32'(head.cmd.addr) + w) : {SPM_WORD_W / 32{$urandom}};
          end
        end
        head_wait <= (grant || queue.size() == 0) ? 0 : head_wait + 1;

        // Push, checked against the port's rules
        if (req_valid && ready) begin
          entry_t entry;
          checks++;
          requests <= requests + 1;
          entry.cmd = req;
          entry.word_en = word_en;
          queue.push_back(entry);
          left++;
          if (req.write) begin
            fail($sformatf("port %0d: write request", p));
          end
          if (p == 2) begin
            if (!req.addr[SPM_WADDR_W-1]) begin
              fail($sformatf("port S: request at %h outside the scale store", req.addr));
            end
          end else if (req.addr[SPM_WADDR_W-1]) begin
            fail($sformatf("port %0d: request at %h in the scale store", p, req.addr));
          end else if (req.addr % WORDS != 0 || word_en == '0) begin
            fail($sformatf("port %0d: element request at %h words %b", p, req.addr, word_en));
          end
        end

        // An offer stays until it is pushed
        if (held_valid) begin
          checks++;
          if (!req_valid || req !== held_req || (p != 2 && word_en !== held_word_en)) begin
            fail($sformatf("port %0d: offer changed before its push", p));
          end
        end
        held_valid <= req_valid && !ready;
        held_req <= req;
        held_word_en <= word_en;

        ready <= left < 2;
        grant_pulse <= grant;
        urgent_seen <= urgent;
        if (urgent) begin
          urgent_cycles[p]++;
        end
        pending_valid   <= {pending_valid[SPM_RD_LATENCY-1:0], grant};
        pending_data[0] <= data;
        for (int s = 1; s <= SPM_RD_LATENCY; s++) begin
          pending_data[s] <= pending_data[s-1];
        end
      end
    end
  end

  // Expected grid stream and tiles
  issue_t                           expected_issue [$];
  tile_t                            expected_tile  [$];
  job_done_t                        expected_done  [$];
  logic            [TILE_TAG_W-1:0] model_tile_tag;
  longint unsigned                  expected_macs;
  longint unsigned                  counted_macs;

  function automatic logic [255:0] block_bits(int unsigned base, int unsigned row,
                                              int unsigned stride, int unsigned kb, elem_fmt_e fmt,
                                              int unsigned k);
    logic [255:0] bits;
    int unsigned addr;
    int unsigned valid_elems;
    bits = '0;
    valid_elems = (k - 32 * kb >= 32) ? 32 : k - 32 * kb;
    if (fmt == FMT_E2M1) begin
      addr = base + row * stride + 16 * kb;
      for (int b = 0; b < 16; b++) begin
        bits[8*b+:8] = element_byte(addr + b);
      end
      for (int e = 0; e < 32; e++) begin
        if (e >= int'(valid_elems)) bits[4*e+:4] = 4'h0;
      end
    end else begin
      addr = base + row * stride + 32 * kb;
      for (int b = 0; b < 32; b++) begin
        bits[8*b+:8] = element_byte(addr + b);
      end
      for (int e = 0; e < 32; e++) begin
        if (e >= int'(valid_elems)) bits[8*e+:8] = 8'h00;
      end
    end
    return bits;
  endfunction

  // Compressed block kb of B row n, kept element e as byte e (nibble e for E2M1), before masking
  function automatic logic [127:0] compressed_bits(gemm_body_t body, int unsigned row,
                                                   int unsigned kb);
    logic [127:0] bits;
    int unsigned addr;
    bits = '0;
    if (elem_fmt_e'(body.fmt_b) == FMT_E2M1) begin
      addr = body.b_addr + row * body.b_stride + 8 * kb;
      for (int b = 0; b < 8; b++) begin
        bits[8*b+:8] = element_byte(addr + b);
      end
    end else begin
      addr = body.b_addr + row * body.b_stride + 16 * kb;
      for (int b = 0; b < 16; b++) begin
        bits[8*b+:8] = element_byte(addr + b);
      end
    end
    return bits;
  endfunction

  function automatic meta_word_t metadata(gemm_body_t body, int unsigned row, int unsigned kb);
    meta_word_t  word;
    int unsigned addr;
    addr = body.meta_addr + (row / 32) * body.meta_stride * META_STRIDE_UNIT + 128 * kb
        + 4 * (row % 32);
    for (int b = 0; b < 4; b++) begin
      word[8*b+:8] = element_byte(addr + b);
    end
    return word;
  endfunction

  // Kept elements are zeroed when the position their metadata names lies past K
  function automatic logic [127:0] mask_kept(logic [127:0] bits, meta_word_t meta, int unsigned kb,
                                             int unsigned k, elem_fmt_e fmt);
    for (int e = 0; e < SPARSE_KEPT; e++) begin
      int unsigned position;
      position = 32 * kb + 4 * (e / 2) + int'(meta[2*e+:2]);
      if (position >= k) begin
        if (fmt == FMT_E2M1) bits[4*e+:4] = 4'h0;
        else bits[8*e+:8] = 8'h00;
      end
    end
    return bits;
  endfunction

  function automatic bit job_is_valid(gemm_body_t body);
    if (body.fmt_a > 5 || body.fmt_b > 5) return 0;
    if (body.m == 0 || body.n == 0 || body.k == 0) return 0;
    if (body.a_addr % 32 != 0 || body.b_addr % 32 != 0 || body.a_stride % 32 != 0
        || body.b_stride % 32 != 0 || body.a_scale_addr % 32 != 0
        || body.b_scale_addr % 32 != 0 || body.a_scale_stride % 32 != 0
        || body.b_scale_stride % 32 != 0) begin
      return 0;
    end
    if (body.out_bf16) begin
      if (body.c_addr % 2 != 0 || body.c_stride % 2 != 0) return 0;
    end else if (body.c_addr % 4 != 0 || body.c_stride % 4 != 0) begin
      return 0;
    end
    // Bias words are FP32 whatever the output type
    if (body.bias_en && body.bias_addr % 4 != 0) return 0;
    if (body.sparse) begin
      if (body.meta_addr % (2 * META_STRIDE_UNIT) != 0 || (body.meta_addr & SPM_SCALE_BASE) != 0) begin
        return 0;
      end
      if (body.meta_stride % 2 != 0 || body.meta_stride < (body.k + 31) / 32) return 0;
    end
    return 1;
  endfunction

  // Every block the grid should see for one job, in order
  function automatic void expect_job(job_t job);
    gemm_body_t  body;
    elem_fmt_e   fmt_a;
    elem_fmt_e   fmt_b;
    bit          dual;
    bit          sparse;
    bit          int8_pair;
    int unsigned tile_rows;
    int unsigned tile_cols;
    int unsigned k_blocks;
    body = gemm_body_t'(job.desc.body);
    if (!job_is_valid(body)) begin
      expected_done.push_back('{tag: job.tag, status: STATUS_INVALID});
      return;
    end
    fmt_a = elem_fmt_e'(body.fmt_a);
    fmt_b = elem_fmt_e'(body.fmt_b);
    sparse = body.sparse;
    dual = fmt_a == FMT_E2M1 && fmt_b == FMT_E2M1 && !sparse;
    int8_pair = fmt_a == FMT_INT8 || fmt_b == FMT_INT8;
    tile_rows = dual ? 2 * COLS : COLS;
    tile_cols = sparse ? 2 * COLS : COLS;
    k_blocks = (body.k + 31) / 32;
    for (int unsigned m0 = 0; m0 < body.m; m0 += tile_rows) begin
      for (int unsigned n0 = 0; n0 < body.n; n0 += tile_cols) begin
        tile_t tile;
        tile.tile.job_tag = job.tag;
        tile.tile.job_last = (m0 + tile_rows >= body.m) && (n0 + tile_cols >= body.n);
        tile.tile.c_addr = body.c_addr + m0 * body.c_stride + n0 * (body.out_bf16 ? 2 : 4);
        tile.tile.c_stride = body.c_stride;
        tile.tile.rows = 6'((body.m - m0 < tile_rows) ? body.m - m0 : tile_rows);
        tile.tile.cols = 6'((body.n - n0 < tile_cols) ? body.n - n0 : tile_cols);
        tile.tile.out_bf16 = body.out_bf16;
        tile.tile.dual = dual;
        tile.tile.sparse = sparse;
        tile.tile.bias_en = body.bias_en;
        for (int c = 0; c < TILE_COLS_MAX; c++) begin
          tile.bias[c] = '0;
          if (body.bias_en && c < int'(tile.tile.cols)) begin
            for (int b = 0; b < 4; b++) begin
              tile.bias[c][8*b+:8] = element_byte(body.bias_addr + 4 * (n0 + c) + b);
            end
          end
        end
        expected_tile.push_back(tile);

        for (int unsigned kb = 0; kb < k_blocks; kb++) begin
          for (int slot = 0; slot < 4; slot++) begin
            for (int phase = 0; phase < (int8_pair ? 4 : 1); phase++) begin
              issue_t issue;
              issue.ctrl = '0;
              issue.ctrl.valid = 1'b1;
              issue.ctrl.slot = 2'(slot);
              issue.ctrl.phase = 2'(phase);
              issue.ctrl.first = kb == 0;
              issue.ctrl.last = kb == k_blocks - 1;
              issue.ctrl.dual = dual;
              issue.ctrl.sparse = sparse;
              issue.ctrl.fmt_a = fmt_a;
              issue.ctrl.fmt_b = fmt_b;
              issue.ctrl.tile = model_tile_tag;
              for (int i = 0; i < GRID; i++) begin
                int unsigned row;
                int unsigned column;
                row = m0 + 2 * i + slot / 2;
                column = n0 + 2 * i + slot % 2;
                issue.a_bus[i] = '0;
                issue.a_low_valid[i] = row < body.m;
                issue.a_high_valid[i] = dual && row + COLS < body.m;
                if (issue.a_low_valid[i]) begin
                  issue.a_bus[i].data =
                      block_bits(body.a_addr, row, body.a_stride, kb, fmt_a, body.k);
                  issue.a_bus[i].scale0 =
                      scale_byte(body.a_scale_addr + kb * body.a_scale_stride + row);
                end
                if (issue.a_high_valid[i]) begin
                  logic [255:0] upper;
                  upper = block_bits(body.a_addr, row + COLS, body.a_stride, kb, fmt_a, body.k);
                  issue.a_bus[i].data[255:128] = upper[127:0];
                  issue.a_bus[i].scale1 =
                      scale_byte(body.a_scale_addr + kb * body.a_scale_stride + row + COLS);
                end
                issue.b_bus[i] = '0;
                issue.b_meta[i] = '0;
                issue.b_low_valid[i] = column < body.n;
                issue.b_high_valid[i] = sparse && column + COLS < body.n;
                if (!sparse && issue.b_low_valid[i]) begin
                  issue.b_bus[i].data =
                      block_bits(body.b_addr, column, body.b_stride, kb, fmt_b, body.k);
                  issue.b_bus[i].scale0 =
                      scale_byte(body.b_scale_addr + kb * body.b_scale_stride + column);
                end
                if (sparse) begin
                  for (int h = 0; h < 2; h++) begin
                    int unsigned half_column;
                    half_column = column + h * COLS;
                    if (half_column < body.n) begin
                      issue.b_meta[i][h] = metadata(body, half_column, kb);
                      issue.b_bus[i].data[128*h+:128] = mask_kept(
                          compressed_bits(
                              body, half_column, kb
                          ),
                          issue.b_meta[i][h],
                          kb,
                          body.k,
                          fmt_b
                      );
                    end
                  end
                  if (issue.b_low_valid[i]) begin
                    issue.b_bus[i].scale0 =
                        scale_byte(body.b_scale_addr + kb * body.b_scale_stride + column);
                  end
                  if (issue.b_high_valid[i]) begin
                    issue.b_bus[i].scale1 =
                        scale_byte(body.b_scale_addr + kb * body.b_scale_stride + column + COLS);
                  end
                end
              end
              expected_issue.push_back(issue);
              // Dense-equivalent MACs: a sparse slot makes two output columns of 32 products
              if (phase == (int8_pair ? 3 : 0)) begin
                expected_macs += GRID * GRID * BLOCK_ELEMS * ((dual || sparse) ? 2 : 1);
              end
            end
          end
        end
        model_tile_tag = model_tile_tag + 1'b1;
      end
    end
  endfunction

  // Grid stream check; scales of masked rows and columns are free
  int unsigned issued_blocks;
  int unsigned busy_cycles;
  int unsigned resets;
  logic        last_valid;
  logic        last_sparse;
  int unsigned dense_to_sparse;
  int unsigned sparse_to_dense;

  // Mode changes between slots of consecutive cycles
  always @(posedge clk) begin
    last_valid  <= rst_n && opf_dpe_ctrl.valid;
    last_sparse <= opf_dpe_ctrl.sparse;
    if (rst_n && opf_dpe_ctrl.valid && last_valid) begin
      if (opf_dpe_ctrl.sparse && !last_sparse) dense_to_sparse++;
      if (!opf_dpe_ctrl.sparse && last_sparse) sparse_to_dense++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && opf_dpe_ctrl.valid) begin
      issued_blocks++;
      checks++;
      if (expected_issue.size() == 0) begin
        fail($sformatf("unexpected block at cycle %0d", cycle));
      end else begin
        issue_t want;
        want = expected_issue.pop_front();
        if (opf_dpe_ctrl !== want.ctrl) begin
          fail($sformatf("block %0d: ctrl %p, expected %p", issued_blocks, opf_dpe_ctrl, want.ctrl
               ));
        end
        for (int i = 0; i < GRID; i++) begin
          checks++;
          if (opf_dpe_a_bus[i].data !== want.a_bus[i].data
              || (want.a_low_valid[i] && opf_dpe_a_bus[i].scale0 !== want.a_bus[i].scale0)
              || (want.a_high_valid[i] && opf_dpe_a_bus[i].scale1 !== want.a_bus[i].scale1)) begin
            fail($sformatf(
                 "block %0d: A bus %0d is %h/%h/%h, expected %h/%h/%h",
                 issued_blocks,
                 i,
                 opf_dpe_a_bus[i].data,
                 opf_dpe_a_bus[i].scale1,
                 opf_dpe_a_bus[i].scale0,
                 want.a_bus[i].data,
                 want.a_bus[i].scale1,
                 want.a_bus[i].scale0
                 ));
          end
          checks++;
          if (opf_dpe_b_bus[i].data !== want.b_bus[i].data
              || (want.b_low_valid[i] && opf_dpe_b_bus[i].scale0 !== want.b_bus[i].scale0)
              || (want.b_high_valid[i] && opf_dpe_b_bus[i].scale1 !== want.b_bus[i].scale1)) begin
            fail($sformatf(
                 "block %0d: B bus %0d is %h/%h/%h, expected %h/%h/%h",
                 issued_blocks,
                 i,
                 opf_dpe_b_bus[i].data,
                 opf_dpe_b_bus[i].scale1,
                 opf_dpe_b_bus[i].scale0,
                 want.b_bus[i].data,
                 want.b_bus[i].scale1,
                 want.b_bus[i].scale0
                 ));
          end

          // Metadata of columns past N is free, and dense slots carry none
          checks++;
          if ((!want.ctrl.sparse && opf_dpe_b_meta[i] !== '0)
              || (want.b_low_valid[i] && want.ctrl.sparse
                  && opf_dpe_b_meta[i][0] !== want.b_meta[i][0])
              || (want.b_high_valid[i] && opf_dpe_b_meta[i][1] !== want.b_meta[i][1])) begin
            fail($sformatf(
                 "block %0d: B metadata %0d is %h, expected %h",
                 issued_blocks,
                 i,
                 opf_dpe_b_meta[i],
                 want.b_meta[i]
                 ));
          end
        end
      end
    end
  end

  // acc model: takes tiles at random and frees each tile buffer some time after its last block
  int unsigned credits_held;
  int unsigned credit_delay[$];
  int unsigned tile_ready_percent;
  int unsigned tiles_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_opf_tile_ready <= 1'b0;
      acc_opf_credit <= 1'b0;
      credits_held = 2;
      credit_delay.delete();
    end else begin
      acc_opf_tile_ready <= $urandom_range(99) < tile_ready_percent;
      acc_opf_credit <= 1'b0;
      if (credit_delay.size() != 0) begin
        if (credit_delay[0] == 0) begin
          void'(credit_delay.pop_front());
          acc_opf_credit <= 1'b1;
          credits_held++;
        end else begin
          credit_delay[0]--;
        end
      end

      if (opf_acc_tile_valid && acc_opf_tile_ready) begin
        tiles_seen++;
        checks++;
        if (expected_tile.size() == 0) begin
          fail("unexpected tile");
        end else begin
          tile_t want;
          want = expected_tile.pop_front();
          if (opf_acc_tile !== want.tile) begin
            fail($sformatf("tile %0d: %p, expected %p", tiles_seen, opf_acc_tile, want.tile));
          end
          for (int c = 0; c < TILE_COLS_MAX; c++) begin
            if ((c < int'(want.tile.cols) || c >= int'(want.tile.sparse ? 2 * COLS : COLS))
                && opf_acc_tile_bias[c] !== want.bias[c]) begin
              fail($sformatf(
                   "tile %0d: bias %0d is %h, expected %h",
                   tiles_seen,
                   c,
                   opf_acc_tile_bias[c],
                   want.bias[c]
                   ));
            end
          end
        end
      end

      // A tile's first block takes a credit; its last block starts the write-back
      if (opf_dpe_ctrl.valid && opf_dpe_ctrl.first && opf_dpe_ctrl.slot == 0
          && opf_dpe_ctrl.phase == 0) begin
        checks++;
        if (credits_held == 0) begin
          fail("tile started without a credit");
        end else begin
          credits_held--;
        end
      end
      if (opf_dpe_ctrl.valid && opf_dpe_ctrl.last && opf_dpe_ctrl.slot == 3
          && (opf_dpe_ctrl.phase == 3 || !(opf_dpe_ctrl.fmt_a == FMT_INT8
          || opf_dpe_ctrl.fmt_b == FMT_INT8))) begin
        credit_delay.push_back($urandom_range(tile_ready_percent == 100 ? 2 : 40));
      end
    end
  end

  // Done port for invalid jobs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_opf_done_ready <= 1'b0;
    end else begin
      cmd_opf_done_ready <= $urandom_range(1);
      if (opf_cmd_done_valid && cmd_opf_done_ready) begin
        checks++;
        if (expected_done.size() == 0) begin
          fail("unexpected done");
        end else begin
          job_done_t want;
          want = expected_done.pop_front();
          if (opf_cmd_done !== want) begin
            fail($sformatf("done %p, expected %p", opf_cmd_done, want));
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      checks++;
      if (opf_cmd_busy !== opf_dpe_ctrl.valid) begin
        fail($sformatf("busy %b with grid valid %b", opf_cmd_busy, opf_dpe_ctrl.valid));
      end
      counted_macs += opf_cmd_macs;
    end
    if (opf_dpe_ctrl.valid) begin
      busy_cycles++;
    end
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_opf %s: watchdog expired after %0d cycles", BUILD.name(), cycle);
    end
  end

  // Jobs
  function automatic job_t random_job(int unsigned index);
    job_t        job;
    gemm_body_t  body;
    int unsigned row_bytes_a;
    int unsigned row_bytes_b;
    body = '0;
    body.fmt_a = 3'($urandom_range(5));
    body.fmt_b = 3'($urandom_range(5));
    if ($urandom_range(5) == 0) begin
      body.fmt_a = 3'(FMT_E2M1);
      body.fmt_b = 3'(FMT_E2M1);
    end
    body.sparse = $urandom_range(99) < SPARSE_PERCENT;
    body.m = 16'($urandom_range(1, 3 * COLS + 3));
    body.n = 16'($urandom_range(1, (body.sparse ? 4 : 2) * COLS + 3));
    body.k = 16'($urandom_range(1, 10) == 1 ? $urandom_range(1, 40) : $urandom_range(1, 300));
    // Long sparse jobs, whose A rows of a chunk can span three word groups of the port
    if (body.sparse && $urandom_range(3) == 0) begin
      body.k = 16'($urandom_range(400, 640));
    end
    row_bytes_a = (body.fmt_a == FMT_E2M1) ? (body.k + 1) / 2 : body.k;
    row_bytes_b = (body.fmt_b == FMT_E2M1) ? (body.k + 1) / 2 : body.k;
    if (body.sparse) begin
      row_bytes_b = ((body.k + 31) / 32) * ((body.fmt_b == FMT_E2M1) ? 8 : 16);
    end
    body.a_stride = 24'(((row_bytes_a + 31) / 32 + $urandom_range(2)) * 32);
    body.b_stride = 24'(((row_bytes_b + 31) / 32 + $urandom_range(2)) * 32);
    body.a_addr = 24'($urandom_range(0, 2047) * 32);
    body.b_addr = 24'($urandom_range(2048, 4095) * 32);
    body.a_scale_addr = 24'(SPM_SCALE_BASE + $urandom_range(0, 63) * 32);
    body.b_scale_addr = 24'(SPM_SCALE_BASE + $urandom_range(64, 127) * 32);
    body.a_scale_stride = 24'(((body.m + 31) / 32 + $urandom_range(1)) * 32);
    body.b_scale_stride = 24'(((body.n + 31) / 32 + $urandom_range(1)) * 32);
    body.out_bf16 = 1'($urandom);
    body.bias_en = 1'($urandom);
    body.bias_addr = 24'($urandom_range(6000, 7000) * 4);
    body.c_addr = 24'($urandom_range(0, 1000) * 4);
    body.c_stride = 24'(($urandom_range(16, 40)) * 4);
    body.meta_addr = 24'($urandom_range(2048, 3583) * 2 * META_STRIDE_UNIT);
    body.meta_stride = 16'(((body.k + 31) / 32 + 1) / 2 * 2 + 2 * $urandom_range(1));

    // Some jobs start near the end of a store, or name an address past it, and wrap
    if ($urandom_range(5) == 0) begin
      body.a_addr = 24'(SPM_SCALE_BASE - 32 * $urandom_range(1, 64) + SPM_SCALE_BASE * $urandom_range(0, 15));
      body.b_addr = 24'(SPM_SCALE_BASE - 32 * $urandom_range(1, 64) + SPM_SCALE_BASE * $urandom_range(0, 15));
      body.a_scale_addr = 24'(2 * SPM_SCALE_BASE - 32 * $urandom_range(1, 4));
      body.b_scale_addr = 24'(SPM_SCALE_BASE * $urandom_range(1, 15) - 32 * $urandom_range(1, 4));
      body.bias_addr = 24'(SPM_SCALE_BASE * $urandom_range(1, 15) - 4 * $urandom_range(1, 40));
      body.meta_addr = 24'(SPM_SCALE_BASE * (2 * $urandom_range(0, 7) + 1)
          - 2 * META_STRIDE_UNIT * $urandom_range(1, 6));
    end

    // Some jobs break one rule
    if ($urandom_range(7) == 0) begin
      unique case ($urandom_range(
          5
      ))
        0: body.fmt_a = 3'($urandom_range(6, 7));
        1: body.k = '0;
        2: body.a_addr[4:0] = 5'($urandom_range(1, 31));
        3: body.b_scale_stride[3:0] = 4'($urandom_range(1, 15));
        4: body.c_addr[0] = 1'b1;
        default: body.m = '0;
      endcase
    end else if (body.sparse && $urandom_range(5) == 0) begin
      unique case ($urandom_range(
          3
      ))
        0: body.meta_addr[7:0] = 8'($urandom_range(1, 255));
        1: body.meta_addr[20] = 1'b1;
        2: body.meta_stride[0] = 1'b1;
        default: body.meta_stride = 16'($urandom_range((body.k + 31) / 32 - 1));
      endcase
    end

    // Without the flag the metadata fields must be ignored
    if (!body.sparse && $urandom_range(1)) begin
      body.meta_addr   = 24'($urandom);
      body.meta_stride = 16'($urandom_range(1));
    end

    // Some valid jobs get a bias off its 4-byte grid
    if (job_is_valid(body) && $urandom_range(15) == 0) begin
      body.bias_en = 1'b1;
      body.bias_addr[1:0] = 2'(1 + index % 3);
    end

    job = '0;
    job.tag = job_tag_t'(index);
    job.desc.ctrl.opcode = 4'(OP_GEMM);
    job.desc.body = body;
    return job;
  endfunction

  // The job is offered and ready sampled at the falling edge, so the handshake is the rising
  // edge after it. Driving with nonblocking writes from this task lost the valid in one of the
  // two simulators.
  task automatic send_job(job_t job);
    @(negedge clk);
    cmd_gemm_job_valid = 1'b1;
    cmd_gemm_job = job;
    while (!gemm_cmd_job_ready) @(negedge clk);
    @(posedge clk);
    expect_job(job);
    @(negedge clk);
    cmd_gemm_job_valid = 1'b0;
  endtask

  // Everything in flight is abandoned, and the next job is offered as the reset ends
  task automatic reset_in_traffic();
    rst_n <= 1'b0;
    repeat ($urandom_range(1, 3)) @(posedge clk);
    expected_issue.delete();
    expected_tile.delete();
    expected_done.delete();
    model_tile_tag = '0;
    expected_macs  = 0;
    counted_macs   = 0;
    resets++;
    rst_n <= 1'b1;
  endtask

  task automatic wait_idle();
    int unsigned quiet;
    quiet = 0;
    while (quiet < 200) begin
      @(posedge clk);
      if (expected_issue.size() == 0 && expected_tile.size() == 0 && expected_done.size() == 0
          && !opf_dpe_ctrl.valid) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
  endtask

  // One long-K MXFP8 job, timed from its first block to its last. The sparse job has as many
  // tiles, each twice as wide.
  task automatic measure_util(int unsigned index, bit sparse, output int unsigned blocks,
                              output int unsigned cycles, output int unsigned urgent[PORTS],
                              output int unsigned pushes[PORTS]);
    job_t        job;
    gemm_body_t  body;
    int unsigned start_blocks;
    int unsigned start_cycle;
    int unsigned start_urgent [PORTS];
    int unsigned start_pushes [PORTS];
    job = random_job(index);
    body = '0;
    body.fmt_a = 3'(FMT_E4M3);
    body.fmt_b = 3'(FMT_E5M2);
    body.sparse = sparse;
    body.m = 16'(4 * COLS);
    body.n = 16'((sparse ? 8 : 4) * COLS);
    body.k = 16'(UTIL_K);
    body.a_addr = 24'h0;
    body.a_stride = 24'(UTIL_K);
    body.b_addr = 24'h10000;
    body.b_stride = 24'(sparse ? UTIL_K / 2 : UTIL_K);
    body.meta_addr = 24'h40000;
    body.meta_stride = 16'(UTIL_K / BLOCK_ELEMS);
    body.a_scale_addr = 24'(SPM_SCALE_BASE);
    body.a_scale_stride = 24'd32;
    body.b_scale_addr = 24'(SPM_SCALE_BASE + 4096);
    body.b_scale_stride = 24'd32;
    body.c_addr = 24'h20000;
    body.c_stride = 24'(16 * COLS);
    body.bias_en = 1'b1;
    body.bias_addr = 24'h30000;
    job.desc.body = body;
    start_blocks = issued_blocks;
    send_job(job);
    while (issued_blocks == start_blocks) @(posedge clk);
    start_cycle  = cycle;
    start_blocks = issued_blocks;
    start_urgent = urgent_cycles;
    start_pushes = '{g_port[0].requests, g_port[1].requests, g_port[2].requests};
    while (expected_issue.size() != 0) @(posedge clk);
    blocks = issued_blocks - start_blocks;
    cycles = cycle - start_cycle;
    pushes = '{g_port[0].requests, g_port[1].requests, g_port[2].requests};
    for (int p = 0; p < PORTS; p++) begin
      urgent[p] = urgent_cycles[p] - start_urgent[p];
      pushes[p] = pushes[p] - start_pushes[p];
    end
    wait_idle();
  endtask

  // Dense and sparse jobs alternating under prompt grants. The sparse ones are narrow, so their
  // compressed rows are in before the dense tile ahead of them ends.
  task automatic mode_changes(int unsigned index);
    elem_fmt_e sparse_a[4] = '{FMT_E4M3, FMT_E2M1, FMT_INT8, FMT_E4M3};
    elem_fmt_e sparse_b[4] = '{FMT_E2M1, FMT_E2M1, FMT_E5M2, FMT_E5M2};
    for (int unsigned j = 0; j < 8; j++) begin
      job_t job;
      gemm_body_t body;
      body = '0;
      body.sparse = j % 2;
      body.fmt_a = 3'(body.sparse ? sparse_a[j/2] : FMT_E4M3);
      body.fmt_b = 3'(body.sparse ? sparse_b[j/2] : FMT_E5M2);
      body.m = 16'(COLS);
      body.n = 16'(body.sparse ? 3 : COLS);
      body.k = 16'(8 * BLOCK_ELEMS - 5);
      body.a_addr = 24'h0;
      body.b_addr = 24'h8000;
      body.a_stride = 24'(8 * BLOCK_ELEMS);
      body.b_stride = 24'(8 * BLOCK_ELEMS);
      body.a_scale_addr = 24'(SPM_SCALE_BASE);
      body.b_scale_addr = 24'(SPM_SCALE_BASE + 2048);
      body.a_scale_stride = 24'd32;
      body.b_scale_stride = 24'd32;
      body.c_addr = 24'h10000;
      body.c_stride = 24'(8 * COLS);
      body.bias_en = 1'b1;
      body.bias_addr = 24'h18000;
      body.meta_addr = 24'h40000;
      body.meta_stride = 16'd8;
      job = '0;
      job.tag = job_tag_t'(index + j);
      job.desc.ctrl.opcode = 4'(OP_GEMM);
      job.desc.body = body;
      send_job(job);
    end
    wait_idle();
  endtask

  // Each metadata rule broken once, then met exactly, and the fields ignored by a dense job
  task automatic metadata_rules(int unsigned index);
    for (int unsigned j = 0; j < 10; j++) begin
      job_t job;
      gemm_body_t body;
      int unsigned k_blocks;
      job = random_job(index + j);
      body = gemm_body_t'(job.desc.body);
      body.fmt_a = 3'(FMT_E4M3);
      body.fmt_b = 3'(FMT_E4M3);
      body.m = 16'($urandom_range(1, COLS));
      body.n = 16'($urandom_range(1, 2 * COLS));
      body.k = 16'($urandom_range(33, 200));
      body.a_addr = 24'h0;
      body.b_addr = 24'h8000;
      body.a_stride = 24'd256;
      body.b_stride = 24'd128;
      body.a_scale_addr = 24'(SPM_SCALE_BASE);
      body.b_scale_addr = 24'(SPM_SCALE_BASE + 1024);
      body.a_scale_stride = 24'd32;
      body.b_scale_stride = 24'd64;
      body.c_addr = 24'h0;
      body.c_stride = 24'd256;
      body.bias_addr = 24'h10000;
      body.sparse = 1'b1;
      k_blocks = (body.k + 31) / 32;
      body.meta_addr = 24'($urandom_range(256, 511) * 2 * META_STRIDE_UNIT);
      body.meta_stride = 16'((k_blocks + 1) / 2 * 2);
      unique case (j)
        0: body.meta_addr[7:0] = 8'd128;
        1: body.meta_addr[7:0] = 8'($urandom_range(1, 127));
        2: body.meta_addr = 24'(SPM_SCALE_BASE + $urandom_range(0, 255) * 2 * META_STRIDE_UNIT);
        3: body.meta_stride = 16'((k_blocks - 1) / 2 * 2);
        4: body.meta_stride = '0;
        5: body.meta_stride = 16'((k_blocks + 1) / 2 * 2 + 1);
        6: body.meta_stride = 16'hFFFF;
        7: begin
          body.sparse = 1'b0;
          body.meta_addr = 24'(SPM_SCALE_BASE + 7);
          body.meta_stride = 16'd3;
        end
        8: body.meta_addr[23:21] = 3'($urandom_range(1, 7));
        default: body.meta_stride = 16'hFFFE;
      endcase
      job.desc.body = body;
      send_job(job);
    end
    wait_idle();
  endtask

  // Every address of a GEMM wrapping within its store, and the descriptor addresses naming
  // the other store or past both, which still read the store of their operand. The A rows
  // start mid-group, so a full sparse chunk reads each of them in three requests.
  task automatic store_aliases(int unsigned index);
    for (int unsigned j = 0; j < 4; j++) begin
      job_t job;
      gemm_body_t body;
      job = random_job(index + j);
      body = gemm_body_t'(job.desc.body);
      body.sparse = j % 2;
      body.fmt_a = 3'(FMT_E4M3);
      body.fmt_b = 3'(j < 2 ? FMT_E5M2 : FMT_E2M1);
      body.m = 16'(2 * COLS + 1);
      body.n = 16'((body.sparse ? 2 : 1) * COLS + 3);
      body.k = 16'(16 * BLOCK_ELEMS + 7);
      body.a_stride = 24'd576;
      body.b_stride = 24'd576;
      body.a_addr = 24'(SPM_SCALE_BASE * (2 + j) - 5 * 128);
      body.b_addr = 24'(SPM_SCALE_BASE * (5 + j) - 7 * 128);
      body.a_scale_addr = 24'(SPM_SCALE_BASE * (3 + 4 * j) - 64);
      body.b_scale_addr = 24'(SPM_SCALE_BASE * (4 * j) + 32 * (j % 2));
      body.a_scale_stride = 24'd32;
      body.b_scale_stride = 24'd32;
      body.c_addr = 24'h0;
      body.c_stride = 24'd256;
      body.bias_en = 1'b1;
      body.bias_addr = 24'(SPM_SCALE_BASE * (7 + j) - 4 * COLS);
      body.meta_addr = 24'(SPM_SCALE_BASE * (2 * j + 3) - 2 * META_STRIDE_UNIT);
      body.meta_stride = 16'd18;
      job.desc.body = body;
      checks++;
      if (!job_is_valid(body)) begin
        fail($sformatf("store alias job %0d is invalid", j));
      end
      send_job(job);
    end
    wait_idle();
  endtask

  // One job whose outcome the caller takes from the specification, checked against the bench's
  // own rule. A refused job must complete INVALID and reach neither the scratchpad nor the
  // accumulator, and an accepted one must reach the accumulator.
  task automatic send_checked(job_t job, bit refused, string label);
    int unsigned requests_before[PORTS];
    int unsigned blocks_before;
    int unsigned tiles_before;
    int unsigned wait_cycles;

    checks++;
    if (job_is_valid(gemm_body_t'(job.desc.body)) == refused) begin
      fail($sformatf("%s: bench rule disagrees", label));
    end

    requests_before = '{g_port[0].requests, g_port[1].requests, g_port[2].requests};
    blocks_before = issued_blocks;
    tiles_before = tiles_seen;
    send_job(job);
    wait_cycles = 0;
    while (expected_done.size() != 0 && wait_cycles < 2000) begin
      @(posedge clk);
      wait_cycles++;
    end
    checks++;
    if (expected_done.size() != 0) begin
      fail($sformatf("%s: no INVALID done", label));
      expected_done.delete();
    end
    wait_idle();

    checks++;
    if (refused) begin
      if (g_port[0].requests != requests_before[0] || g_port[1].requests != requests_before[1]
          || g_port[2].requests != requests_before[2] || issued_blocks != blocks_before
          || tiles_seen != tiles_before) begin
        fail($sformatf(
             "%s: refused job made %0d/%0d/%0d requests, %0d blocks, %0d tiles",
             label,
             g_port[0].requests - requests_before[0],
             g_port[1].requests - requests_before[1],
             g_port[2].requests - requests_before[2],
             issued_blocks - blocks_before,
             tiles_seen - tiles_before
             ));
      end
    end else if (tiles_seen == tiles_before) begin
      fail($sformatf("%s: accepted job made no tile", label));
    end
  endtask

  // The bias address of every residue mod 4 under both output types, dense and sparse, a
  // disabled bias at 4k + 2, and C address and stride at 4k + 2
  task automatic output_alignment(int unsigned index);
    for (int unsigned j = 0; j < 22; j++) begin
      job_t job;
      gemm_body_t body;
      bit refused;
      job = random_job(index + j);
      body = gemm_body_t'(job.desc.body);
      body.sparse = j[0];
      body.fmt_a = 3'(FMT_E4M3);
      body.fmt_b = 3'(FMT_E5M2);
      body.m = 16'($urandom_range(1, COLS));
      body.n = 16'($urandom_range(1, 2 * COLS));
      body.k = 16'($urandom_range(33, 100));
      body.a_addr = 24'h0;
      body.b_addr = 24'h8000;
      body.a_stride = 24'd128;
      body.b_stride = 24'd128;
      body.a_scale_addr = 24'(SPM_SCALE_BASE);
      body.b_scale_addr = 24'(SPM_SCALE_BASE + 1024);
      body.a_scale_stride = 24'd32;
      body.b_scale_stride = 24'd64;
      body.c_addr = 24'h10000;
      body.c_stride = 24'd256;
      body.meta_addr = 24'h40000;
      body.meta_stride = 16'd4;
      body.out_bf16 = j[1];
      body.bias_en = 1'b1;
      body.bias_addr = 24'($urandom_range(4096, 8191) * 4);
      if (j < 16) begin
        body.bias_addr[1:0] = j[3:2];
        refused = j[3:2] != 2'd0;
      end else if (j < 18) begin
        body.out_bf16 = 1'b1;
        body.bias_en = 1'b0;
        body.bias_addr[1:0] = 2'd2;
        refused = 1'b0;
      end else begin
        body.sparse   = j[1];
        body.out_bf16 = j[0];
        if (j < 20) body.c_addr[1:0] = 2'd2;
        else body.c_stride[1:0] = 2'd2;
        refused = !body.out_bf16;
      end
      job.desc.body = body;
      send_checked(job, refused, $sformatf(
                   "alignment job %0d (bias_addr %h, c_addr %h, c_stride %h, out_bf16 %0d, %s)",
                   j,
                   body.bias_addr,
                   body.c_addr,
                   body.c_stride,
                   body.out_bf16,
                   body.sparse ? "sparse" : "dense"
                   ));
    end
  endtask

  // Rule j of the field table applied to a valid job, with the specification's outcome. Rules
  // below COMMON_RULES apply to dense and sparse jobs, the rest to sparse jobs only.
  localparam int unsigned ALIGNED_FIELDS = 8;
  localparam int unsigned ALIGNED_FIRST = 7;
  localparam int unsigned OUTPUT_FIRST = ALIGNED_FIRST + 5 * ALIGNED_FIELDS;
  localparam int unsigned COMMON_RULES = OUTPUT_FIRST + 8;
  localparam int unsigned SPARSE_RULES = 11;

  function automatic bit break_rule(int unsigned j, inout gemm_body_t body, output string name);
    string aligned_names[ALIGNED_FIELDS] = '{
        "a_addr",
        "a_stride",
        "b_addr",
        "b_stride",
        "a_scale_addr",
        "a_scale_stride",
        "b_scale_addr",
        "b_scale_stride"
    };
    logic [SPM_FIELD_W-1:0] flip;
    int unsigned field;
    int unsigned position;
    int unsigned k_blocks;

    // Format codes and empty dimensions
    if (j < 4) begin
      if (j < 2) body.fmt_a = 3'(6 + j);
      else body.fmt_b = 3'(6 + j % 2);
      name = $sformatf("%s %0d", j < 2 ? "fmt_a" : "fmt_b", j < 2 ? body.fmt_a : body.fmt_b);
      return 1;
    end
    if (j < ALIGNED_FIRST) begin
      unique case (j)
        4: body.m = '0;
        5: body.n = '0;
        default: body.k = '0;
      endcase
      name = j == 4 ? "M = 0" : j == 5 ? "N = 0" : "K = 0";
      return 1;
    end

    // One low bit of a field that must be a multiple of 32
    if (j < OUTPUT_FIRST) begin
      field = (j - ALIGNED_FIRST) / 5;
      position = (j - ALIGNED_FIRST) % 5;
      flip = SPM_FIELD_W'(1) << position;
      unique case (field)
        0: body.a_addr |= flip;
        1: body.a_stride |= flip;
        2: body.b_addr |= flip;
        3: body.b_stride |= flip;
        4: body.a_scale_addr |= flip;
        5: body.a_scale_stride |= flip;
        6: body.b_scale_addr |= flip;
        default: body.b_scale_stride |= flip;
      endcase
      name = $sformatf("%s bit %0d", aligned_names[field], position);
      return 1;
    end

    // C against the output element size. Bit 1 is legal under BF16 output.
    if (j < COMMON_RULES) begin
      field = (j - OUTPUT_FIRST) / 2 % 2;
      position = (j - OUTPUT_FIRST) % 2;
      body.out_bf16 = j >= OUTPUT_FIRST + 4;
      if (field == 0) body.c_addr[position] = 1'b1;
      else body.c_stride[position] = 1'b1;
      name = $sformatf("%s bit %0d, out_bf16 %0d", field == 0 ? "c_addr" : "c_stride", position,
                       body.out_bf16);
      return !body.out_bf16 || position == 0;
    end

    // Metadata of a sparse job
    k_blocks = (body.k + 31) / 32;
    if (j < COMMON_RULES + 8) begin
      position = j - COMMON_RULES;
      body.meta_addr[position] = 1'b1;
      name = $sformatf("meta_addr bit %0d", position);
    end else if (j == COMMON_RULES + 8) begin
      body.meta_addr[20] = 1'b1;
      name = "meta_addr bit 20";
    end else if (j == COMMON_RULES + 9) begin
      body.meta_stride = body.meta_stride + 1'b1;
      name = "meta_stride odd";
    end else begin
      body.meta_stride = 16'((k_blocks + 1) / 2 * 2 - 2);
      name = "meta_stride below ceil(K/32)";
    end
    return 1;
  endfunction

  // Every field rule of a GEMM broken alone, on a dense job and on a sparse one
  task automatic field_rules(int unsigned index);
    for (int unsigned j = 0; j < 2 * COMMON_RULES + SPARSE_RULES; j++) begin
      job_t job;
      gemm_body_t body;
      bit sparse;
      bit refused;
      string name;
      sparse = j >= COMMON_RULES;
      job = random_job(index + j);
      body = gemm_body_t'(job.desc.body);
      body.sparse = sparse;
      body.fmt_a = 3'(FMT_E4M3);
      body.fmt_b = 3'(FMT_E5M2);
      body.m = 16'($urandom_range(1, COLS));
      body.n = 16'($urandom_range(1, 2 * COLS));
      body.k = 16'($urandom_range(65, 128));
      body.a_addr = 24'h0;
      body.b_addr = 24'h8000;
      body.a_stride = 24'd128;
      body.b_stride = 24'd128;
      body.a_scale_addr = 24'(SPM_SCALE_BASE);
      body.b_scale_addr = 24'(SPM_SCALE_BASE + 1024);
      body.a_scale_stride = 24'd32;
      body.b_scale_stride = 24'd64;
      body.c_addr = 24'h10000;
      body.c_stride = 24'd256;
      body.out_bf16 = 1'($urandom);
      body.bias_en = 1'($urandom);
      body.bias_addr = 24'h18000;
      body.meta_addr = 24'h40000;
      body.meta_stride = 16'd4;

      checks++;
      if (!job_is_valid(body)) begin
        fail($sformatf("field rule %0d: base job is invalid", j));
      end
      refused = break_rule(sparse ? j - COMMON_RULES : j, body, name);
      job.desc.body = body;
      send_checked(job, refused, $sformatf(
                   "field rule %0d (%s, %s)", j, name, sparse ? "sparse" : "dense"));
    end
  endtask

  initial begin
    int unsigned util_blocks;
    int unsigned util_cycles;
    int unsigned util_urgent[PORTS];
    int unsigned util_pushes[PORTS];
    int unsigned slow_blocks;
    int unsigned slow_cycles;
    int unsigned slow_urgent[PORTS];
    int unsigned slow_pushes[PORTS];
    int unsigned sparse_blocks;
    int unsigned sparse_cycles;
    int unsigned sparse_urgent[PORTS];
    int unsigned sparse_pushes[PORTS];

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    process::self().srandom(seed * 2 + int'(BUILD));
    done = 1'b0;
    cycle = 0;
    checks = 0;
    errors = 0;
    issued_blocks = 0;
    busy_cycles = 0;
    tiles_seen = 0;
    model_tile_tag = '0;
    expected_macs = 0;
    counted_macs = 0;
    resets = 0;
    dense_to_sparse = 0;
    sparse_to_dense = 0;
    urgent_cycles = '{default: 0};
    port_grant_percent = 70;
    urgency_honoured = 1'b1;
    tile_ready_percent = 60;
    cmd_gemm_job_valid = 1'b0;
    cmd_gemm_job = '0;

    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Random jobs back to back under random grants, slow ones without urgency in the middle
    for (int unsigned j = 0; j < RANDOM_JOBS; j++) begin
      if (j == RANDOM_JOBS / 4) begin
        port_grant_percent = 20;
        urgency_honoured   = 1'b0;
      end
      if (j == RANDOM_JOBS / 3) begin
        repeat ($urandom_range(1, 60)) @(posedge clk);
        reset_in_traffic();
      end
      if (j == RANDOM_JOBS / 2) begin
        port_grant_percent = 100;
        urgency_honoured   = 1'b1;
        tile_ready_percent = 100;
      end
      send_job(random_job(j));
    end
    wait_idle();

    mode_changes(RANDOM_JOBS + 3);
    metadata_rules(RANDOM_JOBS + 11);
    store_aliases(RANDOM_JOBS + 21);
    output_alignment(RANDOM_JOBS + 25);
    field_rules(RANDOM_JOBS + 47);

    // Utilization on a long-K MXFP8 job with prompt grants, checked
    port_grant_percent = 100;
    tile_ready_percent = 100;
    measure_util(RANDOM_JOBS, 1'b0, util_blocks, util_cycles, util_urgent, util_pushes);

    // The same job with slow grants that urgency overrides, reported only
    port_grant_percent = CONTENDED_GRANT_PERCENT;
    urgency_honoured   = 1'b1;
    measure_util(RANDOM_JOBS + 1, 1'b0, slow_blocks, slow_cycles, slow_urgent, slow_pushes);

    // Sparse MXFP8 job at twice the dense MAC rate, with prompt grants
    port_grant_percent = 100;
    measure_util(RANDOM_JOBS + 2, 1'b1, sparse_blocks, sparse_cycles, sparse_urgent, sparse_pushes);

    checks++;
    if (util_blocks * 100 < util_cycles * UTIL_TARGET_PERCENT) begin
      fail($sformatf(
           "grid busy %0d of %0d cycles on K = %0d, below %0d%%",
           util_blocks,
           util_cycles,
           UTIL_K,
           UTIL_TARGET_PERCENT
           ));
    end
    checks++;
    if (sparse_blocks * 100 < sparse_cycles * UTIL_TARGET_PERCENT) begin
      fail($sformatf(
           "sparse grid busy %0d of %0d cycles on K = %0d, below %0d%%",
           sparse_blocks,
           sparse_cycles,
           UTIL_K,
           UTIL_TARGET_PERCENT
           ));
    end
    checks++;
    if (dense_to_sparse == 0 || sparse_to_dense == 0) begin
      fail($sformatf(
           "dense to sparse %0d times, sparse to dense %0d times in consecutive cycles",
           dense_to_sparse,
           sparse_to_dense
           ));
    end
    // With prompt grants the fetch keeps ahead, so no port may turn urgent
    checks++;
    if (util_urgent[0] != 0 || util_urgent[1] != 0 || util_urgent[2] != 0) begin
      fail($sformatf(
           "urgent A %0d B %0d S %0d cycles with prompt grants",
           util_urgent[0],
           util_urgent[1],
           util_urgent[2]
           ));
    end
    checks++;
    if (counted_macs != expected_macs || resets != 1) begin
      fail($sformatf(
           "%0d MACs counted, %0d expected, %0d resets", counted_macs, expected_macs, resets));
    end
    checks++;
    if (expected_issue.size() != 0 || expected_tile.size() != 0 || expected_done.size() != 0) begin
      fail($sformatf(
           "left over: %0d blocks, %0d tiles, %0d done",
           expected_issue.size(),
           expected_tile.size(),
           expected_done.size()
           ));
    end

    $display(
        "tb_opf %s: %0d blocks, %0d tiles, grid busy %0d of %0d cycles on K = %0d, urgent A %0d B %0d S %0d",
        BUILD.name(), issued_blocks, tiles_seen, util_blocks, util_cycles, UTIL_K, util_urgent[0],
        util_urgent[1], util_urgent[2]);
    $display("tb_opf %s: with %0d%% grants, grid busy %0d of %0d cycles, urgent A %0d B %0d S %0d",
             BUILD.name(), CONTENDED_GRANT_PERCENT, slow_blocks, slow_cycles, slow_urgent[0],
             slow_urgent[1], slow_urgent[2]);
    $display(
        "tb_opf %s: sparse grid busy %0d of %0d cycles on K = %0d, urgent A %0d B %0d S %0d, mode changes %0d to sparse %0d to dense",
        BUILD.name(), sparse_blocks, sparse_cycles, UTIL_K, sparse_urgent[0], sparse_urgent[1],
        sparse_urgent[2], dense_to_sparse, sparse_to_dense);
    $display("tb_opf %s: requests A %0d B %0d S %0d dense, A %0d B %0d S %0d sparse", BUILD.name(),
             util_pushes[0], util_pushes[1], util_pushes[2], sparse_pushes[0], sparse_pushes[1],
             sparse_pushes[2]);
    done = 1'b1;
  end

endmodule
