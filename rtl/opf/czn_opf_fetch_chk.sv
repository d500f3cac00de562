// Assertions for czn_opf_fetch
module czn_opf_fetch_chk #(
    parameter int unsigned GROUP_W = 2
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    started_q,
    input logic [        1:0][6:0] stream_row_q,
    input logic [        1:0]      stream_done_q,
    input logic [        6:0]      rows,
    input logic                    fetch_next_valid,
    input logic [GROUP_W-1:0]      fetch_next_group,
    input logic [GROUP_W-1:0]      reload_group
);

  // Stream state within a chunk
  for (genvar t = 0; t < 2; t++) begin : g_stream
    assert_stream_done :
    assert property (@(posedge clk) disable iff (!rst_n)
        started_q |-> stream_done_q[t] == (stream_row_q[t] >= rows))
    else $error("czn_opf_fetch_chk: stream %0d done flag out of step with its row", t);
  end

  // The group given to the other side is the one this side loads on a reload
  assert_next_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_next_valid |-> fetch_next_group == reload_group)
  else
    $error("czn_opf_fetch_chk: next group %0d, request group %0d", fetch_next_group, reload_group);

endmodule
