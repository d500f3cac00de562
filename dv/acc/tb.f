-f rtl/common/common.f
-f rtl/acc/acc.f
dv/acc/tb_acc_pkg.sv
dv/acc/tb_acc_bench.sv
dv/acc/tb_acc.sv
