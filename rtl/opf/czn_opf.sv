// Operand fetch unit. A walker cuts each GEMM job into tiles and K chunks, three fetch stages
// (A rows on one scratchpad port, B rows and the bias row on another, the scales of both on a
// third) fill double-buffered staging, and the issue stage streams the staged blocks to the grid
// slot by slot. Chunk commands reach the four stages through small FIFOs, so the next chunk,
// tile or job is fetched while the grid consumes the current one.
module czn_opf #(
    parameter czn_pkg::czn_build_e BUILD = czn_pkg::CZN_BUILD_SMALL,
    localparam int unsigned GRID = czn_pkg::build_grid(BUILD),
    localparam int unsigned WORDS = czn_pkg::build_opf_port_words(BUILD),
    // Issues left in the current chunk below which a port whose next buffer still waits on it
    // turns urgent. An MXFP8 fill that nothing holds up ends 19 grid cycles (11 on the small
    // build) before its buffer is wanted, and we keep well under that, so the ports turn urgent
    // only once they have really fallen behind and the DMA keeps more of its rate.
    parameter int unsigned URGENT_CYCLES = 8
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
    input  logic                                                   spm_opf_a_grant,
    input  logic                                                   spm_opf_a_rsp_valid,
    input  czn_pkg::spm_word_t  [                 WORDS-1:0]       spm_opf_a_rsp_rdata,
    output logic                                                   opf_a_spm_urgent,
    output logic                                                   opf_b_spm_req_valid,
    input  logic                                                   spm_opf_b_req_ready,
    output czn_pkg::spm_cmd_t                                      opf_b_spm_req,
    output logic                [                 WORDS-1:0]       opf_b_spm_req_word_en,
    input  logic                                                   spm_opf_b_grant,
    input  logic                                                   spm_opf_b_rsp_valid,
    input  czn_pkg::spm_word_t  [                 WORDS-1:0]       spm_opf_b_rsp_rdata,
    output logic                                                   opf_b_spm_urgent,
    output logic                                                   opf_s_spm_req_valid,
    input  logic                                                   spm_opf_s_req_ready,
    output czn_pkg::spm_cmd_t                                      opf_s_spm_req,
    input  logic                                                   spm_opf_s_grant,
    input  logic                                                   spm_opf_s_rsp_valid,
    input  czn_pkg::spm_word_t                                     spm_opf_s_rsp_rdata,
    output logic                                                   opf_s_spm_urgent,
    // Grid
    output czn_pkg::opnd_bus_t  [                  GRID-1:0]       opf_dpe_a_bus,
    output czn_pkg::opnd_bus_t  [                  GRID-1:0]       opf_dpe_b_bus,
    output czn_pkg::opnd_meta_t [                  GRID-1:0]       opf_dpe_b_meta,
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
  localparam int unsigned STAGE_BLOCKS = 2 * CHUNK_BLOCKS;
  localparam int unsigned ENTRIES = 2 * GRID;
  localparam int unsigned BIAS_WORDS = 2 * ENTRIES * 4 / SPM_WORD_BYTES + 1;
  localparam int unsigned META_STAGE_WORDS = 2 * ENTRIES * SPARSE_META_W / SPM_WORD_W;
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

  // Chunk commands to the four stages, pushed together
  localparam int unsigned QUEUES = 4;
  localparam int unsigned ISSUE_QUEUE = 2;
  localparam int unsigned SCALE_QUEUE = 3;

  logic [QUEUES-1:0]                            chunk_push_ready;
  logic [QUEUES-1:0]                            chunk_pop_valid;
  logic [QUEUES-1:0]                            chunk_pop_ready;
  logic [QUEUES-1:0][              CHUNK_W-1:0] chunk_pop_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [QUEUES-1:0][$clog2(ISSUE_DEPTH+1)-1:0] chunk_level;
  /* verilator lint_on UNUSEDSIGNAL */

  assign walk_chunk_ready = &chunk_push_ready;

  for (genvar q = 0; q < QUEUES; q++) begin : g_chunk_queue
    czn_fifo #(
        .WIDTH(CHUNK_W),
        .DEPTH(q == ISSUE_QUEUE ? ISSUE_DEPTH : FETCH_DEPTH)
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
  logic                                                                 stage_release;
  logic                                                                 need_buffer;
  logic                                                                 need_soon;
  logic      [        1:0]                                              a_stage_full;
  spm_word_t [        1:0][     ENTRIES-1:0][    STAGE_BLOCKS-1:0]      a_stage_data;
  // A has no bias row and no metadata
  /* verilator lint_off UNUSEDSIGNAL */
  spm_word_t [        1:0][  BIAS_WORDS-1:0]                            a_stage_bias;
  spm_word_t [        1:0][STAGE_BLOCKS-1:0][META_STAGE_WORDS-1:0]      a_stage_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [        1:0]                                              b_stage_full;
  spm_word_t [        1:0][     ENTRIES-1:0][    STAGE_BLOCKS-1:0]      b_stage_data;
  spm_word_t [        1:0][  BIAS_WORDS-1:0]                            b_stage_bias;
  spm_word_t [        1:0][STAGE_BLOCKS-1:0][META_STAGE_WORDS-1:0]      b_stage_meta;
  logic      [        1:0]                                              s_stage_full;
  logic      [        1:0][STAGE_BLOCKS-1:0][         ENTRIES-1:0][7:0] a_stage_scale0;
  logic      [        1:0][STAGE_BLOCKS-1:0][         ENTRIES-1:0][7:0] a_stage_scale1;
  logic      [        1:0][STAGE_BLOCKS-1:0][         ENTRIES-1:0][7:0] b_stage_scale0;
  logic      [        1:0][STAGE_BLOCKS-1:0][         ENTRIES-1:0][7:0] b_stage_scale1;

  // Bank groups of the row requests at the two ports. Each side steers clear of the other's
  // registered request, so no path runs from one port's ready into the other's choice.
  logic                                                                 a_port_valid;
  logic      [GROUP_W-1:0]                                              a_port_group;
  logic                                                                 b_port_valid;
  logic      [GROUP_W-1:0]                                              b_port_group;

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
      .spm_opf_grant      (spm_opf_a_grant),
      .spm_opf_rsp_valid  (spm_opf_a_rsp_valid),
      .spm_opf_rsp_rdata  (spm_opf_a_rsp_rdata),
      .opf_spm_urgent     (opf_a_spm_urgent),
      .fetch_port_valid   (a_port_valid),
      .fetch_port_group   (a_port_group),
      .other_port_valid   (b_port_valid),
      .other_port_group   (b_port_group),
      .need_buffer        (need_buffer),
      .need_soon          (need_soon),
      .stage_release      (stage_release),
      .stage_full         (a_stage_full),
      .stage_data         (a_stage_data),
      .stage_bias         (a_stage_bias),
      .stage_meta         (a_stage_meta)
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
      .spm_opf_grant      (spm_opf_b_grant),
      .spm_opf_rsp_valid  (spm_opf_b_rsp_valid),
      .spm_opf_rsp_rdata  (spm_opf_b_rsp_rdata),
      .opf_spm_urgent     (opf_b_spm_urgent),
      .fetch_port_valid   (b_port_valid),
      .fetch_port_group   (b_port_group),
      .other_port_valid   (a_port_valid),
      .other_port_group   (a_port_group),
      .need_buffer        (need_buffer),
      .need_soon          (need_soon),
      .stage_release      (stage_release),
      .stage_full         (b_stage_full),
      .stage_data         (b_stage_data),
      .stage_bias         (b_stage_bias),
      .stage_meta         (b_stage_meta)
  );

  czn_opf_scale #(
      .GRID        (GRID),
      .CHUNK_BLOCKS(CHUNK_BLOCKS)
  ) u_scale (
      .clk                (clk),
      .rst_n              (rst_n),
      .chunk_valid        (chunk_pop_valid[SCALE_QUEUE]),
      .chunk_ready        (chunk_pop_ready[SCALE_QUEUE]),
      .chunk              (chunk_t'(chunk_pop_data[SCALE_QUEUE])),
      .opf_s_spm_req_valid(opf_s_spm_req_valid),
      .spm_opf_s_req_ready(spm_opf_s_req_ready),
      .opf_s_spm_req      (opf_s_spm_req),
      .spm_opf_s_grant    (spm_opf_s_grant),
      .spm_opf_s_rsp_valid(spm_opf_s_rsp_valid),
      .spm_opf_s_rsp_rdata(spm_opf_s_rsp_rdata),
      .opf_s_spm_urgent   (opf_s_spm_urgent),
      .need_buffer        (need_buffer),
      .need_soon          (need_soon),
      .stage_release      (stage_release),
      .stage_full         (s_stage_full),
      .a_stage_scale0     (a_stage_scale0),
      .a_stage_scale1     (a_stage_scale1),
      .b_stage_scale0     (b_stage_scale0),
      .b_stage_scale1     (b_stage_scale1)
  );

  // Issue stage

  czn_opf_issue #(
      .GRID         (GRID),
      .CHUNK_BLOCKS (CHUNK_BLOCKS),
      .URGENT_CYCLES(URGENT_CYCLES)
  ) u_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .chunk_valid       (chunk_pop_valid[ISSUE_QUEUE]),
      .chunk_ready       (chunk_pop_ready[ISSUE_QUEUE]),
      .chunk             (chunk_t'(chunk_pop_data[ISSUE_QUEUE])),
      .a_stage_full      (a_stage_full),
      .a_stage_data      (a_stage_data),
      .a_stage_scale0    (a_stage_scale0),
      .a_stage_scale1    (a_stage_scale1),
      .b_stage_full      (b_stage_full),
      .b_stage_data      (b_stage_data),
      .b_stage_scale0    (b_stage_scale0),
      .b_stage_scale1    (b_stage_scale1),
      .b_stage_bias      (b_stage_bias),
      .b_stage_meta      (b_stage_meta),
      .s_stage_full      (s_stage_full),
      .stage_release     (stage_release),
      .need_buffer       (need_buffer),
      .need_soon         (need_soon),
      .opf_dpe_a_bus     (opf_dpe_a_bus),
      .opf_dpe_b_bus     (opf_dpe_b_bus),
      .opf_dpe_b_meta    (opf_dpe_b_meta),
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
