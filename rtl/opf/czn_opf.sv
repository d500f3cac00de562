// Operand fetch unit. A walker cuts each GEMM job into tiles and K chunks, two fetch stages
// (A on its own scratchpad port, B and the bias row on the other) fill double-buffered
// staging, and the issue stage streams the staged blocks to the grid slot by slot. Chunk
// commands reach the three stages through small FIFOs, so the next chunk, tile or job is
// fetched while the grid consumes the current one.
module czn_opf #(
    parameter  czn_pkg::czn_build_e BUILD = czn_pkg::CZN_BUILD_SMALL,
    localparam int unsigned         GRID  = czn_pkg::build_grid(BUILD),
    localparam int unsigned         WORDS = czn_pkg::build_opf_port_words(BUILD)
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    // Jobs
    input  logic                                                   cmd_gemm_job_valid,
    output logic                                                   gemm_cmd_job_ready,
    input  czn_pkg::job_t                                          cmd_gemm_job,
    output logic                                                   opf_cmd_done_valid,
    input  logic                                                   cmd_opf_done_ready,
    output czn_pkg::job_done_t                                     opf_cmd_done,
    output logic                                                   opf_cmd_busy,
    output logic                [                      15:0]       opf_cmd_macs,
    // Scratchpad read ports
    output logic                                                   opf_a_spm_req_valid,
    input  logic                                                   spm_opf_a_req_ready,
    output czn_pkg::spm_cmd_t                                      opf_a_spm_req,
    output logic                [                 WORDS-1:0]       opf_a_spm_req_word_en,
    input  logic                                                   spm_opf_a_rsp_valid,
    input  czn_pkg::spm_word_t  [                 WORDS-1:0]       spm_opf_a_rsp_rdata,
    output logic                                                   opf_b_spm_req_valid,
    input  logic                                                   spm_opf_b_req_ready,
    output czn_pkg::spm_cmd_t                                      opf_b_spm_req,
    output logic                [                 WORDS-1:0]       opf_b_spm_req_word_en,
    input  logic                                                   spm_opf_b_rsp_valid,
    input  czn_pkg::spm_word_t  [                 WORDS-1:0]       spm_opf_b_rsp_rdata,
    // Grid
    output czn_pkg::opnd_bus_t  [                  GRID-1:0]       opf_dpe_a_bus,
    output czn_pkg::opnd_bus_t  [                  GRID-1:0]       opf_dpe_b_bus,
    output czn_pkg::grid_ctrl_t                                    opf_dpe_ctrl,
    // Tiles to acc
    output logic                                                   opf_acc_tile_valid,
    input  logic                                                   acc_opf_tile_ready,
    output czn_pkg::acc_tile_t                                     opf_acc_tile,
    output logic                [czn_pkg::TILE_COLS_MAX-1:0][31:0] opf_acc_tile_bias,
    input  logic                                                   acc_opf_credit
);
  import czn_pkg::*;
  import czn_opf_pkg::*;

  localparam int unsigned CHUNK_BLOCKS = WORDS;
  localparam int unsigned ENTRIES = 2 * GRID;
  localparam int unsigned BIAS_WORDS = ENTRIES * 4 / SPM_WORD_BYTES + 1;
  localparam int unsigned CHUNK_W = $bits(chunk_t);
  localparam int unsigned GROUP_W = $clog2(build_elem_banks(BUILD)) - $clog2(WORDS);
  // The issue queue holds one chunk more than the fetch queues, so the walker can hand the
  // fetch stages the chunk after next while the issue stage still holds two.
  localparam int unsigned FETCH_DEPTH = 2;
  localparam int unsigned ISSUE_DEPTH = 3;

  // Walker
  logic   walk_chunk_valid;
  logic   walk_chunk_ready;
  chunk_t walk_chunk;

  czn_opf_walk #(
      .GRID        (GRID),
      .CHUNK_BLOCKS(CHUNK_BLOCKS)
  ) u_walk (
      .clk               (clk),
      .rst_n             (rst_n),
      .cmd_gemm_job_valid(cmd_gemm_job_valid),
      .gemm_cmd_job_ready(gemm_cmd_job_ready),
      .cmd_gemm_job      (cmd_gemm_job),
      .walk_chunk_valid  (walk_chunk_valid),
      .walk_chunk_ready  (walk_chunk_ready),
      .walk_chunk        (walk_chunk),
      .opf_cmd_done_valid(opf_cmd_done_valid),
      .cmd_opf_done_ready(cmd_opf_done_ready),
      .opf_cmd_done      (opf_cmd_done)
  );

  // Chunk commands to the three stages, pushed together
  logic [2:0]                            chunk_push_ready;
  logic [2:0]                            chunk_pop_valid;
  logic [2:0]                            chunk_pop_ready;
  logic [2:0][              CHUNK_W-1:0] chunk_pop_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0][$clog2(ISSUE_DEPTH+1)-1:0] chunk_level;
  /* verilator lint_on UNUSEDSIGNAL */

  assign walk_chunk_ready = &chunk_push_ready;

  for (genvar q = 0; q < 3; q++) begin : g_chunk_queue
    czn_fifo #(
        .WIDTH(CHUNK_W),
        .DEPTH(q == 2 ? ISSUE_DEPTH : FETCH_DEPTH)
    ) u_chunk_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(walk_chunk_valid && walk_chunk_ready),
        .push_ready(chunk_push_ready[q]),
        .push_data (walk_chunk),
        .pop_valid (chunk_pop_valid[q]),
        .pop_ready (chunk_pop_ready[q]),
        .pop_data  (chunk_pop_data[q]),
        .level     (chunk_level[q])
    );
  end

  // Fetch stages
  logic                                                             stage_release;
  logic      [        1:0]                                          a_stage_full;
  spm_word_t [        1:0][     ENTRIES-1:0][CHUNK_BLOCKS-1:0]      a_stage_data;
  logic      [        1:0][CHUNK_BLOCKS-1:0][     ENTRIES-1:0][7:0] a_stage_scale0;
  logic      [        1:0][CHUNK_BLOCKS-1:0][     ENTRIES-1:0][7:0] a_stage_scale1;
  // A has no bias row and B no second scale
  /* verilator lint_off UNUSEDSIGNAL */
  spm_word_t [        1:0][  BIAS_WORDS-1:0]                        a_stage_bias;
  logic      [        1:0][CHUNK_BLOCKS-1:0][     ENTRIES-1:0][7:0] b_stage_scale1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [        1:0]                                          b_stage_full;
  spm_word_t [        1:0][     ENTRIES-1:0][CHUNK_BLOCKS-1:0]      b_stage_data;
  logic      [        1:0][CHUNK_BLOCKS-1:0][     ENTRIES-1:0][7:0] b_stage_scale0;
  spm_word_t [        1:0][  BIAS_WORDS-1:0]                        b_stage_bias;

  // Bank groups of the row requests. A steers clear of the group at B's port. B steers clear of
  // the group A will show in the next cycle, which is A's next request if A reloads now and its
  // port request otherwise, so no path loops between the two.
  logic                                                             a_next_valid;
  logic      [GROUP_W-1:0]                                          a_next_group;
  logic                                                             a_reload;
  logic                                                             b_port_valid;
  logic      [GROUP_W-1:0]                                          b_port_group;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                             a_port_valid;
  logic      [GROUP_W-1:0]                                          a_port_group;
  logic                                                             b_next_valid;
  logic      [GROUP_W-1:0]                                          b_next_group;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                             b_reload;

  czn_opf_fetch #(
      .GRID        (GRID),
      .WORDS       (WORDS),
      .CHUNK_BLOCKS(CHUNK_BLOCKS),
      .SIDE_A      (1'b1),
      .GROUP_W     (GROUP_W)
  ) u_fetch_a (
      .clk                (clk),
      .rst_n              (rst_n),
      .chunk_valid        (chunk_pop_valid[0]),
      .chunk_ready        (chunk_pop_ready[0]),
      .chunk              (chunk_t'(chunk_pop_data[0])),
      .opf_spm_req_valid  (opf_a_spm_req_valid),
      .spm_opf_req_ready  (spm_opf_a_req_ready),
      .opf_spm_req        (opf_a_spm_req),
      .opf_spm_req_word_en(opf_a_spm_req_word_en),
      .spm_opf_rsp_valid  (spm_opf_a_rsp_valid),
      .spm_opf_rsp_rdata  (spm_opf_a_rsp_rdata),
      .fetch_next_valid   (a_next_valid),
      .fetch_next_group   (a_next_group),
      .fetch_port_valid   (a_port_valid),
      .fetch_port_group   (a_port_group),
      .fetch_reload       (a_reload),
      .other_port_valid   (b_port_valid),
      .other_port_group   (b_port_group),
      .other_next_valid   (1'b0),
      .other_next_group   ('0),
      .other_reload       (b_reload),
      .stage_release      (stage_release),
      .stage_full         (a_stage_full),
      .stage_data         (a_stage_data),
      .stage_scale0       (a_stage_scale0),
      .stage_scale1       (a_stage_scale1),
      .stage_bias         (a_stage_bias)
  );

  czn_opf_fetch #(
      .GRID        (GRID),
      .WORDS       (WORDS),
      .CHUNK_BLOCKS(CHUNK_BLOCKS),
      .SIDE_A      (1'b0),
      .GROUP_W     (GROUP_W)
  ) u_fetch_b (
      .clk                (clk),
      .rst_n              (rst_n),
      .chunk_valid        (chunk_pop_valid[1]),
      .chunk_ready        (chunk_pop_ready[1]),
      .chunk              (chunk_t'(chunk_pop_data[1])),
      .opf_spm_req_valid  (opf_b_spm_req_valid),
      .spm_opf_req_ready  (spm_opf_b_req_ready),
      .opf_spm_req        (opf_b_spm_req),
      .opf_spm_req_word_en(opf_b_spm_req_word_en),
      .spm_opf_rsp_valid  (spm_opf_b_rsp_valid),
      .spm_opf_rsp_rdata  (spm_opf_b_rsp_rdata),
      .fetch_next_valid   (b_next_valid),
      .fetch_next_group   (b_next_group),
      .fetch_port_valid   (b_port_valid),
      .fetch_port_group   (b_port_group),
      .fetch_reload       (b_reload),
      .other_port_valid   (a_port_valid),
      .other_port_group   (a_port_group),
      .other_next_valid   (a_next_valid),
      .other_next_group   (a_next_group),
      .other_reload       (a_reload),
      .stage_release      (stage_release),
      .stage_full         (b_stage_full),
      .stage_data         (b_stage_data),
      .stage_scale0       (b_stage_scale0),
      .stage_scale1       (b_stage_scale1),
      .stage_bias         (b_stage_bias)
  );

  // Issue stage

  czn_opf_issue #(
      .GRID        (GRID),
      .CHUNK_BLOCKS(CHUNK_BLOCKS)
  ) u_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .chunk_valid       (chunk_pop_valid[2]),
      .chunk_ready       (chunk_pop_ready[2]),
      .chunk             (chunk_t'(chunk_pop_data[2])),
      .a_stage_full      (a_stage_full),
      .a_stage_data      (a_stage_data),
      .a_stage_scale0    (a_stage_scale0),
      .a_stage_scale1    (a_stage_scale1),
      .b_stage_full      (b_stage_full),
      .b_stage_data      (b_stage_data),
      .b_stage_scale0    (b_stage_scale0),
      .b_stage_bias      (b_stage_bias),
      .stage_release     (stage_release),
      .opf_dpe_a_bus     (opf_dpe_a_bus),
      .opf_dpe_b_bus     (opf_dpe_b_bus),
      .opf_dpe_ctrl      (opf_dpe_ctrl),
      .opf_acc_tile_valid(opf_acc_tile_valid),
      .acc_opf_tile_ready(acc_opf_tile_ready),
      .opf_acc_tile      (opf_acc_tile),
      .opf_acc_tile_bias (opf_acc_tile_bias),
      .acc_opf_credit    (acc_opf_credit),
      .opf_cmd_busy      (opf_cmd_busy),
      .opf_cmd_macs      (opf_cmd_macs)
  );

endmodule
