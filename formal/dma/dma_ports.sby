[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc boolector
cover: smtbmc yices

[script]
read_slang -DFORMAL --no-synthesis-define czn_pkg.sv czn_fifo.sv czn_skid.sv czn_dma_pkg.sv czn_dma_rd_mux.sv czn_dma_wr_mux.sv czn_dma_chk.sv czn_dma_ports_formal.sv --top czn_dma_ports_formal
prep -top czn_dma_ports_formal
flatten
chformal -assert -remove czn_dma_ports_formal/u_dma_chk.formal_load_done_after_reads czn_dma_ports_formal/u_dma_chk.formal_store_done_after_writes czn_dma_ports_formal/u_dma_chk.formal_jobs_tracked czn_dma_ports_formal/u_dma_chk.formal_busy_until_done_taken czn_dma_ports_formal/u_dma_chk.formal_ar_in_page czn_dma_ports_formal/u_dma_chk.formal_aw_in_page czn_dma_ports_formal/u_dma_chk.formal_w_beats_match_awlen

[files]
../../rtl/common/czn_pkg.sv
../../rtl/common/czn_fifo.sv
../../rtl/common/czn_skid.sv
../../rtl/dma/czn_dma_pkg.sv
../../rtl/dma/czn_dma_rd_mux.sv
../../rtl/dma/czn_dma_wr_mux.sv
../../rtl/dma/czn_dma_chk.sv
czn_dma_ports_formal.sv
