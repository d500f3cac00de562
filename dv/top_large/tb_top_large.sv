// Large build of the top-level bench
module tb_top_large;
  tb_top u_bench ();
endmodule
