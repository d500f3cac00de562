-f rtl/common/common.f
-f rtl/common/common_sim.f
-f rtl/qnt/qnt.f
dv/qnt/tb_qnt_pkg.sv
dv/qnt/tb_qnt_build.sv
dv/qnt/tb_qnt.sv
