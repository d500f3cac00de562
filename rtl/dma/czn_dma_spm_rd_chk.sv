// Assertions on the store read path: returned data always has room and meets its own tag
module czn_dma_spm_rd_chk #(
    parameter int unsigned RSP_DEPTH = 8,
    parameter int unsigned TAG_DEPTH = 8
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           fifo_push,
    input logic                           fifo_push_ready,
    input logic [$clog2(RSP_DEPTH+1)-1:0] credits_q,
    input logic                           push,
    input logic [                    1:0] push_tag,
    input logic                           tag_push_ready,
    input logic                           spm_dma_rd_rsp_valid,
    input logic                           rsp_expected,
    input logic [                    1:0] rsp_tag,
    input logic                           skip_issue,
    input logic                           request_valid
);

  localparam int unsigned PTR_W = $clog2(TAG_DEPTH);

  // Own record of the tags in push order
  logic [1:0] shadow_q[TAG_DEPTH];
  logic [PTR_W-1:0] shadow_write_q;
  logic [PTR_W-1:0] shadow_read_q;
  logic [PTR_W:0] shadow_level_q;
  logic shadow_match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_write_q <= '0;
      shadow_read_q  <= '0;
      shadow_level_q <= '0;
    end else begin
      shadow_write_q <= shadow_write_q + PTR_W'(push);
      shadow_read_q  <= shadow_read_q + PTR_W'(spm_dma_rd_rsp_valid);
      shadow_level_q <= shadow_level_q + (PTR_W + 1)'(push) - (PTR_W + 1)'(spm_dma_rd_rsp_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      shadow_q[shadow_write_q] <= push_tag;
    end
  end

  assign shadow_match = (shadow_level_q != '0) && (shadow_q[shadow_read_q] == rsp_tag);

`ifdef FORMAL
  formal_room_for_data :
  assert property (@(posedge clk) !rst_n || !fifo_push || fifo_push_ready);

  formal_rsp_expected :
  assert property (@(posedge clk) !rst_n || !spm_dma_rd_rsp_valid || rsp_expected);

  formal_rsp_in_push_order :
  assert property (@(posedge clk) !rst_n || !spm_dma_rd_rsp_valid || shadow_match);

  formal_tag_room :
  assert property (@(posedge clk) !rst_n || !push || tag_push_ready);

  formal_credit_bound :
  assert property (@(posedge clk) !rst_n || (int'(credits_q) <= RSP_DEPTH));

  formal_skip_behind_reads :
  assert property (@(posedge clk) !rst_n || !skip_issue || (!request_valid && !rsp_expected));
`else
  a_room_for_data :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> fifo_push_ready)
  else $error("czn_dma: scratchpad read data arrived with the response FIFO full");

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) spm_dma_rd_rsp_valid |-> rsp_expected)
  else $error("czn_dma: scratchpad read data with no read pushed");

  a_rsp_in_push_order :
  assert property (@(posedge clk) disable iff (!rst_n) spm_dma_rd_rsp_valid |-> shadow_match)
  else $error("czn_dma: scratchpad read data met a tag other than its read's");

  a_tag_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> tag_push_ready)
  else $error("czn_dma: scratchpad read pushed with its tag queue full");

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(credits_q) <= RSP_DEPTH)
  else $error("czn_dma: %0d read credits", credits_q);

  a_skip_behind_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      skip_issue |-> !request_valid && !rsp_expected)
  else $error("czn_dma: skipped read word passed a read still waiting for its data");
`endif

endmodule
