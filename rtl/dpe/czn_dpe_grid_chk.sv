// Assertions for the decode and distribution stage of czn_dpe_grid
module czn_dpe_grid_chk
  import czn_dpe_pkg::*;
#(
    parameter int unsigned GRID = 4
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input czn_pkg::grid_ctrl_t                      opf_dpe_ctrl,
    input czn_pkg::opnd_meta_t [GRID-1:0]           opf_dpe_b_meta,
    input dist_ctrl_t          [GRID-1:0]           row_engine_ctrl_d,
    input row_opnd_t           [GRID-1:0]           row_engine_a_d,
    input col_opnd_t           [GRID-1:0]           col_engine_b_d,
    input dist_ctrl_t          [GRID-1:0][GRID-1:0] engine_ctrl_d,
    input row_opnd_t           [GRID-1:0][GRID-1:0] engine_a_d,
    input col_opnd_t           [GRID-1:0][GRID-1:0] engine_b_d
);
  import czn_pkg::*;

  typedef struct packed {
    logic                  valid;
    logic [1:0]            slot;
    logic [1:0]            phase;
    logic                  first;
    logic                  last;
    logic [TILE_TAG_W-1:0] tile;
  } slot_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic slot_t slot_of(dist_ctrl_t ctrl);
    return
    '{
        valid: ctrl.valid,
        slot: ctrl.slot,
        phase: ctrl.phase,
        first: ctrl.first,
        last: ctrl.last,
        tile: ctrl.tile
    }
    ;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Lane selects of a sparse slot: lane 16h+e takes position e of block h, and in MXINT8 pairs
  // lane 16h+4p+q takes position 4*phase+p
  function automatic logic [LANES-1:0][POSITION_W-1:0] lane_selects(opnd_meta_t meta, logic int8,
                                                                    logic [1:0] phase);
    logic [LANES-1:0][POSITION_W-1:0] selects;
    int unsigned kept;
    for (int l = 0; l < LANES; l++) begin
      kept = int8 ? 4 * int'(phase) + (l % HALF_LANES) / 4 : l % HALF_LANES;
      selects[l] = meta[l/HALF_LANES][2*kept+:2];
    end
    return selects;
  endfunction

  // Previous cycle of the control port and of the registers
  slot_t                 issue_q;
  logic                  settled_q;
  row_opnd_t  [GRID-1:0] row_a_q;
  col_opnd_t  [GRID-1:0] col_b_q;
  opnd_meta_t [GRID-1:0] meta_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q   <= '0;
      settled_q <= 1'b0;
    end else begin
      issue_q <= '{
          valid: opf_dpe_ctrl.valid,
          slot: opf_dpe_ctrl.slot,
          phase: opf_dpe_ctrl.phase,
          first: opf_dpe_ctrl.first,
          last: opf_dpe_ctrl.last,
          tile: opf_dpe_ctrl.tile
      };
      settled_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    row_a_q <= row_engine_a_d;
    col_b_q <= col_engine_b_d;
    meta_q  <= opf_dpe_b_meta;
  end

  a_dual_formats :
  assert property (@(posedge clk) disable iff (!rst_n)
      opf_dpe_ctrl.valid && opf_dpe_ctrl.dual
      |-> opf_dpe_ctrl.fmt_a == FMT_E2M1 && opf_dpe_ctrl.fmt_b == FMT_E2M1);

  a_sparse_not_dual :
  assert property (@(posedge clk) disable iff (!rst_n)
      opf_dpe_ctrl.valid |-> !(opf_dpe_ctrl.dual && opf_dpe_ctrl.sparse));

  // The operand fetch drives no metadata in dense slots
  a_dense_meta_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      opf_dpe_ctrl.valid && !opf_dpe_ctrl.sparse |-> opf_dpe_b_meta == '0);

  // A slot issued in one cycle reaches every row in the next
  for (genvar i = 0; i < GRID; i++) begin : g_row
    a_row_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        row_engine_ctrl_d[i].valid == issue_q.valid
        && (!issue_q.valid || slot_of(
        row_engine_ctrl_d[i]
    ) == issue_q))
    else $error("czn_dpe_grid: row %0d control is not the slot issued one cycle earlier", i);

    // Operands change only when a slot is decoded into them
    a_row_operands_on_issue :
    assert property (@(posedge clk) disable iff (!rst_n)
        settled_q && !issue_q.valid |-> row_engine_a_d[i] === row_a_q[i])
    else $error("czn_dpe_grid: row %0d operands changed without a slot", i);

    a_col_operands_on_issue :
    assert property (@(posedge clk) disable iff (!rst_n)
        settled_q && !issue_q.valid |-> col_engine_b_d[i] === col_b_q[i])
    else $error("czn_dpe_grid: column %0d operands changed without a slot", i);

    // Gated groups hold their last value
    a_row_wide_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        settled_q && row_engine_ctrl_d[i].valid && !row_engine_ctrl_d[i].slices[1]
        |-> row_engine_a_d[i].main.shift_high === row_a_q[i].main.shift_high)
    else $error("czn_dpe_grid: row %0d high shift bits toggled in a narrow pair", i);

    a_col_wide_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        settled_q && row_engine_ctrl_d[i].valid && !row_engine_ctrl_d[i].slices[1]
        |-> col_engine_b_d[i].main.shift_high === col_b_q[i].main.shift_high)
    else $error("czn_dpe_grid: column %0d high shift bits toggled in a narrow pair", i);

    a_row_dual_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        settled_q && row_engine_ctrl_d[i].valid && !row_engine_ctrl_d[i].dual
        |-> row_engine_a_d[i].dual === row_a_q[i].dual
            && row_engine_a_d[i].dual_exp === row_a_q[i].dual_exp
            && row_engine_a_d[i].dual_scale_nan === row_a_q[i].dual_scale_nan)
    else $error("czn_dpe_grid: row %0d dual half toggled outside the dual mode", i);

    a_row_special_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        settled_q && row_engine_ctrl_d[i].valid && !row_engine_ctrl_d[i].infinite
        |-> row_engine_a_d[i].main.special === row_a_q[i].main.special)
    else $error("czn_dpe_grid: row %0d element flags toggled without E5M2", i);

    a_col_special_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        settled_q && row_engine_ctrl_d[i].valid && !row_engine_ctrl_d[i].infinite
        |-> col_engine_b_d[i].main.special === col_b_q[i].main.special)
    else $error("czn_dpe_grid: column %0d element flags toggled without E5M2", i);

    // Selects and kept positions travel with the B elements of their slot, and dense slots
    // leave every sparse field of a column as it was
    a_col_lane_selects :
    assert property (@(posedge clk) disable iff (!rst_n)
        row_engine_ctrl_d[0].valid && row_engine_ctrl_d[0].sparse
        |-> col_engine_b_d[i].sparse.lane_select == lane_selects(
        meta_q[i], row_engine_ctrl_d[0].int8, row_engine_ctrl_d[0].phase
    ))
    else $error("czn_dpe_grid: column %0d lane selects do not follow the metadata", i);

    a_col_kept_positions :
    assert property (@(posedge clk) disable iff (!rst_n)
        row_engine_ctrl_d[0].valid && row_engine_ctrl_d[0].sparse && row_engine_ctrl_d[0].infinite
        |-> col_engine_b_d[i].sparse.kept_position == meta_q[i])
    else $error("czn_dpe_grid: column %0d kept positions do not follow the metadata", i);

    a_col_sparse_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        settled_q && row_engine_ctrl_d[i].valid && !row_engine_ctrl_d[i].sparse
        |-> col_engine_b_d[i].sparse === col_b_q[i].sparse)
    else $error("czn_dpe_grid: column %0d sparse fields toggled in a dense slot", i);

    a_col_position_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        settled_q && row_engine_ctrl_d[i].valid && !row_engine_ctrl_d[i].infinite
        |-> col_engine_b_d[i].sparse.kept_position === col_b_q[i].sparse.kept_position)
    else $error("czn_dpe_grid: column %0d kept positions toggled without E5M2", i);

    // Every engine of a row and of a column takes the same registers in the same cycle
    for (genvar j = 0; j < GRID; j++) begin : g_col
      a_engine_operands :
      assert property (@(posedge clk) disable iff (!rst_n)
          engine_ctrl_d[i][j] === row_engine_ctrl_d[i] && engine_a_d[i][j] === row_engine_a_d[i]
          && engine_b_d[i][j] === col_engine_b_d[j])
      else $error("czn_dpe_grid: engine (%0d,%0d) does not see its row and column registers", i, j);

      a_engine_same_slot :
      assert property (@(posedge clk) disable iff (!rst_n)
          engine_ctrl_d[i][j].valid == engine_ctrl_d[0][0].valid
          && (!engine_ctrl_d[0][0].valid
              || slot_of(
          engine_ctrl_d[i][j]
      ) == slot_of(
          engine_ctrl_d[0][0]
      )))
      else $error("czn_dpe_grid: engine (%0d,%0d) sees another slot than engine (0,0)", i, j);
    end
  end

endmodule
