rtl/cmd/czn_cmd_pkg.sv
rtl/cmd/czn_cmd_fetch.sv
rtl/cmd/czn_cmd_dispatch.sv
rtl/cmd/czn_cmd_sem.sv
rtl/cmd/czn_cmd_cpl.sv
rtl/cmd/czn_cmd_perf.sv
rtl/cmd/czn_cmd_regs.sv
rtl/cmd/czn_cmd.sv
rtl/cmd/czn_cmd_sem_chk.sv
rtl/cmd/czn_cmd_dispatch_chk.sv
rtl/cmd/czn_cmd_cpl_chk.sv
rtl/cmd/czn_cmd_fetch_chk.sv
rtl/cmd/czn_cmd_regs_chk.sv
rtl/cmd/czn_cmd_chk.sv
rtl/cmd/czn_cmd_bind.sv
