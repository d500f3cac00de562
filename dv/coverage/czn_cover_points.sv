// Cover points of the test plan, bound into the design for coverage builds
// The monitors import no package, because a bench without the unit's files still compiles
// them. The bind ports decode the unit's own types in the unit's scope instead. A bind to a
// module that a bench does not contain is ignored.

// Set by the quantizer monitor once a block saturates, read by the GEMM monitor
package czn_cover_pkg;
  bit qnt_saturated = 1'b0;
endpackage

module czn_cover_gemm (
    input logic        clk,
    input logic        rst_n,
    input logic        job_fire,
    input logic [ 2:0] fmt_a,
    input logic [ 2:0] fmt_b,
    input logic        out_bf16,
    input logic        bias_en,
    input logic [15:0] k
);

  covergroup gemm_cg;
    cp_fmt_a: coverpoint fmt_a {
      bins e4m3 = {0}; bins e5m2 = {1}; bins e2m3 = {2}; bins e3m2 = {3}; bins e2m1 = {4};
      bins int8 = {5};
    }
    cp_fmt_b: coverpoint fmt_b {
      bins e4m3 = {0}; bins e5m2 = {1}; bins e2m3 = {2}; bins e3m2 = {3}; bins e2m1 = {4};
      bins int8 = {5};
    }
    cp_out: coverpoint out_bf16 {bins fp32 = {0}; bins bf16 = {1};}
    cp_bias: coverpoint bias_en {bins none = {0}; bins bias = {1};}
    x_format_pair: cross cp_fmt_a, cp_fmt_b;
    x_output_bias: cross cp_out, cp_bias;
  endgroup

  gemm_cg gemm_formats = new;

  always @(posedge clk) begin
    if (rst_n && job_fire) gemm_formats.sample();
  end

  // K edges
  c_gemm_k1 : cover property (@(posedge clk) disable iff (!rst_n) job_fire && k == 16'd1);
  c_gemm_k32 : cover property (@(posedge clk) disable iff (!rst_n) job_fire && k == 16'd32);
  c_gemm_k33 : cover property (@(posedge clk) disable iff (!rst_n) job_fire && k == 16'd33);

  // Jobs queued behind a short one, so its tiles run back to back
  c_gemm_k1_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_fire && k == 16'd1 ##[1:64] job_fire);

  // A GEMM job that starts after the quantizer saturated a block in the same run
  c_gemm_after_qnt_saturation :
  cover property (@(posedge clk) disable iff (!rst_n) job_fire && czn_cover_pkg::qnt_saturated);

endmodule

// Element codes of the last K block that the operand fetch masks. 0x7F and 0xFF are NaN in
// both E4M3 and E5M2, and the format is not known at this point of the fetch.
module czn_cover_k_tail #(
    parameter int unsigned WORDS = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        tail_valid,
    input logic signed [7:0]           tail_word,
    input logic        [4:0]           k_tail,
    input logic        [WORDS-1:0][255:0] rdata
);

  logic nan_past_k;

  always_comb begin
    nan_past_k = 1'b0;
    for (int w = 0; w < WORDS; w++) begin
      if (tail_valid && (tail_word == 8'(w))) begin
        for (int e = 0; e < 32; e++) begin
          if ((e >= int'(k_tail)) && (rdata[w][8*e+:7] == 7'h7F)) begin
            nan_past_k = 1'b1;
          end
        end
      end
    end
  end

  c_nan_code_past_k : cover property (@(posedge clk) disable iff (!rst_n) nan_past_k);

endmodule

// Rounding of the quantizer's first stage, redone without the clamp to see a saturation.
// The field layout follows round_in_t of czn_qnt_block.
module czn_cover_qnt_block #(
    parameter int unsigned LANES   = 32,
    parameter int unsigned SIG_W   = 8,
    parameter int unsigned SHIFT_W = 4,
    parameter int unsigned BASE_W  = 5,
    parameter int unsigned MAG_W   = 9
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                valid,
    input logic                                                nan_scale,
    input logic [                                   MAG_W-1:0] max_code,
    input logic [                                         2:0] mant_bits,
    input logic [LANES-1:0][SIG_W+SHIFT_W+BASE_W+2:0]          elems
);

  localparam int unsigned WIDE_W = 2 * SIG_W + 1;

  logic saturated;

  always_comb begin
    logic [WIDE_W-1:0] wide;
    logic [SIG_W-1:0] kept;
    logic [SIG_W-1:0] sig;
    logic [SHIFT_W-1:0] shift;
    logic [BASE_W-1:0] base;
    logic zero;
    logic sticky;
    logic increment;
    logic [MAG_W+1:0] magnitude;
    saturated = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      {zero, sig, sticky, shift, base} = elems[lane][SIG_W+SHIFT_W+BASE_W+1:0];
      wide = {sig, {(SIG_W + 1) {1'b0}}} >> shift;
      kept = wide[WIDE_W-1-:SIG_W];
      increment = wide[SIG_W] && ((|wide[SIG_W-1:0]) || sticky || kept[0]);
      magnitude = ((MAG_W + 2)'(base) << mant_bits) + (MAG_W + 2)'(kept) +
          (MAG_W + 2)'(increment);
      if (valid && !zero && !nan_scale && (magnitude > (MAG_W + 2)'(max_code))) begin
        saturated = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && saturated) czn_cover_pkg::qnt_saturated <= 1'b1;
  end

  c_qnt_block_saturates : cover property (@(posedge clk) disable iff (!rst_n) saturated);

endmodule

module czn_cover_dpe (
    input logic       clk,
    input logic       rst_n,
    input logic       valid,
    input logic       dual,
    input logic [7:0] a_scale0,
    input logic [7:0] a_scale1,
    input logic [7:0] b_scale
);

  logic [8:0] scale_sum;

  assign scale_sum = a_scale0 + b_scale;

  c_dual_distinct_scales :
  cover property (@(posedge clk) disable iff (!rst_n) valid && dual && a_scale0 != a_scale1);

  // 0xFF is the E8M0 NaN
  c_nan_scale :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid && (a_scale0 == 8'hFF || b_scale == 8'hFF));

  // Combined scale 2^(a + b - 254) above 2^127 or below the FP32 subnormals
  c_scale_above_fp32 :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid && a_scale0 != 8'hFF && b_scale != 8'hFF && scale_sum > 9'd381);
  c_scale_below_fp32 :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid && a_scale0 != 8'hFF && b_scale != 8'hFF && scale_sum < 9'd105);

endmodule

module czn_cover_sem (
    input logic       clk,
    input logic       rst_n,
    input logic       host_write,
    input logic       hardware_moves,
    input logic [7:0] count
);

  logic same_cycle;

  assign same_cycle = host_write && hardware_moves;

  c_sem_host_delta_at_0 :
  cover property (@(posedge clk) disable iff (!rst_n) same_cycle && count == 8'd0);
  c_sem_host_delta_at_1 :
  cover property (@(posedge clk) disable iff (!rst_n) same_cycle && count == 8'd1);
  c_sem_host_delta_at_254 :
  cover property (@(posedge clk) disable iff (!rst_n) same_cycle && count == 8'd254);
  c_sem_host_delta_at_255 :
  cover property (@(posedge clk) disable iff (!rst_n) same_cycle && count == 8'd255);

endmodule

module czn_cover_dispatch #(
    parameter int unsigned RINGS = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic [RINGS-1:0] head_valid,
    input logic [RINGS-1:0] cq_room,
    input logic [RINGS-1:0] halted,
    input logic [RINGS-1:0] taken
);

  logic [RINGS-1:0] full_wait;
  logic [RINGS-1:0] waited_q;

  assign full_wait = head_valid & ~cq_room & ~halted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited_q <= '0;
    end else begin
      waited_q <= (waited_q | full_wait) & ~taken;
    end
  end

  // Case C1
  c_cq_full_wait : cover property (@(posedge clk) disable iff (!rst_n) |full_wait);
  c_cq_full_release : cover property (@(posedge clk) disable iff (!rst_n) |(waited_q & taken));

endmodule

module czn_cover_cmd (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] error_on_halted,
    input logic       fetch_error,
    input logic       fetch_error_behind_wait
);

  // Case C2
  c_second_error_before_resume :
  cover property (@(posedge clk) disable iff (!rst_n) |error_on_halted);

  // Case C3
  c_fetch_error : cover property (@(posedge clk) disable iff (!rst_n) fetch_error);
  c_fetch_error_behind_wait :
  cover property (@(posedge clk) disable iff (!rst_n) fetch_error_behind_wait);

endmodule

module czn_cover_cpl #(
    parameter int unsigned RINGS = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             issue,
    input logic [      1:0] ring,
    input logic             slverr,
    input logic             decerr,
    input logic             ok
);

  logic [RINGS-1:0] failed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_q <= '0;
    end else if (issue && (slverr || decerr)) begin
      failed_q[ring] <= 1'b1;
    end
  end

  c_job_slverr : cover property (@(posedge clk) disable iff (!rst_n) issue && slverr);
  c_job_decerr : cover property (@(posedge clk) disable iff (!rst_n) issue && decerr);

  // Reviews R2 and R11
  c_other_ring_finishes_after_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue && ok && !failed_q[ring] && (failed_q != '0));

endmodule

module czn_cover_axi_reset (
    input logic clk,
    input logic rst_n,
    input logic ar_fire,
    input logic r_last_fire,
    input logic w_fire,
    input logic w_last
);

  logic [7:0] reads_q;
  logic       burst_open_q;
  logic       rst_n_q = 1'b0;

  // The counts are cleared only at the edge after reset is seen, so the cover below still
  // sees the traffic that the reset cut off.
  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
    if (!rst_n) begin
      reads_q <= '0;
      burst_open_q <= 1'b0;
    end else begin
      reads_q <= reads_q + 8'(ar_fire) - 8'(r_last_fire);
      if (w_fire) burst_open_q <= !w_last;
    end
  end

  // Review R1
  c_reset_write_open_reads_out :
  cover property (@(posedge clk) !rst_n && rst_n_q && burst_open_q && reads_q != 8'd0);

endmodule

module czn_cover_store (
    input logic clk,
    input logic rst_n,
    input logic odd_nibble_rejected
);

  // Review R10
  c_fp4_store_odd_nibble_rejected :
  cover property (@(posedge clk) disable iff (!rst_n) odd_nibble_rejected);

endmodule

module czn_cover_pwr (
    input logic clk,
    input logic rst_n,
    input logic request_in_run,
    input logic register_busy,
    input logic judge,
    input logic command_idle,
    input logic quiet
);

  // Review R3
  c_qreq_meets_register_access :
  cover property (@(posedge clk) disable iff (!rst_n) request_in_run && register_busy);

  // Case C4
  c_deny_pending_completion :
  cover property (@(posedge clk) disable iff (!rst_n) judge && !command_idle);
  c_accept : cover property (@(posedge clk) disable iff (!rst_n) judge && quiet);

endmodule

module czn_cover_qch (
    input logic clk,
    input logic rst_n,
    input logic judge,
    input logic quiet,
    input logic matrix_active,
    input logic running,
    input logic stopped,
    input logic register_request
);

  logic gemm_denied_q;
  logic has_run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gemm_denied_q <= 1'b0;
      has_run_q <= 1'b0;
    end else begin
      if (judge && !quiet && matrix_active) gemm_denied_q <= 1'b1;
      if (running) has_run_q <= 1'b1;
    end
  end

  // GEMM in flight at the judgement, then a later accept
  c_qreq_gemm_denied :
  cover property (@(posedge clk) disable iff (!rst_n) judge && !quiet && matrix_active);
  c_qreq_accept_after_gemm_deny :
  cover property (@(posedge clk) disable iff (!rst_n) judge && quiet && gemm_denied_q);

  // A block that left reset is stopped too, so only a stop after a run counts here.
  c_access_while_stopped :
  cover property (@(posedge clk) disable iff (!rst_n) stopped && has_run_q && register_request);

  // Like the AXI reset monitor, these flops are not reset, so that they can see a reset come
  // and go. They start cleared so that a random start is not taken for a reset.
  logic rst_n_q = 1'b0;
  logic stopped_q = 1'b0;
  logic reset_while_stopped_q = 1'b0;

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
    if (rst_n) stopped_q <= stopped && has_run_q;
    if (!rst_n && rst_n_q) reset_while_stopped_q <= stopped_q;
  end

  c_reset_while_stopped : cover property (@(posedge clk) !rst_n && rst_n_q && stopped_q);
  c_access_first_cycle_after_stopped_reset :
  cover property (@(posedge clk) rst_n && !rst_n_q && reset_while_stopped_q && register_request);

endmodule

module czn_cover_r_interleave #(
    parameter int unsigned ID_W = 4
) (
    input logic            clk,
    input logic            rst_n,
    input logic            r_fire,
    input logic            r_last,
    input logic [ID_W-1:0] r_id
);

  logic [2**ID_W-1:0] open_q;
  logic [2**ID_W-1:0] other_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else if (r_fire) begin
      open_q[r_id] <= !r_last;
    end
  end

  always_comb begin
    other_open = open_q;
    other_open[r_id] = 1'b0;
  end

  // A beat of one ID while a burst of another is part-way
  c_r_beats_interleaved :
  cover property (@(posedge clk) disable iff (!rst_n) r_fire && (other_open != '0));

endmodule

module czn_cover_spm_arb #(
    parameter int unsigned PORTS = 10
) (
    input logic             clk,
    input logic             rst_n,
    input logic             arb_enable,
    input logic [PORTS-1:0] req_valid,
    input logic [PORTS-1:0] req_grant,
    input logic             rmw_held
);

  localparam int unsigned WAIT_BOUND = 2 * PORTS - 1;

  logic [PORTS-1:0][7:0] wait_q;
  logic [PORTS-1:0] rmw_seen_q;
  logic [PORTS-1:0] full_wait;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q[p] <= '0;
        rmw_seen_q[p] <= 1'b0;
      end else if (arb_enable && req_valid[p] && !req_grant[p]) begin
        wait_q[p] <= wait_q[p] + 8'd1;
        rmw_seen_q[p] <= rmw_seen_q[p] || rmw_held;
      end else begin
        wait_q[p] <= '0;
        rmw_seen_q[p] <= 1'b0;
      end
    end

    assign full_wait[p] = req_grant[p] && wait_q[p] == 8'(WAIT_BOUND) && rmw_seen_q[p];
  end

  // Review R4
  c_full_wait_behind_rmw : cover property (@(posedge clk) disable iff (!rst_n) |full_wait);

endmodule

// Sparse slots on the grid inputs. opf drives metadata 0 in dense slots and for columns past
// N, so a zero word is never counted as repeated positions or as a pruned position.
module czn_cover_sparse_grid #(
    parameter int unsigned GRID  = 4,
    parameter int unsigned BUS_W = 272
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             valid,
    input logic                             sparse,
    input logic [     2:0]                  fmt_a,
    input logic [     2:0]                  fmt_b,
    input logic [GRID-1:0][BUS_W-1:0]       a_bus,
    input logic [GRID-1:0][BUS_W-1:0]       b_bus,
    input logic [GRID-1:0][      1:0][31:0] b_meta
);

  localparam logic [2:0] E5M2 = 3'd1;
  localparam logic [2:0] E2M1 = 3'd4;
  localparam logic [2:0] INT8 = 3'd5;

  logic int8_pair;
  logic e2m1_pair;
  logic repeated;
  logic [31:0] a_infinite;
  logic [31:0] pruned;

  // The element data leads the bus word, ahead of the two scales
  logic [GRID-1:0][255:0] a_data;
  logic [GRID-1:0][255:0] b_data;

  for (genvar i = 0; i < GRID; i++) begin : g_data
    assign a_data[i] = a_bus[i][BUS_W-1-:256];
    assign b_data[i] = b_bus[i][BUS_W-1-:256];
  end

  assign int8_pair = fmt_a == INT8 || fmt_b == INT8;
  assign e2m1_pair = fmt_a == E2M1 && fmt_b == E2M1;

  // Every A row meets every B column, so the A rows and B halves are searched separately
  always_comb begin
    logic [1:0] first;
    logic [1:0] second;
    logic kept_nonzero;
    first = '0;
    second = '0;
    kept_nonzero = 1'b0;
    repeated = 1'b0;
    a_infinite = '0;
    pruned = '0;
    for (int i = 0; i < GRID; i++) begin
      for (int p = 0; p < 32; p++) begin
        if (fmt_a == E5M2 && a_data[i][8*p+:7] == 7'h7C) a_infinite[p] = 1'b1;
      end
    end
    for (int j = 0; j < GRID; j++) begin
      for (int h = 0; h < 2; h++) begin
        if (b_meta[j][h] != '0) begin
          for (int g = 0; g < 8; g++) begin
            first  = b_meta[j][h][4*g+:2];
            second = b_meta[j][h][4*g+2+:2];
            if (fmt_b == E2M1) begin
              kept_nonzero = b_data[j][128*h+8*g+:8] != '0;
            end else begin
              kept_nonzero = b_data[j][128*h+16*g+:16] != '0;
            end
            if (first == second && kept_nonzero) repeated = 1'b1;
            for (int q = 0; q < 4; q++) begin
              if (2'(q) != first && 2'(q) != second) pruned[4*g+q] = 1'b1;
            end
          end
        end
      end
    end
  end

  // Pair classes
  c_sparse_plain :
  cover property (@(posedge clk) disable iff (!rst_n) valid && sparse && !int8_pair && !e2m1_pair);
  c_sparse_e2m1 :
  cover property (@(posedge clk) disable iff (!rst_n) valid && sparse && e2m1_pair);
  c_sparse_int8 :
  cover property (@(posedge clk) disable iff (!rst_n) valid && sparse && int8_pair);

  // Dense and sparse slots back to back
  c_sparse_after_dense :
  cover property (@(posedge clk) disable iff (!rst_n) valid && !sparse ##1 valid && sparse);
  c_dense_after_sparse :
  cover property (@(posedge clk) disable iff (!rst_n) valid && sparse ##1 valid && !sparse);

  c_sparse_repeated_position :
  cover property (@(posedge clk) disable iff (!rst_n) valid && sparse && repeated);
  c_sparse_a_inf_pruned :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid && sparse && (a_infinite & pruned) != '0);

endmodule

// Kept B elements of the last K block that opf zeroes by the position their metadata names
module czn_cover_sparse_k_tail #(
    parameter int unsigned COLUMNS = 16
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     issue,
    input logic                     tail_block,
    input logic [        4:0]       k_tail,
    input logic [        5:0]       cols,
    input logic [COLUMNS-1:0][31:0] meta
);

  logic masked;

  always_comb begin
    masked = 1'b0;
    for (int c = 0; c < COLUMNS; c++) begin
      for (int e = 0; e < 16; e++) begin
        if (c < int'(cols) && 5'(4 * (e / 2)) + 5'(meta[c][2*e+:2]) >= k_tail) masked = 1'b1;
      end
    end
  end

  c_sparse_kept_past_k :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue && tail_block && k_tail != '0 && masked);

endmodule

// Sparse GEMM jobs as the walker checks them
module czn_cover_sparse_job #(
    parameter int unsigned TILE_COLS = 16
) (
    input logic        clk,
    input logic        rst_n,
    input logic        job_check,
    input logic        sparse,
    input logic        invalid,
    input logic [15:0] n,
    input logic [15:0] meta_stride,
    input logic [15:0] k_blocks
);

  c_sparse_n_partial :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_check && sparse && !invalid && 32'(n) % TILE_COLS != 0);
  c_sparse_meta_stride_short :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_check && sparse && meta_stride < k_blocks);
  c_sparse_meta_stride_odd :
  cover property (@(posedge clk) disable iff (!rst_n) job_check && sparse && meta_stride[0]);

endmodule

// QUANT jobs with pruning as the quantizer takes them
module czn_cover_prune_job (
    input logic        clk,
    input logic        rst_n,
    input logic        job_fire,
    input logic        job_valid,
    input logic        prune,
    input logic        row_en,
    input logic        col_en,
    input logic [15:0] n,
    input logic [15:0] meta_stride
);

  logic [15:0] meta_blocks;

  assign meta_blocks = 16'((32'(n) + 32'd31) >> 5);

  c_prune_rows :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_fire && job_valid && prune && row_en && !col_en);
  c_prune_cols :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_fire && job_valid && prune && !row_en && col_en);
  c_prune_both :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_fire && job_valid && prune && row_en && col_en);
  c_prune_meta_stride_short :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_fire && prune && row_en && meta_stride < meta_blocks);
  c_prune_meta_stride_odd :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_fire && prune && row_en && meta_stride[0]);

endmodule

// Metadata words of pruned rows, with the zero-row word for rows past M
module czn_cover_prune_meta #(
    parameter int unsigned WORD_SEL_W = 2,
    parameter int unsigned COUNT_W    = 6
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  meta_push,
    input logic [WORD_SEL_W-1:0] word,
    input logic [   COUNT_W-1:0] count,
    input logic [         255:0] data
);

  logic pad;

  always_comb begin
    pad = 1'b0;
    for (int slot = 0; slot < 8; slot++) begin
      if (8 * int'(word) + slot >= int'(count) && data[32*slot+:32] == 32'h4444_4444) begin
        pad = 1'b1;
      end
    end
  end

  c_prune_pad_rows :
  cover property (@(posedge clk) disable iff (!rst_n) meta_push && pad);

endmodule


// Bindings

// The walker checks a job in the cycle after it takes it, from its registered body
bind czn_opf_walk czn_cover_gemm u_cover_gemm (
    .clk     (clk),
    .rst_n   (rst_n),
    .job_fire(state_q == WALK_CHECK),
    .fmt_a   (body_q.fmt_a),
    .fmt_b   (body_q.fmt_b),
    .out_bf16(body_q.out_bf16),
    .bias_en (body_q.bias_en),
    .k       (body_q.k)
);

bind czn_opf_fetch czn_cover_k_tail #(
    .WORDS(WORDS)
) u_cover_k_tail (
    .clk       (clk),
    .rst_n     (rst_n),
    .tail_valid(response_valid && (response.kind == KIND_DATA) && response_info.tail_valid &&
                !response_info.half_blocks && block_hit[response_info.tail_block]),
    .tail_word (8'(int'(response_info.tail_block) - int'(response.rel))),
    .k_tail    (response_info.k_tail),
    .rdata     (spm_opf_rsp_rdata)
);

bind czn_qnt_block czn_cover_qnt_block #(
    .LANES  (LANES),
    .SIG_W  (SIG_W),
    .SHIFT_W(SHIFT_W),
    .BASE_W (BASE_W),
    .MAG_W  (MAG_W)
) u_cover_qnt_block (
    .clk      (clk),
    .rst_n    (rst_n),
    .valid    (a_valid_q),
    .nan_scale(a_scale_q == scale_t'(SCALE_NAN)),
    .max_code (fmt_max_code(a_fmt_q)),
    .mant_bits(fmt_mant_bits(a_fmt_q)),
    .elems    (a_elem_q)
);

bind czn_dpe_grid czn_cover_dpe u_cover_dpe (
    .clk     (clk),
    .rst_n   (rst_n),
    .valid   (opf_dpe_ctrl.valid),
    .dual    (grid_decode_ctrl.dual),
    .a_scale0(opf_dpe_a_bus[0].scale0),
    .a_scale1(opf_dpe_a_bus[0].scale1),
    .b_scale (opf_dpe_b_bus[0].scale0)
);

bind czn_cmd_sem czn_cover_sem u_cover_sem (
    .clk           (clk),
    .rst_n         (rst_n),
    .host_write    (regs_sem_write_valid),
    .hardware_moves(hardware[regs_sem_write_index] != $signed(SUM_W'(count_q[regs_sem_write_index]))),
    .count         (count_q[regs_sem_write_index])
);

bind czn_cmd_dispatch czn_cover_dispatch #(
    .RINGS(RINGS)
) u_cover_dispatch (
    .clk       (clk),
    .rst_n     (rst_n),
    .head_valid(fetch_dispatch_valid),
    .cq_room   (cq_room_q),
    .halted    (regs_ring_halted),
    .taken     (taken)
);

bind czn_cmd czn_cover_cmd u_cover_cmd (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .error_on_halted        (u_regs.error_now & u_regs.halted_q),
    .fetch_error            (dma_cmd_rd_rsp_valid && dma_cmd_rd_rsp_ready &&
                             dma_cmd_rd_rsp.resp != czn_pkg::AXI_RESP_OKAY),
    .fetch_error_behind_wait(dma_cmd_rd_rsp_valid && dma_cmd_rd_rsp_ready &&
                             dma_cmd_rd_rsp.resp != czn_pkg::AXI_RESP_OKAY &&
                             fetch_dispatch_valid[dma_cmd_rd_rsp.ring] &&
                             !regs_ring_halted[dma_cmd_rd_rsp.ring] &&
                             !dispatch_sem_take[dma_cmd_rd_rsp.ring])
);

bind czn_cmd_cpl czn_cover_cpl #(
    .RINGS(RINGS)
) u_cover_cpl (
    .clk   (clk),
    .rst_n (rst_n),
    .issue (issue_fire),
    .ring  (issue_q.job.ring),
    .slverr(issue_status == czn_pkg::STATUS_SLVERR),
    .decerr(issue_status == czn_pkg::STATUS_DECERR),
    .ok    (issue_status == czn_pkg::STATUS_OK)
);

bind czn_dma czn_cover_axi_reset u_cover_axi_reset (
    .clk        (clk),
    .rst_n      (rst_n),
    .ar_fire    (m_axi_arvalid && m_axi_arready),
    .r_last_fire(m_axi_rvalid && m_axi_rready && m_axi_rlast),
    .w_fire     (m_axi_wvalid && m_axi_wready),
    .w_last     (m_axi_wlast)
);

bind czn_dma_store czn_cover_store u_cover_store (
    .clk                (clk),
    .rst_n              (rst_n),
    .odd_nibble_rejected(dispatch && job_invalid &&
                         u_decode.body.pack == czn_pkg::PACK_FP4 &&
                         u_decode.body.dram_bit_offset == 3'd4)
);

bind czn_pwr czn_cover_pwr u_cover_pwr (
    .clk           (clk),
    .rst_n         (rst_n),
    .request_in_run(state_q == czn_pwr_pkg::PWR_RUN && !qreq_n_sync),
    .register_busy (cmd_pwr_axil_busy),
    .judge         (judge),
    .command_idle  (cmd_pwr_idle),
    .quiet         (quiet)
);

bind czn_pwr czn_cover_qch u_cover_qch (
    .clk             (clk),
    .rst_n           (rst_n),
    .judge           (judge),
    .quiet           (quiet),
    .matrix_active   (unit_active[czn_pwr_pkg::UNIT_MATRIX]),
    .running         (state_q == czn_pwr_pkg::PWR_RUN),
    .stopped         (state_q == czn_pwr_pkg::PWR_STOPPED),
    .register_request(s_axil_request)
);

bind czn_dma czn_cover_r_interleave #(
    .ID_W(czn_pkg::AXI_ID_W)
) u_cover_r_interleave (
    .clk   (clk),
    .rst_n (rst_n),
    .r_fire(m_axi_rvalid && m_axi_rready),
    .r_last(m_axi_rlast),
    .r_id  (m_axi_rid)
);

bind czn_spm_arb czn_cover_spm_arb #(
    .PORTS(PORTS)
) u_cover_spm_arb (
    .clk       (clk),
    .rst_n     (rst_n),
    .arb_enable(arb_enable),
    .req_valid (req_valid),
    .req_grant (req_grant),
    .rmw_held  (held_q != '0)
);

bind czn_dpe_grid czn_cover_sparse_grid #(
    .GRID (GRID),
    .BUS_W($bits(czn_pkg::opnd_bus_t))
) u_cover_sparse_grid (
    .clk   (clk),
    .rst_n (rst_n),
    .valid (opf_dpe_ctrl.valid),
    .sparse(opf_dpe_ctrl.sparse),
    .fmt_a (opf_dpe_ctrl.fmt_a),
    .fmt_b (opf_dpe_ctrl.fmt_b),
    .a_bus (opf_dpe_a_bus),
    .b_bus (opf_dpe_b_bus),
    .b_meta(opf_dpe_b_meta)
);

bind czn_opf_issue czn_cover_sparse_k_tail #(
    .COLUMNS(2 * ENTRIES)
) u_cover_sparse_k_tail (
    .clk       (clk),
    .rst_n     (rst_n),
    .issue     (issue && chunk.sparse),
    .tail_block(k_tail_block),
    .k_tail    (chunk.k_tail),
    .cols      (chunk.cols),
    .meta      (meta_bits)
);

bind czn_opf_walk czn_cover_sparse_job #(
    .TILE_COLS(4 * GRID)
) u_cover_sparse_job (
    .clk        (clk),
    .rst_n      (rst_n),
    .job_check  (state_q == WALK_CHECK),
    .sparse     (body_q.sparse),
    .invalid    (body_invalid),
    .n          (body_q.n),
    .meta_stride(16'(body_q.meta_stride)),
    .k_blocks   (16'(k_blocks))
);

bind czn_qnt czn_cover_prune_job u_cover_prune_job (
    .clk        (clk),
    .rst_n      (rst_n),
    .job_fire   (job_fire),
    .job_valid  (job_valid),
    .prune      (body.prune),
    .row_en     (body.row_en),
    .col_en     (body.col_en),
    .n          (body.n),
    .meta_stride(16'(body.meta_stride))
);

bind czn_qnt_rows czn_cover_prune_meta #(
    .WORD_SEL_W(WORD_SEL_W),
    .COUNT_W   (czn_qnt_pkg::COUNT_W)
) u_cover_prune_meta (
    .clk      (clk),
    .rst_n    (rst_n),
    .meta_push(meta_push),
    .word     (word_q),
    .count    (meta_count_q),
    .data     (meta_block.data)
);
