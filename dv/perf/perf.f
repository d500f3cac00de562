-f dv/top/tb_large.f
dv/perf/tb_perf.sv
