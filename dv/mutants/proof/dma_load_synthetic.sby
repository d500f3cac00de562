[tasks]
bmc
reach_offer reach
reach_ok reach

[options]
mode bmc
bmc: depth 14
reach: depth 30
reach: expect fail
vcd off

[engines]
abc bmc3

[script]
!python3 mutant.py --table mutants.csv --row 11 --source czn_dma_load.sv --out czn_dma_load_row11.sv --rename _row11
bmc: read_slang czn_pkg.sv czn_fifo.sv czn_skid.sv czn_ram_sp.sv fakeram7_64x256_box.sv czn_dma_pkg.sv czn_dma_decode.sv czn_dma_walk.sv czn_dma_burst.sv czn_dma_align_in.sv czn_dma_unpack.sv czn_dma_tile_ram.sv czn_dma_turn.sv czn_dma_xpose.sv czn_dma_align_out.sv czn_dma_spm_wr.sv czn_dma_load.sv czn_dma_load_row11.sv dma_load_synthetic.sv --top dma_load_synthetic_env
reach_offer: read_slang -G SMALL_JOBS=1 -G REACH=1 czn_pkg.sv czn_fifo.sv czn_skid.sv czn_ram_sp.sv fakeram7_64x256_box.sv czn_dma_pkg.sv czn_dma_decode.sv czn_dma_walk.sv czn_dma_burst.sv czn_dma_align_in.sv czn_dma_unpack.sv czn_dma_tile_ram.sv czn_dma_turn.sv czn_dma_xpose.sv czn_dma_align_out.sv czn_dma_spm_wr.sv czn_dma_load.sv czn_dma_load_row11.sv dma_load_synthetic.sv --top dma_load_synthetic_env
reach_ok: read_slang -G SMALL_JOBS=1 -G REACH=2 czn_pkg.sv czn_fifo.sv czn_skid.sv czn_ram_sp.sv fakeram7_64x256_box.sv czn_dma_pkg.sv czn_dma_decode.sv czn_dma_walk.sv czn_dma_burst.sv czn_dma_align_in.sv czn_dma_unpack.sv czn_dma_tile_ram.sv czn_dma_turn.sv czn_dma_xpose.sv czn_dma_align_out.sv czn_dma_spm_wr.sv czn_dma_load.sv czn_dma_load_row11.sv dma_load_synthetic.sv --top dma_load_synthetic_env
prep -top dma_load_synthetic_env
flatten
cutpoint -blackbox
memory_map
opt_clean
bmc: splitnets -driver
bmc: select -assert-count 12 w:u_original.job_ready w:u_original.done_valid %u w:original_done %u w:u_original.ar_valid %u w:u_original.ar_addr %u w:u_original.ar_len %u w:u_original.r_ready %u w:u_original.dma_wr_spm_req_valid %u w:u_original.dma_wr_spm_req %u w:u_original.dma_wr_spm_req_word_en %u w:u_original.dma_wr_spm_req_wmask %u w:u_original.busy %u
bmc: select -assert-count 12 w:u_mutant.job_ready w:u_mutant.done_valid %u w:mutant_done %u w:u_mutant.ar_valid %u w:u_mutant.ar_addr %u w:u_mutant.ar_len %u w:u_mutant.r_ready %u w:u_mutant.dma_wr_spm_req_valid %u w:u_mutant.dma_wr_spm_req %u w:u_mutant.dma_wr_spm_req_word_en %u w:u_mutant.dma_wr_spm_req_wmask %u w:u_mutant.busy %u
setundef -init -zero

[files]
../mutant.py
../mutants.csv
../../../rtl/common/czn_pkg.sv
../../../rtl/common/czn_fifo.sv
../../../rtl/common/czn_skid.sv
../../../rtl/common/czn_ram_sp.sv
../../../formal/dma/fakeram7_64x256_box.sv
../../../rtl/dma/czn_dma_pkg.sv
../../../rtl/dma/czn_dma_decode.sv
../../../rtl/dma/czn_dma_walk.sv
../../../rtl/dma/czn_dma_burst.sv
../../../rtl/dma/czn_dma_align_in.sv
../../../rtl/dma/czn_dma_unpack.sv
../../../rtl/dma/czn_dma_tile_ram.sv
../../../rtl/dma/czn_dma_turn.sv
../../../rtl/dma/czn_dma_xpose.sv
../../../rtl/dma/czn_dma_align_out.sv
../../../rtl/dma/czn_dma_spm_wr.sv
../../../rtl/dma/czn_dma_load.sv
dma_load_synthetic.sv
