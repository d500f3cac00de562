-f rtl/common/common.f
-f rtl/common/common_sim.f
-f rtl/spm/spm.f
dv/spm/tb_spm_build.sv
dv/spm/tb_spm.sv
