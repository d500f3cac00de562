rtl/common/czn_pkg.sv
rtl/common/czn_fifo.sv
rtl/common/czn_lap_fifo.sv
rtl/common/czn_head_fifo.sv
rtl/common/czn_skid.sv
rtl/common/czn_ready_slice.sv
rtl/common/czn_ram_sp.sv
rtl/common/czn_clock_gate.sv
rtl/common/czn_sync.sv
rtl/common/czn_reset_sync.sv
rtl/common/czn_fifo_chk.sv
rtl/common/czn_skid_chk.sv
rtl/common/czn_ready_slice_chk.sv
rtl/common/czn_common_bind.sv
