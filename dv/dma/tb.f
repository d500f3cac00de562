-f rtl/common/common.f
-f rtl/common/common_sim.f
-f rtl/dma/dma.f
dv/common/czn_tb_axi_dram.sv
dv/common/czn_tb_axi_chk.sv
dv/dma/tb_dma_build.sv
dv/dma/tb_dma.sv
