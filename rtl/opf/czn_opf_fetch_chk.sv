// Assertions for czn_opf_fetch
module czn_opf_fetch_chk (
    input logic            clk,
    input logic            rst_n,
    input logic            started_q,
    input logic [1:0][6:0] stream_row_q,
    input logic [1:0]      stream_done_q,
    input logic [6:0]      rows
);

  // Stream state within a chunk
  for (genvar t = 0; t < 2; t++) begin : g_stream
    assert_stream_done :
    assert property (@(posedge clk) disable iff (!rst_n)
        started_q |-> stream_done_q[t] == (stream_row_q[t] >= rows))
    else $error("czn_opf_fetch_chk: stream %0d done flag out of step with its row", t);
  end

endmodule
