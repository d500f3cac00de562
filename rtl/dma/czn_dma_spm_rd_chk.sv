// Assertions on the store read path: returned data always has room
module czn_dma_spm_rd_chk #(
    parameter int unsigned RSP_DEPTH = 8
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           fifo_push,
    input logic                           fifo_push_ready,
    input logic [$clog2(RSP_DEPTH+1)-1:0] credits_q,
    input logic                           spm_dma_rd_rsp_valid,
    input logic                           rsp_expected,
    input logic                           rsp_synthetic,
    input logic                           skip_issue,
    input logic                           request_valid
);

`ifdef FORMAL
  formal_room_for_data :
  assert property (@(posedge clk) !rst_n || !fifo_push || fifo_push_ready);

  formal_rsp_expected :
  assert property (@(posedge clk) !rst_n || !spm_dma_rd_rsp_valid ||
      (rsp_expected && !rsp_synthetic));

  formal_credit_bound :
  assert property (@(posedge clk) !rst_n || (int'(credits_q) <= RSP_DEPTH));

  formal_skip_behind_reads :
  assert property (@(posedge clk) !rst_n || !skip_issue || !request_valid);
`else
  a_room_for_data :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> fifo_push_ready)
  else $error("czn_dma: scratchpad read data arrived with the response FIFO full");

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      spm_dma_rd_rsp_valid |-> rsp_expected && !rsp_synthetic)
  else
    $error(
        "czn_dma: scratchpad read data with no read granted %0d cycles before",
        czn_pkg::SPM_RD_LATENCY
    );

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(credits_q) <= RSP_DEPTH)
  else $error("czn_dma: %0d read credits", credits_q);

  a_skip_behind_reads :
  assert property (@(posedge clk) disable iff (!rst_n) skip_issue |-> !request_valid)
  else $error("czn_dma: skipped read word passed a read waiting in the request slice");
`endif

endmodule
