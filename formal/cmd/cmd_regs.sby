[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --no-synthesis-define czn_pkg.sv czn_fifo.sv czn_lap_fifo.sv czn_head_fifo.sv czn_clock_gate_pass.sv czn_cmd_pkg.sv czn_cmd_fetch.sv czn_cmd_dispatch.sv czn_cmd_sem.sv czn_cmd_cpl.sv czn_cmd_regs.sv czn_cmd_sem_chk.sv czn_cmd_dispatch_chk.sv czn_cmd_cpl_chk.sv czn_cmd_fetch_chk.sv czn_cmd_regs_chk.sv czn_cmd_bind.sv czn_cmd_regs_formal.sv --top czn_cmd_regs_formal
prep -top czn_cmd_regs_formal

[files]
../../rtl/common/czn_pkg.sv
../../rtl/common/czn_fifo.sv
../../rtl/common/czn_lap_fifo.sv
../../rtl/common/czn_head_fifo.sv
czn_clock_gate_pass.sv
../../rtl/cmd/czn_cmd_pkg.sv
../../rtl/cmd/czn_cmd_fetch.sv
../../rtl/cmd/czn_cmd_dispatch.sv
../../rtl/cmd/czn_cmd_sem.sv
../../rtl/cmd/czn_cmd_cpl.sv
../../rtl/cmd/czn_cmd_regs.sv
../../rtl/cmd/czn_cmd_sem_chk.sv
../../rtl/cmd/czn_cmd_dispatch_chk.sv
../../rtl/cmd/czn_cmd_cpl_chk.sv
../../rtl/cmd/czn_cmd_fetch_chk.sv
../../rtl/cmd/czn_cmd_regs_chk.sv
../../rtl/cmd/czn_cmd_bind.sv
czn_cmd_regs_formal.sv
