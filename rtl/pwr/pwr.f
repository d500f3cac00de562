rtl/pwr/czn_pwr_pkg.sv
rtl/pwr/czn_pwr.sv
rtl/pwr/czn_pwr_chk.sv
rtl/pwr/czn_pwr_bind.sv
