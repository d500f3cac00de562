// Assertions for czn_skid, checked against a two-entry shadow queue
module czn_skid_chk #(
    parameter int unsigned WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  localparam logic [1:0] ENTRIES = 2'd2;

  logic [WIDTH-1:0] shadow_q[ENTRIES];
  logic shadow_head_q;
  logic shadow_tail_q;
  logic [1:0] shadow_count_q;
  logic settled_q;
  logic checks_off;
  logic in_fire;
  logic out_fire;

  assign in_fire = in_valid && in_ready;
  assign out_fire = out_valid && out_ready;

  // Multi-cycle properties also end at the first edge after a reset, because a gated
  // clock can stop for the whole reset and Verilator tests disable iff at edges only
  assign checks_off = !rst_n || !settled_q;

  // Shadow queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_head_q <= 1'b0;
      shadow_tail_q <= 1'b0;
      shadow_count_q <= 2'd0;
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
      if (in_fire) begin
        shadow_q[shadow_tail_q] <= in_data;
        shadow_tail_q <= !shadow_tail_q;
      end
      if (out_fire) begin
        shadow_head_q <= !shadow_head_q;
      end
      shadow_count_q <= shadow_count_q + 2'(in_fire) - 2'(out_fire);
    end
  end

  // Reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !settled_q |-> !in_ready && !out_valid)
  else $error("czn_skid: handshake active in reset or in the cycle it is released");

  // Occupancy
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_count_q <= ENTRIES)
  else $error("czn_skid: more than two words held");

  a_full_refuses :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_count_q == ENTRIES |-> !in_ready)
  else $error("czn_skid: input accepted while both registers are full");

  a_room_accepts :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled_q && shadow_count_q < ENTRIES |-> in_ready)
  else $error("czn_skid: input refused with a register free");

  a_empty_no_out :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_count_q == 2'd0 |-> !out_valid)
  else $error("czn_skid: output offered while empty");

  a_no_bubble :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_count_q != 2'd0 |-> out_valid)
  else $error("czn_skid: output withheld while holding a word");

  // Data order and stability
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_data === shadow_q[shadow_head_q])
  else $error("czn_skid: output data out of order");

  a_out_held :
  assert property (@(posedge clk) disable iff (checks_off)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("czn_skid: output valid or data changed before out_ready");

endmodule
