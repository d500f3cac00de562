-f rtl/common/common.f
-f rtl/common/common_sim.f
-f rtl/opf/opf.f
dv/opf/tb_opf_env.sv
dv/opf/tb_opf.sv
