-f rtl/common/common.f
-f rtl/common/common_sim.f
-f rtl/vpu/vpu.f
dv/vpu/tb_vpu_spm.sv
dv/vpu/tb_vpu.sv
