rtl/dpe/czn_dpe_pkg.sv
rtl/dpe/czn_dpe_decode.sv
rtl/dpe/czn_dpe_row_decode.sv
rtl/dpe/czn_dpe_col_decode.sv
rtl/dpe/czn_dpe_lane.sv
rtl/dpe/czn_dpe_tree.sv
rtl/dpe/czn_dpe_adder.sv
rtl/dpe/czn_dpe_engine.sv
rtl/dpe/czn_dpe_grid.sv
rtl/dpe/czn_dpe_engine_chk.sv
rtl/dpe/czn_dpe_grid_chk.sv
rtl/dpe/czn_dpe_bind.sv
