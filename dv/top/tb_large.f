+define+CZN_LARGE
-f rtl/czn_npu_large.f
-f rtl/common/common_sim.f
dv/common/czn_tb_case_pkg.sv
dv/common/czn_tb_axi_dram.sv
dv/common/czn_tb_axi_chk.sv
dv/common/czn_tb_axil_host.sv
dv/common/czn_tb_irq_sink.sv
dv/common/czn_tb_qch.sv
dv/common/czn_tb_env.sv
dv/top/tb_top.sv
