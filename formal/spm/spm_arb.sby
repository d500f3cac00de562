[tasks]
prove
prove_small
prove_large
cover
cover_queue

[options]
prove: mode prove
prove: depth 4
prove_small: mode prove
prove_small: depth 4
prove_large: mode prove
prove_large: depth 4
cover: mode cover
cover: depth 30
cover_queue: mode cover
cover_queue: depth 12

[engines]
prove: smtbmc boolector
prove_small: smtbmc boolector
prove_large: smtbmc boolector
cover: smtbmc yices
cover_queue: smtbmc yices

[script]
prove: read_slang -DFORMAL czn_pkg.sv czn_spm_queue.sv czn_spm_arb.sv czn_spm_queue_chk.sv czn_spm_arb_chk.sv czn_spm_queue_formal.sv --top czn_spm_queue_formal
prove_small: read_slang -DFORMAL -G BANKS=20 -G RANK_CHECKS=0 czn_pkg.sv czn_spm_queue.sv czn_spm_arb.sv czn_spm_queue_chk.sv czn_spm_arb_chk.sv czn_spm_queue_formal.sv --top czn_spm_queue_formal
prove_large: read_slang -DFORMAL -G BANKS=36 -G RANK_CHECKS=0 czn_pkg.sv czn_spm_queue.sv czn_spm_arb.sv czn_spm_queue_chk.sv czn_spm_arb_chk.sv czn_spm_queue_formal.sv --top czn_spm_queue_formal
cover_queue: read_slang -DFORMAL czn_pkg.sv czn_spm_queue.sv czn_spm_arb.sv czn_spm_queue_chk.sv czn_spm_arb_chk.sv czn_spm_queue_formal.sv --top czn_spm_queue_formal
cover: read_slang -DFORMAL czn_pkg.sv czn_spm_arb.sv czn_spm_arb_chk.sv czn_spm_arb_formal.sv --top czn_spm_arb_formal
cover: prep -top czn_spm_arb_formal
~cover: prep -top czn_spm_queue_formal

[files]
../../rtl/common/czn_pkg.sv
../../rtl/spm/czn_spm_queue.sv
../../rtl/spm/czn_spm_arb.sv
../../rtl/spm/czn_spm_queue_chk.sv
../../rtl/spm/czn_spm_arb_chk.sv
czn_spm_arb_formal.sv
czn_spm_queue_formal.sv
