// Flop-based first-word fall-through FIFO
module czn_fifo #(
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
  logic [LEVEL_W-1:0] level_q;
  logic accept_q;
  logic push_fire;
  logic pop_fire;

  // Handshakes
  // accept_q holds push_ready low while reset is asserted and in the cycle it is released.
  assign push_ready = accept_q && (level_q != FULL_LEVEL);
  assign pop_valid = (level_q != '0);
  assign pop_data = storage_q[read_ptr_q];
  assign level = level_q;
  assign push_fire = push_valid && push_ready;
  assign pop_fire = pop_valid && pop_ready;

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q <= 1'b0;
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      level_q <= '0;
    end else begin
      accept_q <= 1'b1;
      if (push_fire) begin
        write_ptr_q <= (write_ptr_q == LAST_SLOT) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop_fire) begin
        read_ptr_q <= (read_ptr_q == LAST_SLOT) ? '0 : read_ptr_q + 1'b1;
      end
      if (push_fire != pop_fire) begin
        level_q <= push_fire ? level_q + 1'b1 : level_q - 1'b1;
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
