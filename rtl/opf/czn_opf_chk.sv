// Assertions for czn_opf
module czn_opf_chk #(
    parameter int unsigned WORDS = 4
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic                                                   cmd_gemm_job_valid,
    input logic                                                   gemm_cmd_job_ready,
    input logic                                                   opf_cmd_done_valid,
    input logic                                                   cmd_opf_done_ready,
    input czn_pkg::job_done_t                                     opf_cmd_done,
    input logic                                                   opf_a_spm_req_valid,
    input logic                                                   spm_opf_a_req_ready,
    input czn_pkg::spm_cmd_t                                      opf_a_spm_req,
    input logic                [                 WORDS-1:0]       opf_a_spm_req_word_en,
    input logic                                                   opf_a_spm_urgent,
    input logic                                                   opf_b_spm_req_valid,
    input logic                                                   spm_opf_b_req_ready,
    input czn_pkg::spm_cmd_t                                      opf_b_spm_req,
    input logic                [                 WORDS-1:0]       opf_b_spm_req_word_en,
    input logic                                                   opf_b_spm_urgent,
    input logic                                                   opf_s_spm_req_valid,
    input czn_pkg::spm_cmd_t                                      opf_s_spm_req,
    input logic                                                   opf_s_spm_urgent,
    input czn_pkg::grid_ctrl_t                                    opf_dpe_ctrl,
    input logic                                                   opf_acc_tile_valid,
    input logic                                                   acc_opf_tile_ready,
    input czn_pkg::acc_tile_t                                     opf_acc_tile,
    input logic                [czn_pkg::TILE_COLS_MAX-1:0][31:0] opf_acc_tile_bias,
    input logic                                                   acc_opf_credit
);
  import czn_pkg::*;

  localparam int unsigned CREDITS = 2;

  logic                  out_of_reset_q;
  logic                  checks_off;
  int                    credits_q;
  logic                  tile_start;
  logic                  tile_end;
  logic                  tile_ended_q;
  logic [TILE_TAG_W-1:0] tile_q;

  assign tile_start = opf_dpe_ctrl.valid && opf_dpe_ctrl.first && opf_dpe_ctrl.slot == 2'd0
      && opf_dpe_ctrl.phase == 2'd0;
  assign tile_end = opf_dpe_ctrl.valid && opf_dpe_ctrl.last && opf_dpe_ctrl.slot == 2'd3
      && (opf_dpe_ctrl.phase == 2'd3
          || !(opf_dpe_ctrl.fmt_a == FMT_INT8 || opf_dpe_ctrl.fmt_b == FMT_INT8));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_ended_q <= 1'b1;
      tile_q <= '1;
    end else if (opf_dpe_ctrl.valid) begin
      tile_ended_q <= tile_end;
      tile_q <= opf_dpe_ctrl.tile;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
      credits_q <= CREDITS;
    end else begin
      out_of_reset_q <= 1'b1;
      credits_q <= credits_q - int'(tile_start) + int'(acc_opf_credit);
    end
  end

  // Multi-cycle properties also end at the first edge after a reset, because a gated
  // clock can stop for the whole reset and Verilator tests disable iff at edges only
  assign checks_off = !rst_n || !out_of_reset_q;

  a_sparse_not_dual :
  assert property (@(posedge clk) disable iff (!rst_n)
      opf_dpe_ctrl.valid |-> !(opf_dpe_ctrl.dual && opf_dpe_ctrl.sparse));

  // Quiet in the first cycle after reset
  a_first_cycle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !out_of_reset_q |-> !gemm_cmd_job_ready && !opf_cmd_done_valid && !opf_a_spm_req_valid
          && !opf_b_spm_req_valid && !opf_s_spm_req_valid && !opf_acc_tile_valid
          && !opf_dpe_ctrl.valid);

  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        gemm_cmd_job_ready,
        opf_cmd_done_valid,
        opf_a_spm_req_valid,
        opf_b_spm_req_valid,
        opf_s_spm_req_valid,
        opf_a_spm_urgent,
        opf_b_spm_urgent,
        opf_s_spm_urgent,
        opf_acc_tile_valid,
        opf_dpe_ctrl.valid
      }
  ));

  // Offers are held until taken (the commands are checked per port)
  a_a_word_en_held :
  assert property (@(posedge clk) disable iff (checks_off)
      opf_a_spm_req_valid && !spm_opf_a_req_ready |=> $stable(
      opf_a_spm_req_word_en
  ));

  a_b_word_en_held :
  assert property (@(posedge clk) disable iff (checks_off)
      opf_b_spm_req_valid && !spm_opf_b_req_ready |=> $stable(
      opf_b_spm_req_word_en
  ));

  a_tile_held :
  assert property (@(posedge clk) disable iff (checks_off)
      opf_acc_tile_valid && !acc_opf_tile_ready
      |=> opf_acc_tile_valid && $stable(
      opf_acc_tile
  ) && $stable(
      opf_acc_tile_bias
  ));

  a_done_held :
  assert property (@(posedge clk) disable iff (checks_off)
      opf_cmd_done_valid && !cmd_opf_done_ready |=> opf_cmd_done_valid && $stable(
      opf_cmd_done
  ));

  // Request shape: A and B read aligned element groups, S one scale word
  for (genvar p = 0; p < 2; p++) begin : g_port
    logic                 valid;
    spm_cmd_t             request;
    logic     [WORDS-1:0] word_en;

    assign valid   = (p == 0) ? opf_a_spm_req_valid : opf_b_spm_req_valid;
    assign request = (p == 0) ? opf_a_spm_req : opf_b_spm_req;
    assign word_en = (p == 0) ? opf_a_spm_req_word_en : opf_b_spm_req_word_en;

    a_request_shape :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid |-> !request.write && word_en != '0 && !request.addr[SPM_WADDR_W-1]
            && request.addr[$clog2(
        WORDS
    )-1:0] == '0);
  end

  a_scale_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      opf_s_spm_req_valid |-> !opf_s_spm_req.write && opf_s_spm_req.addr[SPM_WADDR_W-1]);

  // A tile starts only against a credit, and acc never returns more than it got
  a_tile_credit :
  assert property (@(posedge clk) disable iff (!rst_n) tile_start |-> credits_q > 0);

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) credits_q >= 0 && credits_q <= CREDITS);

  // Tiles run to their end, and each new tile takes the other tile tag
  a_tile_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      opf_dpe_ctrl.valid |-> (tile_ended_q ? tile_start && opf_dpe_ctrl.tile != tile_q
                                           : !tile_start && opf_dpe_ctrl.tile == tile_q));

  a_job_held :
  assert property (@(posedge clk) disable iff (checks_off)
      cmd_gemm_job_valid && !gemm_cmd_job_ready |=> cmd_gemm_job_valid);

  a_dual_formats :
  assert property (@(posedge clk) disable iff (!rst_n)
      opf_dpe_ctrl.valid && opf_dpe_ctrl.dual
      |-> opf_dpe_ctrl.fmt_a == FMT_E2M1 && opf_dpe_ctrl.fmt_b == FMT_E2M1);

endmodule
