rtl/qnt/czn_qnt_pkg.sv
rtl/qnt/czn_qnt_block.sv
rtl/qnt/czn_qnt_reader.sv
rtl/qnt/czn_qnt_prune.sv
rtl/qnt/czn_qnt_unpack.sv
rtl/qnt/czn_qnt_rows.sv
rtl/qnt/czn_qnt_xpose.sv
rtl/qnt/czn_qnt_wqueue.sv
rtl/qnt/czn_qnt.sv
rtl/qnt/czn_qnt_chk.sv
rtl/qnt/czn_qnt_wqueue_chk.sv
rtl/qnt/czn_qnt_block_chk.sv
rtl/qnt/czn_qnt_rows_chk.sv
rtl/qnt/czn_qnt_bind.sv
