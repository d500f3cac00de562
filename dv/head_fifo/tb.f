-f rtl/common/common.f
-f rtl/common/common_sim.f
dv/head_fifo/tb_head_fifo.sv
