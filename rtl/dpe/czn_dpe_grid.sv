// Grid of dot-product engines: row i shares the A bus, column j the B bus
module czn_dpe_grid #(
    parameter czn_pkg::czn_build_e BUILD = czn_pkg::CZN_BUILD_SMALL,
    localparam int unsigned GRID = czn_pkg::build_grid(BUILD)
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  czn_pkg::opnd_bus_t   [GRID-1:0]                opf_dpe_a_bus,
    input  czn_pkg::opnd_bus_t   [GRID-1:0]                opf_dpe_b_bus,
    input  czn_pkg::grid_ctrl_t                            opf_dpe_ctrl,
    output czn_pkg::dpe_result_t [GRID-1:0][GRID-1:0][1:0] dpe_acc_result,
    output logic                                           dpe_busy
);

  logic [GRID-1:0][GRID-1:0] engine_busy;

  for (genvar i = 0; i < GRID; i++) begin : g_row
    for (genvar j = 0; j < GRID; j++) begin : g_col
      czn_dpe_engine u_engine (
          .clk           (clk),
          .rst_n         (rst_n),
          .opf_dpe_a_bus (opf_dpe_a_bus[i]),
          .opf_dpe_b_bus (opf_dpe_b_bus[j]),
          .opf_dpe_ctrl  (opf_dpe_ctrl),
          .dpe_acc_result(dpe_acc_result[i][j]),
          .dpe_busy      (engine_busy[i][j])
      );
    end
  end

  assign dpe_busy = |engine_busy;

endmodule
