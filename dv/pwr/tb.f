-f rtl/common/common.f
-f rtl/common/common_sim.f
-f rtl/pwr/pwr.f
+incdir+dv/pwr
dv/pwr/tb_pwr.sv
