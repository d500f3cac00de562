// Assertions on the load write path: a job's done never comes ahead of its writes' grants
module czn_dma_spm_wr_chk
  import czn_dma_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  slice_push,
    input logic [DMA_SLOT_W-1:0] slice_push_slot,
    input logic                  port_push,
    input logic                  queue_push_ready,
    input logic                  grant_pulse,
    input logic                  grant_waiting,
    input logic [DMA_SLOT_W-1:0] grant_slot,
    input logic                  grant_done,
    input logic                  drop_done,
    input logic [DMA_SLOT_W-1:0] drop_slot
);

  localparam int unsigned SLOTS = 2 ** DMA_SLOT_W;

  // Writes of each job between the slice and their grant pulse
  logic [SLOTS-1:0][2:0] waiting_q;
  logic [SLOTS-1:0][2:0] waiting_after;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      waiting_after[slot] = waiting_q[slot] - 3'(grant_pulse && grant_slot == DMA_SLOT_W'(slot));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        waiting_q[slot] <= waiting_after[slot]
            + 3'(slice_push && slice_push_slot == DMA_SLOT_W'(slot));
      end
    end
  end

`ifdef FORMAL
  formal_grant_done_last :
  assert property (@(posedge clk) !rst_n || !grant_done || waiting_after[grant_slot] == '0);

  formal_drop_done_last :
  assert property (@(posedge clk) !rst_n || !drop_done || waiting_after[drop_slot] == '0);

  formal_one_done :
  assert property (@(posedge clk) !rst_n || !(grant_done && drop_done));

  formal_grant_queue_room :
  assert property (@(posedge clk) !rst_n || !port_push || queue_push_ready);

  formal_grant_expected :
  assert property (@(posedge clk) !rst_n || !grant_pulse || grant_waiting);
`else
  a_grant_done_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_done |-> waiting_after[grant_slot] == '0)
  else $error("czn_dma: load done on a grant pulse with writes of its job still waiting");

  a_drop_done_last :
  assert property (@(posedge clk) disable iff (!rst_n) drop_done |-> waiting_after[drop_slot] == '0)
  else $error("czn_dma: failed load done with writes of its job still waiting");

  a_one_done :
  assert property (@(posedge clk) disable iff (!rst_n) !(grant_done && drop_done))
  else $error("czn_dma: two load dones in one cycle");

  a_grant_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) port_push |-> queue_push_ready)
  else $error("czn_dma: scratchpad write pushed with its grant queue full");

  a_grant_expected :
  assert property (@(posedge clk) disable iff (!rst_n) grant_pulse |-> grant_waiting)
  else $error("czn_dma: scratchpad write grant pulse with no write pushed");
`endif

endmodule
