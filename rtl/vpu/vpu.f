rtl/vpu/czn_vpu_pkg.sv
rtl/vpu/czn_vpu_func_pkg.sv
rtl/vpu/czn_vpu_adder.sv
rtl/vpu/czn_vpu_product_tree.sv
rtl/vpu/czn_vpu_func_table.sv
rtl/vpu/czn_vpu_func_product.sv
rtl/vpu/czn_vpu_func_lane.sv
rtl/vpu/czn_vpu_func.sv
rtl/vpu/czn_vpu_reduce_alu.sv
rtl/vpu/czn_vpu_reduce.sv
rtl/vpu/czn_vpu_fma_low.sv
rtl/vpu/czn_vpu_fma.sv
rtl/vpu/czn_vpu_lane.sv
rtl/vpu/czn_vpu_exec.sv
rtl/vpu/czn_vpu_fetch.sv
rtl/vpu/czn_vpu_issue.sv
rtl/vpu/czn_vpu_lsu.sv
rtl/vpu/czn_vpu.sv
rtl/vpu/czn_vpu_chk.sv
rtl/vpu/czn_vpu_fetch_chk.sv
rtl/vpu/czn_vpu_func_chk.sv
rtl/vpu/czn_vpu_reduce_chk.sv
rtl/vpu/czn_vpu_fma_chk.sv
rtl/vpu/czn_vpu_bind.sv
rtl/vpu/czn_vpu_func_bind.sv
rtl/vpu/czn_vpu_fma_bind.sv
