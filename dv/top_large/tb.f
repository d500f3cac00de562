-f dv/top/tb_large.f
dv/top_large/tb_top_large.sv
