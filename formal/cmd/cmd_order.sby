[tasks]
sem
host_decided
host_applied
host_elsewhere
host_answer
stable
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 12
sem: depth 2
host_decided: depth 1
host_applied: depth 1
host_elsewhere: depth 1
host_answer: depth 3
stable: depth 3

[engines]
sem: smtbmc yices
host_decided: smtbmc yices
host_applied: smtbmc yices
host_elsewhere: smtbmc yices
host_answer: smtbmc yices
stable: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DFORMAL --no-synthesis-define czn_pkg.sv czn_fifo.sv czn_lap_fifo.sv czn_head_fifo.sv czn_clock_gate_pass.sv czn_cmd_pkg.sv czn_cmd_fetch.sv czn_cmd_dispatch.sv czn_cmd_sem.sv czn_cmd_cpl.sv czn_cmd_regs.sv czn_cmd_sem_chk.sv czn_cmd_dispatch_chk.sv czn_cmd_cpl_chk.sv czn_cmd_fetch_chk.sv czn_cmd_regs_chk.sv czn_cmd_bind.sv czn_cmd_order_formal.sv --top czn_cmd_order_formal
prep -top czn_cmd_order_formal
cover: chformal -assert -remove czn_cmd_order_formal/*
sem: chformal -assert -remove czn_cmd_order_formal/*_stable czn_cmd_order_formal/*_in_order
sem: chformal -assert -remove czn_cmd_order_formal/*tag* czn_cmd_order_formal/*lemma*
sem: chformal -assert -remove czn_cmd_order_formal/*host_write*
host_decided: chformal -assert -remove czn_cmd_order_formal/* czn_cmd_order_formal/*host_write_decided %d
host_applied: chformal -assert -remove czn_cmd_order_formal/* czn_cmd_order_formal/*host_write_applied %d
host_elsewhere: chformal -assert -remove czn_cmd_order_formal/* czn_cmd_order_formal/*host_write_elsewhere %d
host_answer: chformal -assert -remove czn_cmd_order_formal/* czn_cmd_order_formal/*host_write_answer %d
stable: chformal -assert -remove czn_cmd_order_formal/*tag* czn_cmd_order_formal/*range*
stable: chformal -assert -remove czn_cmd_order_formal/*waits_met* czn_cmd_order_formal/*formal_one_*
stable: chformal -assert -remove czn_cmd_order_formal/*halted* czn_cmd_order_formal/*overflow*
stable: chformal -assert -remove czn_cmd_order_formal/*hardware_update* czn_cmd_order_formal/*host_write*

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
czn_cmd_order_formal.sv
