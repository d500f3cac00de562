-f rtl/common/common.f
-f rtl/common/common_sim.f
-f rtl/dpe/dpe.f
dv/dpe/tb_dpe.sv
