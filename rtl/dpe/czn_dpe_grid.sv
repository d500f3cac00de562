// Grid of dot-product engines. Each A bus is decoded once for its grid row and each B bus
// once for its column, into registers that feed only the engines of that row or column.
// The shared control is decoded once and registered per row, so every engine sees the
// same slot in the same cycle and no net reaches more than one row of engines.
module czn_dpe_grid
  import czn_dpe_pkg::*;
#(
    parameter czn_pkg::czn_build_e BUILD = czn_pkg::CZN_BUILD_SMALL,
    localparam int unsigned GRID = czn_pkg::build_grid(BUILD)
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  czn_pkg::opnd_bus_t   [GRID-1:0]                opf_dpe_a_bus,
    input  czn_pkg::opnd_bus_t   [GRID-1:0]                opf_dpe_b_bus,
    input  czn_pkg::opnd_meta_t  [GRID-1:0]                opf_dpe_b_meta,
    input  czn_pkg::grid_ctrl_t                            opf_dpe_ctrl,
    output czn_pkg::dpe_result_t [GRID-1:0][GRID-1:0][1:0] dpe_acc_result,
    output logic                                           dpe_busy
);
  import czn_pkg::*;

  // Format pair decode
  dist_ctrl_t grid_decode_ctrl;

  always_comb begin
    grid_decode_ctrl.valid = opf_dpe_ctrl.valid;
    grid_decode_ctrl.slot = opf_dpe_ctrl.slot;
    grid_decode_ctrl.first = opf_dpe_ctrl.first;
    grid_decode_ctrl.last = opf_dpe_ctrl.last;
    grid_decode_ctrl.tile = opf_dpe_ctrl.tile;
    grid_decode_ctrl.phase = opf_dpe_ctrl.phase;
    grid_decode_ctrl.dual = opf_dpe_ctrl.dual && opf_dpe_ctrl.fmt_a == FMT_E2M1
        && opf_dpe_ctrl.fmt_b == FMT_E2M1;
    grid_decode_ctrl.sparse = opf_dpe_ctrl.sparse;
    grid_decode_ctrl.int8 = opf_dpe_ctrl.fmt_a == FMT_INT8 || opf_dpe_ctrl.fmt_b == FMT_INT8;
    grid_decode_ctrl.accumulate = grid_decode_ctrl.int8 && opf_dpe_ctrl.phase != 2'd0;
    grid_decode_ctrl.infinite = opf_dpe_ctrl.fmt_a == FMT_E5M2 || opf_dpe_ctrl.fmt_b == FMT_E5M2;
    grid_decode_ctrl.slices = pair_slices(opf_dpe_ctrl.fmt_a, opf_dpe_ctrl.fmt_b);
  end

  decode_ctrl_t grid_decode_mode;

  assign grid_decode_mode = '{
          valid: grid_decode_ctrl.valid,
          phase: grid_decode_ctrl.phase,
          int8: grid_decode_ctrl.int8,
          dual: grid_decode_ctrl.dual,
          sparse: grid_decode_ctrl.sparse,
          wide: grid_decode_ctrl.slices[1],
          infinite : grid_decode_ctrl.infinite
      };

  // Row control registers. Only the valid bit is reset, the rest loads with each slot.
  logic       [GRID-1:0] row_valid_d;
  dist_ctrl_t [GRID-1:0] row_fields_d;
  dist_ctrl_t [GRID-1:0] row_engine_ctrl_d;

  for (genvar i = 0; i < GRID; i++) begin : g_row_ctrl
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        row_valid_d[i] <= 1'b0;
      end else begin
        row_valid_d[i] <= grid_decode_ctrl.valid;
      end
    end

    always_ff @(posedge clk) begin
      if (grid_decode_ctrl.valid) begin
        row_fields_d[i] <= grid_decode_ctrl;
      end
    end

    always_comb begin
      row_engine_ctrl_d[i] = row_fields_d[i];
      row_engine_ctrl_d[i].valid = row_valid_d[i];
    end
  end

  // Row and column decode
  row_opnd_t [GRID-1:0] row_engine_a_d;
  col_opnd_t [GRID-1:0] col_engine_b_d;

  for (genvar i = 0; i < GRID; i++) begin : g_decode
    czn_dpe_row_decode u_row_decode (
        .clk             (clk),
        .opf_dpe_a_bus   (opf_dpe_a_bus[i]),
        .fmt             (opf_dpe_ctrl.fmt_a),
        .grid_decode_ctrl(grid_decode_mode),
        .row_engine_a_d  (row_engine_a_d[i])
    );

    czn_dpe_col_decode u_col_decode (
        .clk             (clk),
        .opf_dpe_b_bus   (opf_dpe_b_bus[i]),
        .opf_dpe_b_meta  (opf_dpe_b_meta[i]),
        .fmt             (opf_dpe_ctrl.fmt_b),
        .grid_decode_ctrl(grid_decode_mode),
        .col_engine_b_d  (col_engine_b_d[i])
    );
  end

  // Engines
  dist_ctrl_t [GRID-1:0][GRID-1:0] engine_ctrl_d;
  row_opnd_t  [GRID-1:0][GRID-1:0] engine_a_d;
  col_opnd_t  [GRID-1:0][GRID-1:0] engine_b_d;
  logic       [GRID-1:0][GRID-1:0] engine_busy;

  for (genvar i = 0; i < GRID; i++) begin : g_row
    for (genvar j = 0; j < GRID; j++) begin : g_col
      assign engine_ctrl_d[i][j] = row_engine_ctrl_d[i];
      assign engine_a_d[i][j] = row_engine_a_d[i];
      assign engine_b_d[i][j] = col_engine_b_d[j];

      czn_dpe_engine u_engine (
          .clk              (clk),
          .rst_n            (rst_n),
          .row_engine_ctrl_d(engine_ctrl_d[i][j]),
          .row_engine_a_d   (engine_a_d[i][j]),
          .col_engine_b_d   (engine_b_d[i][j]),
          .dpe_acc_result   (dpe_acc_result[i][j]),
          .dpe_busy         (engine_busy[i][j])
      );
    end
  end

  assign dpe_busy = opf_dpe_ctrl.valid || (|engine_busy);

endmodule
