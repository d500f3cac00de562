rtl/opf/czn_opf_pkg.sv
rtl/opf/czn_opf_walk.sv
rtl/opf/czn_opf_fetch.sv
rtl/opf/czn_opf_scale.sv
rtl/opf/czn_opf_issue.sv
rtl/opf/czn_opf.sv
rtl/opf/czn_opf_chk.sv
rtl/opf/czn_opf_fetch_chk.sv
rtl/opf/czn_opf_port_chk.sv
rtl/opf/czn_opf_bind.sv
