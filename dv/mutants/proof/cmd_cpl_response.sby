[options]
mode prove

[engines]
abc pdr

[script]
read_slang czn_pkg.sv czn_fifo.sv czn_lap_fifo.sv czn_clock_gate_pass.sv czn_cmd_pkg.sv czn_cmd_cpl.sv cmd_cpl_response.sv --top cmd_cpl_response_env
prep -top cmd_cpl_response_env
async2sync
dffunmap

[files]
../../../rtl/common/czn_pkg.sv
../../../rtl/common/czn_fifo.sv
../../../rtl/common/czn_lap_fifo.sv
../../../formal/cmd/czn_clock_gate_pass.sv
../../../rtl/cmd/czn_cmd_pkg.sv
../../../rtl/cmd/czn_cmd_cpl.sv
cmd_cpl_response.sv
