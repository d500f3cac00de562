// Assertions for czn_fifo, checked against a shadow queue
module czn_fifo_chk #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 2
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push_valid,
    input logic                       push_ready,
    input logic [          WIDTH-1:0] push_data,
    input logic                       pop_valid,
    input logic                       pop_ready,
    input logic [          WIDTH-1:0] pop_data,
    input logic [$clog2(DEPTH+1)-1:0] level
);

  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam int unsigned COUNT_W = LEVEL_W + 1;
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  logic [WIDTH-1:0] shadow_q[DEPTH];
  int unsigned shadow_head_q;
  int unsigned shadow_tail_q;
  logic [COUNT_W-1:0] shadow_count_q;
  logic settled_q;
  logic checks_off;
  logic push_fire;
  logic pop_fire;

  assign push_fire  = push_valid && push_ready;
  assign pop_fire   = pop_valid && pop_ready;

  // Multi-cycle properties also end at the first edge after a reset, because a gated
  // clock can stop for the whole reset and Verilator tests disable iff at edges only
  assign checks_off = !rst_n || !settled_q;

  // Shadow queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_head_q <= 0;
      shadow_tail_q <= 0;
      shadow_count_q <= '0;
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
      if (push_fire) begin
        shadow_q[shadow_tail_q] <= push_data;
        shadow_tail_q <= (shadow_tail_q + 1) % DEPTH;
      end
      if (pop_fire) begin
        shadow_head_q <= (shadow_head_q + 1) % DEPTH;
      end
      shadow_count_q <= shadow_count_q + COUNT_W'(push_fire) - COUNT_W'(pop_fire);
    end
  end

  // Reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !settled_q |-> !push_ready && !pop_valid)
  else $error("czn_fifo: handshake active in reset or in the cycle it is released");

  // Occupancy
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) COUNT_W'(level) <= FULL_COUNT)
  else $error("czn_fifo: level %0d above depth %0d", $sampled(level), DEPTH);

  a_level_tracks :
  assert property (@(posedge clk) disable iff (!rst_n) COUNT_W'(level) == shadow_count_q)
  else $error("czn_fifo: level %0d, expected %0d", $sampled(level), $sampled(shadow_count_q));

  a_full_refuses :
  assert property (@(posedge clk) disable iff (!rst_n) COUNT_W'(level) == FULL_COUNT |-> !push_ready)
  else $error("czn_fifo: push accepted while full");

  a_not_full_accepts :
  assert property (@(posedge clk) disable iff (!rst_n) settled_q && COUNT_W'(level) < FULL_COUNT |-> push_ready)
  else $error("czn_fifo: push refused while not full");

  a_empty_no_pop :
  assert property (@(posedge clk) disable iff (!rst_n) level == '0 |-> !pop_valid)
  else $error("czn_fifo: pop offered while empty");

  a_fall_through :
  assert property (@(posedge clk) disable iff (!rst_n) level != '0 |-> pop_valid)
  else $error("czn_fifo: pop withheld while not empty");

  // Data order and stability
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid |-> pop_data === shadow_q[shadow_head_q])
  else $error("czn_fifo: pop data out of order");

  a_pop_held :
  assert property (@(posedge clk) disable iff (checks_off)
      pop_valid && !pop_ready |=> pop_valid && $stable(
      pop_data
  ))
  else $error("czn_fifo: pop valid or data changed before pop_ready");

endmodule
