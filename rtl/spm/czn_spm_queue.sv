// Request queue in front of one scratchpad port. Ready is a register that is
// high while the queue has room. The entries form a ring, so the grant moves
// only the read pointer and never reaches the load enables of the wide entries.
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

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [DEPTH-1:0][WIDTH-1:0] entry_q;
  logic [PTR_W-1:0] read_q;
  logic [PTR_W-1:0] write_q;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_d;
  logic ready_q;
  logic push;

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_depth
    $error("czn_spm_queue: the depth must be a power of two of at least two");
  end

  assign push = client_queue_valid && ready_q;
  assign count_d = count_q + COUNT_W'(push) - COUNT_W'(arb_queue_pop);

  // Pointers and occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q  <= '0;
      write_q <= '0;
      count_q <= '0;
      ready_q <= 1'b0;
    end else begin
      if (arb_queue_pop) begin
        read_q <= read_q + 1'b1;
      end
      if (push) begin
        write_q <= write_q + 1'b1;
      end
      count_q <= count_d;
      ready_q <= count_d < COUNT_W'(DEPTH);
    end
  end

  // Entries
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    always_ff @(posedge clk) begin
      if (push && write_q == PTR_W'(i)) begin
        entry_q[i] <= client_queue_data;
      end
    end
  end

  assign queue_client_ready = ready_q;
  assign queue_arb_valid = count_q != '0;
  assign queue_arb_data = entry_q[read_q];

endmodule
