dv/common/czn_tb_case_pkg.sv
dv/common/czn_tb_axi_dram.sv
dv/common/czn_tb_axi_chk.sv
dv/common/czn_tb_axil_host.sv
dv/common/czn_tb_irq_sink.sv
dv/common/czn_tb_qch.sv
dv/common/czn_tb_env.sv
dv/tbenv/czn_tbenv_axi_manager.sv
dv/tbenv/czn_tbenv_reg_responder.sv
dv/tbenv/tb_tbenv.sv
