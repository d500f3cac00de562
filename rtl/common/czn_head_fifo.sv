// First-word fall-through FIFO with the ports and timing of czn_fifo, whose pop_valid and
// pop_data come straight from flops, so a unit output taken from it has no read mux in front.
// A push writes the head register when the queue is empty or its only word leaves in the same
// cycle, and the storage behind it otherwise. A pop refills the head from the storage. Neither
// the head register nor the storage waits for push_valid to load, so a push decided late in the
// cycle reaches only the control flops.
module czn_head_fifo #(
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

  localparam int unsigned STORE_DEPTH = DEPTH - 1;
  localparam int unsigned PTR_W = (STORE_DEPTH > 1) ? $clog2(STORE_DEPTH) : 1;
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam logic [LEVEL_W-1:0] FULL_LEVEL = LEVEL_W'(DEPTH);

  if (DEPTH < 2) begin : g_bad_depth
    $fatal(1, "czn_head_fifo: DEPTH %0d is below 2", DEPTH);
  end

  logic [WIDTH-1:0] head_q;
  logic head_valid_q;
  logic [WIDTH-1:0] storage_q[STORE_DEPTH];
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [LEVEL_W-1:0] level_q;
  logic ready_q;
  logic [LEVEL_W-1:0] level_next;
  logic push_fire;
  logic pop_fire;
  logic stored;
  logic head_push;
  logic head_refill;
  logic head_open;
  logic store_open;

  // Handshakes
  // push_ready comes from a flop of its own, so the wide storage enable below, which is worked
  // out from the level, does not load the net that a pusher's decision waits on. The flop is
  // low while reset is asserted and in the cycle it is released, and then high unless full.
  assign push_ready = ready_q;
  assign pop_valid = head_valid_q;
  assign pop_data = head_q;
  assign level = level_q;
  assign push_fire = push_valid && push_ready;
  assign pop_fire = pop_valid && pop_ready;

  // Head or storage
  assign stored = (level_q > LEVEL_W'(1));
  assign head_push = push_fire && !stored && (!head_valid_q || pop_fire);
  assign head_refill = pop_fire && stored;

  // Control
  always_comb begin
    level_next = level_q;
    if (push_fire && !pop_fire) begin
      level_next = level_q + 1'b1;
    end else if (pop_fire && !push_fire) begin
      level_next = level_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      head_valid_q <= 1'b0;
      level_q <= '0;
    end else begin
      ready_q <= (level_next != FULL_LEVEL);
      if (pop_fire || head_push) begin
        head_valid_q <= head_push || head_refill;
      end
      level_q <= level_next;
    end
  end

  // Storage pointers
  if (STORE_DEPTH > 1) begin : g_pointers
    localparam logic [PTR_W-1:0] LAST_SLOT = PTR_W'(STORE_DEPTH - 1);

    logic [PTR_W-1:0] write_ptr_q;
    logic [PTR_W-1:0] read_ptr_q;
    logic store_push;

    assign store_push = push_fire && !head_push;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_ptr_q <= '0;
        read_ptr_q  <= '0;
      end else begin
        if (store_push) begin
          write_ptr_q <= (write_ptr_q == LAST_SLOT) ? '0 : write_ptr_q + 1'b1;
        end
        if (head_refill) begin
          read_ptr_q <= (read_ptr_q == LAST_SLOT) ? '0 : read_ptr_q + 1'b1;
        end
      end
    end

    assign write_ptr = write_ptr_q;
    assign read_ptr  = read_ptr_q;
  end else begin : g_one_slot
    assign write_ptr = '0;
    assign read_ptr  = '0;
  end

  // Data
  // The head loads whenever it is empty or its word leaves, pushed or not. A word that was not
  // pushed lands only while pop_valid is low, when pop_data is undefined. The storage slot at
  // the write pointer loads whenever the queue is not full, pushed or not: that slot holds no
  // word then, and the pointer moves only on a push into the storage. This keeps push_valid off
  // the enables of the wide registers.
  assign head_open  = !head_valid_q || pop_fire;
  assign store_open = (level_q != FULL_LEVEL);

  always_ff @(posedge clk) begin
    if (head_open) begin
      head_q <= stored ? storage_q[read_ptr] : push_data;
    end
    if (store_open) begin
      storage_q[write_ptr] <= push_data;
    end
  end

endmodule
