[tasks]
reads_bmc reads bmc
writes_bmc writes bmc
reads_cover reads cover
writes_cover writes cover

[options]
bmc: mode bmc
cover: mode cover
reads: depth 25
writes: depth 28
timeout 1800

[engines]
bmc: btor btormc
cover: btor btormc

[script]
reads: read_slang -DFORMAL --no-synthesis-define -G WRITES=0 czn_pkg.sv czn_fifo.sv czn_skid.sv czn_dma_pkg.sv czn_dma_decode.sv czn_dma_walk.sv czn_dma_burst.sv czn_dma_align_in.sv czn_dma_align_out.sv czn_dma_unpack.sv czn_dma_pack.sv czn_dma_xpose.sv czn_dma_spm_wr.sv czn_dma_spm_rd.sv czn_dma_load.sv czn_dma_store.sv czn_dma_rd_mux.sv czn_dma_wr_mux.sv czn_dma.sv czn_dma_chk.sv czn_dma_path_chk.sv czn_dma_spm_rd_chk.sv czn_dma_bind.sv czn_dma_bursts_formal.sv --top czn_dma_bursts_formal
writes: read_slang -DFORMAL --no-synthesis-define -G READS=0 czn_pkg.sv czn_fifo.sv czn_skid.sv czn_dma_pkg.sv czn_dma_decode.sv czn_dma_walk.sv czn_dma_burst.sv czn_dma_align_in.sv czn_dma_align_out.sv czn_dma_unpack.sv czn_dma_pack.sv czn_dma_xpose.sv czn_dma_spm_wr.sv czn_dma_spm_rd.sv czn_dma_load.sv czn_dma_store.sv czn_dma_rd_mux.sv czn_dma_wr_mux.sv czn_dma.sv czn_dma_chk.sv czn_dma_path_chk.sv czn_dma_spm_rd_chk.sv czn_dma_bind.sv czn_dma_bursts_formal.sv --top czn_dma_bursts_formal
prep -top czn_dma_bursts_formal
reads: chformal -cover -remove czn_dma_bursts_formal/store_done_with_bursts czn_dma_bursts_formal/writes_at_limit
writes: chformal -cover -remove czn_dma_bursts_formal/load_done_with_bursts czn_dma_bursts_formal/reads_at_limit

[files]
../../rtl/common/czn_pkg.sv
../../rtl/common/czn_fifo.sv
../../rtl/common/czn_skid.sv
../../rtl/dma/czn_dma_pkg.sv
../../rtl/dma/czn_dma_decode.sv
../../rtl/dma/czn_dma_walk.sv
../../rtl/dma/czn_dma_burst.sv
../../rtl/dma/czn_dma_align_in.sv
../../rtl/dma/czn_dma_align_out.sv
../../rtl/dma/czn_dma_unpack.sv
../../rtl/dma/czn_dma_pack.sv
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
../../rtl/dma/czn_dma_bind.sv
czn_dma_bursts_formal.sv
