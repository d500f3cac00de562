-f rtl/common/common.f
-f rtl/common/common_sim.f
dv/fifo/tb_fifo.sv
