rtl/vpu/czn_vpu_pkg.sv
rtl/vpu/czn_vpu_seed_rom.sv
rtl/vpu/czn_vpu_adder.sv
rtl/vpu/czn_vpu_product_tree.sv
rtl/vpu/czn_vpu_fma.sv
rtl/vpu/czn_vpu_lane.sv
rtl/vpu/czn_vpu_prep.sv
rtl/vpu/czn_vpu_seq.sv
rtl/vpu/czn_vpu_exec.sv
rtl/vpu/czn_vpu_issue.sv
rtl/vpu/czn_vpu_lsu.sv
rtl/vpu/czn_vpu.sv
rtl/vpu/czn_vpu_chk.sv
rtl/vpu/czn_vpu_bind.sv
