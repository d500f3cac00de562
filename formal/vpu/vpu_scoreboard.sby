[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --no-synthesis-define czn_pkg.sv czn_vpu_pkg.sv czn_ram_sp_free.sv czn_vpu_adder.sv czn_vpu_fetch.sv czn_vpu_issue.sv czn_vpu_chk.sv czn_vpu_scoreboard_formal.sv --top czn_vpu_scoreboard_formal
hierarchy -top czn_vpu_scoreboard_formal
setundef -undriven -anyseq
prep -top czn_vpu_scoreboard_formal
flatten
cover: chformal -assert -remove
prove: chformal -cover -remove

[files]
../../rtl/common/czn_pkg.sv
../../rtl/vpu/czn_vpu_pkg.sv
czn_ram_sp_free.sv
../../rtl/vpu/czn_vpu_adder.sv
../../rtl/vpu/czn_vpu_fetch.sv
../../rtl/vpu/czn_vpu_issue.sv
../../rtl/vpu/czn_vpu_chk.sv
czn_vpu_scoreboard_formal.sv
