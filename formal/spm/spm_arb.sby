[tasks]
prove
prove_small
prove_large
cover

[options]
prove: mode prove
prove: depth 4
prove_small: mode prove
prove_small: depth 4
prove_large: mode prove
prove_large: depth 4
cover: mode cover
cover: depth 30

[engines]
~cover: smtbmc boolector
cover: smtbmc yices

[script]
prove: read_slang -DFORMAL czn_pkg.sv czn_spm_arb.sv czn_spm_arb_chk.sv czn_spm_arb_formal.sv --top czn_spm_arb_formal
cover: read_slang -DFORMAL czn_pkg.sv czn_spm_arb.sv czn_spm_arb_chk.sv czn_spm_arb_formal.sv --top czn_spm_arb_formal
prove_small: read_slang -DFORMAL -G BANKS=20 czn_pkg.sv czn_spm_arb.sv czn_spm_arb_chk.sv czn_spm_arb_formal.sv --top czn_spm_arb_formal
prove_large: read_slang -DFORMAL -G BANKS=36 czn_pkg.sv czn_spm_arb.sv czn_spm_arb_chk.sv czn_spm_arb_formal.sv --top czn_spm_arb_formal
prep -top czn_spm_arb_formal

[files]
../../rtl/common/czn_pkg.sv
../../rtl/spm/czn_spm_arb.sv
../../rtl/spm/czn_spm_arb_chk.sv
czn_spm_arb_formal.sv
