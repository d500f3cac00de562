[tasks]
reads_bmc reads bmc
writes_bmc writes bmc
reads_cover reads cover
writes_cover writes cover

[options]
bmc: mode bmc
cover: mode cover
depth 28
vcd off
timeout 1800

[engines]
bmc: abc bmc3
cover: btor btormc

[script]
reads: read_slang -DFORMAL --no-synthesis-define -G WRITES=0 -G FETCHES=0 -G COUNT_MAX=1 -G ROW_MAX=64 czn_pkg.sv czn_fifo.sv czn_skid.sv czn_ready_slice.sv czn_ram_sp.sv fakeram7_64x256_box.sv czn_dma_pkg.sv czn_dma_decode.sv czn_dma_walk.sv czn_dma_burst.sv czn_dma_align_in.sv czn_dma_align_out.sv czn_dma_unpack.sv czn_dma_pack.sv czn_dma_tile_ram.sv czn_dma_turn.sv czn_dma_xpose.sv czn_dma_spm_wr.sv czn_dma_spm_rd.sv czn_dma_load.sv czn_dma_store.sv czn_dma_rd_mux.sv czn_dma_wr_mux.sv czn_dma.sv czn_dma_chk.sv czn_dma_path_chk.sv czn_dma_spm_rd_chk.sv czn_dma_spm_wr_chk.sv czn_dma_xpose_chk.sv czn_dma_unpack_chk.sv czn_dma_bind.sv czn_dma_bursts_formal.sv --top czn_dma_bursts_formal
writes: read_slang -DFORMAL --no-synthesis-define -G READS=0 -G FETCHES=0 -G COUNT_MAX=1 -G ROW_MAX=64 czn_pkg.sv czn_fifo.sv czn_skid.sv czn_ready_slice.sv czn_ram_sp.sv fakeram7_64x256_box.sv czn_dma_pkg.sv czn_dma_decode.sv czn_dma_walk.sv czn_dma_burst.sv czn_dma_align_in.sv czn_dma_align_out.sv czn_dma_unpack.sv czn_dma_pack.sv czn_dma_tile_ram.sv czn_dma_turn.sv czn_dma_xpose.sv czn_dma_spm_wr.sv czn_dma_spm_rd.sv czn_dma_load.sv czn_dma_store.sv czn_dma_rd_mux.sv czn_dma_wr_mux.sv czn_dma.sv czn_dma_chk.sv czn_dma_path_chk.sv czn_dma_spm_rd_chk.sv czn_dma_spm_wr_chk.sv czn_dma_xpose_chk.sv czn_dma_unpack_chk.sv czn_dma_bind.sv czn_dma_bursts_formal.sv --top czn_dma_bursts_formal
prep -top czn_dma_bursts_formal
flatten
cutpoint -blackbox
reads: chformal -cover -remove czn_dma_bursts_formal/store_done_with_bursts
writes: chformal -cover -remove czn_dma_bursts_formal/load_done_with_bursts
reads: chformal -assert -remove czn_dma_bursts_formal/u_dma.u_dma_chk.formal_aw_in_page czn_dma_bursts_formal/u_dma.u_dma_chk.formal_b_balanced czn_dma_bursts_formal/u_dma.u_dma_chk.formal_store_done_after_writes czn_dma_bursts_formal/u_dma.u_dma_chk.formal_w_after_aw czn_dma_bursts_formal/u_dma.u_dma_chk.formal_w_beats_match_awlen czn_dma_bursts_formal/u_dma.u_dma_chk.formal_writes_limit czn_dma_bursts_formal/u_dma.u_store.u_align_out.u_path_chk.formal_row_framing czn_dma_bursts_formal/u_dma.u_store.u_spm_rd.u_spm_rd_chk.*
writes: chformal -assert -remove czn_dma_bursts_formal/u_dma.u_dma_chk.formal_ar_in_page czn_dma_bursts_formal/u_dma.u_dma_chk.formal_r_balanced czn_dma_bursts_formal/u_dma.u_dma_chk.formal_load_done_after_reads czn_dma_bursts_formal/u_dma.u_dma_chk.formal_reads_limit czn_dma_bursts_formal/u_dma.u_load.u_align_out.u_path_chk.formal_row_framing

[files]
../../rtl/common/czn_pkg.sv
../../rtl/common/czn_fifo.sv
../../rtl/common/czn_skid.sv
../../rtl/common/czn_ready_slice.sv
../../rtl/common/czn_ram_sp.sv
fakeram7_64x256_box.sv
../../rtl/dma/czn_dma_pkg.sv
../../rtl/dma/czn_dma_decode.sv
../../rtl/dma/czn_dma_walk.sv
../../rtl/dma/czn_dma_burst.sv
../../rtl/dma/czn_dma_align_in.sv
../../rtl/dma/czn_dma_align_out.sv
../../rtl/dma/czn_dma_unpack.sv
../../rtl/dma/czn_dma_pack.sv
../../rtl/dma/czn_dma_tile_ram.sv
../../rtl/dma/czn_dma_turn.sv
../../rtl/dma/czn_dma_xpose.sv
../../rtl/dma/czn_dma_spm_wr.sv
../../rtl/dma/czn_dma_spm_rd.sv
../../rtl/dma/czn_dma_load.sv
../../rtl/dma/czn_dma_store.sv
../../rtl/dma/czn_dma_rd_mux.sv
../../rtl/dma/czn_dma_wr_mux.sv
../../rtl/dma/czn_dma.sv
../../rtl/dma/czn_dma_chk.sv
../../rtl/dma/czn_dma_path_chk.sv
../../rtl/dma/czn_dma_spm_rd_chk.sv
../../rtl/dma/czn_dma_spm_wr_chk.sv
../../rtl/dma/czn_dma_xpose_chk.sv
../../rtl/dma/czn_dma_unpack_chk.sv
../../rtl/dma/czn_dma_bind.sv
czn_dma_bursts_formal.sv
