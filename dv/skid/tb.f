-f rtl/common/common.f
-f rtl/common/common_sim.f
dv/skid/tb_skid.sv
