// Assertions on the transpose buffer: buffers, queues and the corner turn's lines
module czn_dma_xpose_chk #(
    parameter int unsigned BYTES = 32
) (
    input logic               clk,
    input logic               rst_n,
    input logic               fill_write,
    input logic               fill_buffer,
    input logic               drain_read,
    input logic               drain_buffer,
    input logic [        1:0] full,
    input logic               queue_push,
    input logic               queue_push_ready,
    input logic               turn_queue_push,
    input logic               turn_queue_push_ready,
    input logic               bypass_fire,
    input logic               idle,
    input logic               turn_out_valid,
    input logic               turn_out_ready,
    input logic [BYTES*8-1:0] turn_out_data
);

`ifdef FORMAL
  formal_fill_empty_buffer :
  assert property (@(posedge clk) !rst_n || !fill_write || !full[fill_buffer]);

  formal_drain_full_buffer :
  assert property (@(posedge clk) !rst_n || !drain_read || full[drain_buffer]);

  formal_queue_room :
  assert property (@(posedge clk) !rst_n || !queue_push || queue_push_ready);

  formal_turn_queue_room :
  assert property (@(posedge clk) !rst_n || !turn_queue_push || turn_queue_push_ready);

  formal_bypass_when_idle :
  assert property (@(posedge clk) !rst_n || !bypass_fire || idle);
`else
  a_fill_empty_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) fill_write |-> !full[fill_buffer])
  else $error("czn_dma: transpose fill wrote a full buffer");

  a_drain_full_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) drain_read |-> full[drain_buffer])
  else $error("czn_dma: transpose drain read a buffer that was not full");

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> queue_push_ready)
  else $error("czn_dma: transpose output queue pushed while full");

  a_turn_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) turn_queue_push |-> turn_queue_push_ready)
  else $error("czn_dma: transpose read data arrived with the turn queue full");

  a_bypass_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) bypass_fire |-> idle)
  else $error("czn_dma: untransposed chunk passed a transposed tile");

  // A line held at the turn's output must not change, which fails if a new block
  // overwrites a line before the reader has taken it
  a_turn_line_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      turn_out_valid && !turn_out_ready |=> turn_out_valid && $stable(
      turn_out_data
  ))
  else $error("czn_dma: corner turn line changed while it was waiting");
`endif

endmodule
