[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
!python3 mutant.py --table mutants.csv --row 37 --source czn_spm_arb.sv --out czn_spm_arb_row37.sv --rename _row37
read_slang czn_pkg.sv czn_spm_arb.sv czn_spm_arb_row37.sv spm_arb_promoted.sv --top spm_arb_promoted_env
prep -top spm_arb_promoted_env
async2sync
dffunmap

[files]
../mutant.py
../mutants.csv
../../../rtl/common/czn_pkg.sv
../../../rtl/spm/czn_spm_arb.sv
spm_arb_promoted.sv
