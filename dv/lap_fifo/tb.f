-f rtl/common/common.f
-f rtl/common/common_sim.f
dv/lap_fifo/tb_lap_fifo.sv
