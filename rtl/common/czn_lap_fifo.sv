// Flop-based first-word fall-through FIFO with the ports and timing of czn_fifo, for a queue
// whose push or pop is decided late in the cycle. The fill state comes from the two pointers
// and a lap flag beside each, so the handshakes only enable pointer and lap flops and never
// meet the add of a level counter. The level output is formed from the pointers instead.
module czn_lap_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 2
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push_valid,
    output logic                       push_ready,
    input  logic [          WIDTH-1:0] push_data,
    output logic                       pop_valid,
    input  logic                       pop_ready,
    output logic [          WIDTH-1:0] pop_data,
    output logic [$clog2(DEPTH+1)-1:0] level
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST_SLOT = PTR_W'(DEPTH - 1);
  localparam logic [LEVEL_W-1:0] FULL_LEVEL = LEVEL_W'(DEPTH);

  logic [WIDTH-1:0] storage_q[DEPTH];
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic write_lap_q;
  logic read_lap_q;
  logic same_slot;
  logic lapped;
  logic accept_q;
  logic push_fire;
  logic pop_fire;

  // Handshakes
  // accept_q holds push_ready low while reset is asserted and in the cycle it is released.
  assign same_slot = (write_ptr_q == read_ptr_q);
  assign lapped = (write_lap_q != read_lap_q);
  assign push_ready = accept_q && !(same_slot && lapped);
  assign pop_valid = !(same_slot && !lapped);
  assign pop_data = storage_q[read_ptr_q];
  assign level = LEVEL_W'(write_ptr_q) - LEVEL_W'(read_ptr_q) + (lapped ? FULL_LEVEL : '0);
  assign push_fire = push_valid && push_ready;
  assign pop_fire = pop_valid && pop_ready;

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q <= 1'b0;
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      write_lap_q <= 1'b0;
      read_lap_q <= 1'b0;
    end else begin
      accept_q <= 1'b1;
      if (push_fire) begin
        write_ptr_q <= (write_ptr_q == LAST_SLOT) ? '0 : write_ptr_q + 1'b1;
        write_lap_q <= write_lap_q ^ (write_ptr_q == LAST_SLOT);
      end
      if (pop_fire) begin
        read_ptr_q <= (read_ptr_q == LAST_SLOT) ? '0 : read_ptr_q + 1'b1;
        read_lap_q <= read_lap_q ^ (read_ptr_q == LAST_SLOT);
      end
    end
  end

  // Storage
  always_ff @(posedge clk) begin
    if (push_fire) begin
      storage_q[write_ptr_q] <= push_data;
    end
  end

endmodule
