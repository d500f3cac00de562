rtl/acc/czn_acc_pkg.sv
rtl/acc/czn_acc_lzc.sv
rtl/acc/czn_acc_adder.sv
rtl/acc/czn_acc_norm.sv
rtl/acc/czn_acc_loop.sv
rtl/acc/czn_acc_tile_buffer.sv
rtl/acc/czn_acc_writeback.sv
rtl/acc/czn_acc.sv
rtl/acc/czn_acc_chk.sv
rtl/acc/czn_acc_bind.sv
