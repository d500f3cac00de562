rtl/dma/czn_dma_pkg.sv
rtl/dma/czn_dma_decode.sv
rtl/dma/czn_dma_walk.sv
rtl/dma/czn_dma_burst.sv
rtl/dma/czn_dma_align_in.sv
rtl/dma/czn_dma_align_out.sv
rtl/dma/czn_dma_unpack.sv
rtl/dma/czn_dma_pack.sv
rtl/dma/czn_dma_tile_ram.sv
rtl/dma/czn_dma_turn.sv
rtl/dma/czn_dma_xpose.sv
rtl/dma/czn_dma_spm_wr.sv
rtl/dma/czn_dma_spm_rd.sv
rtl/dma/czn_dma_load.sv
rtl/dma/czn_dma_store.sv
rtl/dma/czn_dma_rd_mux.sv
rtl/dma/czn_dma_wr_mux.sv
rtl/dma/czn_dma.sv
rtl/dma/czn_dma_chk.sv
rtl/dma/czn_dma_path_chk.sv
rtl/dma/czn_dma_spm_rd_chk.sv
rtl/dma/czn_dma_spm_wr_chk.sv
rtl/dma/czn_dma_xpose_chk.sv
rtl/dma/czn_dma_unpack_chk.sv
rtl/dma/czn_dma_bind.sv
