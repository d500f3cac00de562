// Assertions for czn_dpe_engine
module czn_dpe_engine_chk #(
    parameter int unsigned LATENCY = 3,
    parameter int unsigned SLICE_W = 24
) (
    input logic                                             clk,
    input logic                                             rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input czn_dpe_pkg::dist_ctrl_t                          row_engine_ctrl_d,
    /* verilator lint_on UNUSEDSIGNAL */
    input czn_pkg::dpe_result_t    [                   1:0] dpe_acc_result,
    input logic                                             dpe_busy,
    input logic                                             tree_valid,
    input logic                    [                   2:0] tree_slices,
    input logic                    [czn_pkg::DPE_SUM_W-1:0] tree_sum,
    input logic                    [czn_pkg::DPE_SUM_W-1:0] tree_carry,
    input logic                                             final_valid,
    input logic                    [czn_pkg::DPE_SUM_W-1:0] held_sum,
    input logic                    [czn_pkg::DPE_SUM_W-1:0] held_carry,
    input logic                    [                   2:0] final_slices,
    input logic                    [czn_pkg::DPE_SUM_W-1:0] final_total,
    input logic                                             tree_sparse,
    input logic                    [czn_pkg::DPE_SUM_W-1:0] high_tree_sum,
    input logic                    [czn_pkg::DPE_SUM_W-1:0] high_tree_carry,
    input logic                                             final_sparse,
    input logic                    [czn_pkg::DPE_SUM_W-1:0] high_held_sum,
    input logic                    [czn_pkg::DPE_SUM_W-1:0] high_held_carry,
    input logic                    [czn_pkg::DPE_SUM_W-1:0] high_final_total
);
  import czn_pkg::*;

  typedef struct packed {
    logic                  valid;
    logic                  dual;
    logic                  sparse;
    logic [1:0]            slot;
    logic                  first;
    logic                  last;
    logic [TILE_TAG_W-1:0] tile;
  } issue_t;

  issue_t issue;
  issue_t issue_q[LATENCY];
  logic previous_valid_q;
  logic previous_int8_q;
  logic previous_sparse_q;
  logic [1:0] previous_phase_q;
  logic [1:0] previous_slot_q;

  // A block is issued with its last phase
  always_comb begin
    issue.valid = row_engine_ctrl_d.valid && (!row_engine_ctrl_d.int8 || row_engine_ctrl_d.phase == 2'd3);
    issue.dual = row_engine_ctrl_d.valid && row_engine_ctrl_d.dual;
    issue.sparse = issue.valid && row_engine_ctrl_d.sparse;
    issue.slot = row_engine_ctrl_d.slot;
    issue.first = row_engine_ctrl_d.first;
    issue.last = row_engine_ctrl_d.last;
    issue.tile = row_engine_ctrl_d.tile;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < LATENCY; s++) begin
        issue_q[s] <= '0;
      end
      previous_valid_q  <= 1'b0;
      previous_int8_q   <= 1'b0;
      previous_sparse_q <= 1'b0;
      previous_phase_q  <= '0;
      previous_slot_q   <= '0;
    end else begin
      issue_q[0] <= issue;
      for (int s = 1; s < LATENCY; s++) begin
        issue_q[s] <= issue_q[s-1];
      end
      if (row_engine_ctrl_d.valid) begin
        previous_valid_q  <= 1'b1;
        previous_int8_q   <= row_engine_ctrl_d.int8;
        previous_sparse_q <= row_engine_ctrl_d.sparse;
        previous_phase_q  <= row_engine_ctrl_d.phase;
        previous_slot_q   <= row_engine_ctrl_d.slot;
      end
    end
  end

  // Control input
  a_known_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(row_engine_ctrl_d.valid));

  a_dual_not_int8 :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_engine_ctrl_d.valid && row_engine_ctrl_d.dual |-> !row_engine_ctrl_d.int8);

  a_sparse_not_dual :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_engine_ctrl_d.valid |-> !(row_engine_ctrl_d.sparse && row_engine_ctrl_d.dual));

  a_accumulate_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_engine_ctrl_d.valid
      |-> row_engine_ctrl_d.accumulate == (row_engine_ctrl_d.int8 && row_engine_ctrl_d.phase != 2'd0));

  a_int8_phase_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_engine_ctrl_d.valid && row_engine_ctrl_d.int8 && row_engine_ctrl_d.phase != 2'd0
      |-> previous_valid_q && previous_int8_q && previous_slot_q == row_engine_ctrl_d.slot
          && previous_phase_q == row_engine_ctrl_d.phase - 2'd1
          && previous_sparse_q == row_engine_ctrl_d.sparse);

  a_int8_block_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_engine_ctrl_d.valid && row_engine_ctrl_d.int8 && row_engine_ctrl_d.phase == 2'd0 && previous_valid_q
      && previous_int8_q |-> previous_phase_q == 2'd3);

  // Fixed latency with the tag of the issuing block
  a_known_result :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {dpe_acc_result[0].valid, dpe_acc_result[1].valid, dpe_busy}
  ));

  a_result_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      dpe_acc_result[0].valid == issue_q[LATENCY-1].valid
      && dpe_acc_result[1].valid == (issue_q[LATENCY-1].dual || issue_q[LATENCY-1].sparse));

  a_result_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      dpe_acc_result[0].valid |-> dpe_acc_result[0].slot == issue_q[LATENCY-1].slot
          && dpe_acc_result[0].first == issue_q[LATENCY-1].first
          && dpe_acc_result[0].last == issue_q[LATENCY-1].last
          && dpe_acc_result[0].tile == issue_q[LATENCY-1].tile);

  a_pipes_same_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      dpe_acc_result[1].valid |-> dpe_acc_result[0].valid
          && dpe_acc_result[1].slot == dpe_acc_result[0].slot
          && dpe_acc_result[1].first == dpe_acc_result[0].first
          && dpe_acc_result[1].last == dpe_acc_result[0].last
          && dpe_acc_result[1].tile == dpe_acc_result[0].tile);

  // Special values
  for (genvar p = 0; p < 2; p++) begin : g_pipe
    a_flags_exclusive :
    assert property (@(posedge clk) disable iff (!rst_n)
        dpe_acc_result[p].valid |-> !(dpe_acc_result[p].nan && dpe_acc_result[p].infinite)
            && (!dpe_acc_result[p].infinite_neg || dpe_acc_result[p].infinite));

    a_special_sum_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        dpe_acc_result[p].valid && (dpe_acc_result[p].nan || dpe_acc_result[p].infinite)
        |-> dpe_acc_result[p].total == '0);
  end

  // E2M1 has no infinity, so only a sparse second result can be infinite
  a_dual_finite :
  assert property (@(posedge clk) disable iff (!rst_n)
      dpe_acc_result[1].valid && !issue_q[LATENCY-1].sparse |-> !dpe_acc_result[1].infinite);

  // Inactive adder slices stay at zero in the tree and the final adder
  logic [DPE_SUM_W-1:0] tree_inactive;
  logic [DPE_SUM_W-1:0] final_inactive;

  always_comb begin
    for (int b = 0; b < DPE_SUM_W; b++) begin
      tree_inactive[b]  = !tree_slices[b/SLICE_W];
      final_inactive[b] = !final_slices[b/SLICE_W];
    end
  end

  a_tree_slices_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      tree_valid |-> ((tree_sum | tree_carry) & tree_inactive) == '0);

  a_held_slices_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      final_valid |-> ((held_sum | held_carry) & final_inactive) == '0);

  a_final_slices_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      final_valid |-> (final_total & final_inactive) == '0);

  // The upper half's tree and registers in sparse blocks
  a_high_tree_slices_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      tree_valid && tree_sparse |-> ((high_tree_sum | high_tree_carry) & tree_inactive) == '0);

  a_high_held_slices_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      final_valid && final_sparse |-> ((high_held_sum | high_held_carry) & final_inactive) == '0);

  a_high_final_slices_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      final_valid && final_sparse |-> (high_final_total & final_inactive) == '0);

  // A dense block leaves the upper half's registers as they were
  a_high_held_in_dense :
  assert property (@(posedge clk) disable iff (!rst_n) tree_valid && !tree_sparse |=> $stable(
      high_held_sum
  ) && $stable(
      high_held_carry
  ));

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (row_engine_ctrl_d.valid || dpe_acc_result[0].valid) |-> dpe_busy);

endmodule
