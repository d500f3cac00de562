-f rtl/common/common.f
-f rtl/cmd/cmd.f
+incdir+dv/cmd
dv/cmd/cmd_tb_pkg.sv
dv/cmd/tb_cmd.sv
