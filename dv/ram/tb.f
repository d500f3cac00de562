-f rtl/common/common.f
-f rtl/common/common_sim.f
dv/ram/tb_ram.sv
