-f rtl/common/common.f
-f rtl/common/common_sim.f
dv/ready_slice/tb_ready_slice.sv
