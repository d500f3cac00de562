-f rtl/common/common.f
-f rtl/common/common_sim.f
rtl/vpu/czn_vpu_pkg.sv
rtl/vpu/czn_vpu_func_pkg.sv
rtl/vpu/czn_vpu_adder.sv
rtl/vpu/czn_vpu_func_table.sv
rtl/vpu/czn_vpu_func_product.sv
rtl/vpu/czn_vpu_func_lane.sv
rtl/vpu/czn_vpu_func.sv
rtl/vpu/czn_vpu_reduce_alu.sv
rtl/vpu/czn_vpu_reduce.sv
rtl/vpu/czn_vpu_func_chk.sv
rtl/vpu/czn_vpu_reduce_chk.sv
rtl/vpu/czn_vpu_func_bind.sv
dv/vpu_func/tb_vpu_func.sv
