// Assertions for czn_ready_slice, checked against a one-entry shadow register
module czn_ready_slice_chk #(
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

  logic [WIDTH-1:0] shadow_q;
  logic shadow_valid_q;
  logic settled_q;
  logic checks_off;
  logic in_fire;
  logic out_fire;

  assign in_fire = in_valid && in_ready;
  assign out_fire = out_valid && out_ready;

  // Multi-cycle properties also end at the first edge after a reset, as in czn_skid_chk
  assign checks_off = !rst_n || !settled_q;

  // Shadow register
  // It holds a word accepted and not yet taken. A word taken in the cycle it is
  // accepted never enters it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid_q <= 1'b0;
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
      if (shadow_valid_q) begin
        shadow_valid_q <= !out_fire;
      end else begin
        shadow_valid_q <= in_fire && !out_fire;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!shadow_valid_q && in_fire) begin
      shadow_q <= in_data;
    end
  end

  // Reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !settled_q |-> !in_ready && !out_valid)
  else $error("czn_ready_slice: handshake active in reset or in the cycle it is released");

  // Occupancy
  a_full_refuses :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_valid_q |-> !in_ready)
  else $error("czn_ready_slice: input accepted while the spare register is full");

  a_room_accepts :
  assert property (@(posedge clk) disable iff (!rst_n) settled_q && !shadow_valid_q |-> in_ready)
  else $error("czn_ready_slice: input refused with the spare register empty");

  // Pass-through
  a_pass_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !shadow_valid_q |-> out_valid == in_fire)
  else $error("czn_ready_slice: output valid differs from the accepted input");

  a_pass_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      !shadow_valid_q && out_valid |-> out_data === in_data)
  else $error("czn_ready_slice: output data differs from the accepted input");

  // Parked word
  a_parked_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_valid_q |-> out_valid && out_data === shadow_q)
  else $error("czn_ready_slice: parked word not offered or changed");

  a_out_held :
  assert property (@(posedge clk) disable iff (checks_off)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("czn_ready_slice: output valid or data changed before out_ready");

endmodule
