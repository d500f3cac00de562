// Request queue in front of one scratchpad port. Entries shift toward the
// head, so the arbiter sees the head straight from its registers. Ready is a
// register that is high while the queue has room.
module czn_spm_queue #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = czn_pkg::SPM_QUEUE_DEPTH
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             client_queue_valid,
    output logic             queue_client_ready,
    input  logic [WIDTH-1:0] client_queue_data,
    output logic             queue_arb_valid,
    output logic [WIDTH-1:0] queue_arb_data,
    input  logic             arb_queue_pop
);

  logic [DEPTH-1:0] valid_q;
  logic [DEPTH-1:0] valid_d;
  logic [DEPTH-1:0][WIDTH-1:0] entry_q;
  logic [DEPTH-1:0] push_slot;
  logic ready_q;
  logic push;

  if (DEPTH < 2) begin : g_depth
    $error("czn_spm_queue: fewer than two entries");
  end

  assign push = client_queue_valid && ready_q;

  // Occupancy
  // The valid bits fill from the head, so the push goes to the first free entry
  // after the pop has shifted the queue.
  always_comb begin
    valid_d   = arb_queue_pop ? (valid_q >> 1) : valid_q;
    push_slot = push ? (~valid_d & {valid_d[DEPTH-2:0], 1'b1}) : '0;
    valid_d |= push_slot;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      ready_q <= 1'b0;
    end else begin
      valid_q <= valid_d;
      ready_q <= !valid_d[DEPTH-1];
    end
  end

  // Entries
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    logic shift;

    if (i + 1 < DEPTH) begin : g_shift
      assign shift = arb_queue_pop && valid_q[i+1];
    end else begin : g_last
      assign shift = 1'b0;
    end

    always_ff @(posedge clk) begin
      if (push_slot[i]) begin
        entry_q[i] <= client_queue_data;
      end else if (shift) begin
        entry_q[i] <= entry_q[(i+1)%DEPTH];
      end
    end
  end

  assign queue_client_ready = ready_q;
  assign queue_arb_valid = valid_q[0];
  assign queue_arb_data = entry_q[0];

endmodule
