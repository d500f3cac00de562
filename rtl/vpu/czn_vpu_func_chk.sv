// Assertions for czn_vpu_func: handshake, fixed latency and the write port
module czn_vpu_func_chk
  import czn_vpu_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     issue_func_valid,
    input logic     func_issue_ready,
    input reg_idx_t issue_func_rd,
    input logic     func_write_valid,
    input reg_idx_t func_write_rd,
    input logic     func_busy
);

  // Cycles from the cycle that takes an instruction to the cycle of its write
  localparam int unsigned LATENCY = 14;
  localparam int unsigned INTERVAL = 4;

  logic issue_accept;
  logic settled_q;
  logic checks_off;
  logic [LATENCY-1:0] accept_history_q;
  reg_idx_t [LATENCY-1:0] rd_history_q;

  assign issue_accept = issue_func_valid && func_issue_ready;

  // Taken instructions of the last LATENCY cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_history_q <= '0;
    end else begin
      accept_history_q <= {accept_history_q[LATENCY-2:0], issue_accept};
    end
  end

  always_ff @(posedge clk) begin
    rd_history_q <= {rd_history_q[LATENCY-2:0], issue_func_rd};
  end

  // Reset as seen at this clock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

  // Multi-cycle properties also end at the first edge after a reset, because a gated
  // clock can stop for the whole reset and Verilator tests disable iff at edges only
  assign checks_off = !rst_n || !settled_q;

  // Handshake
  valid_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) issue_func_valid |-> func_issue_ready);

  control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {func_issue_ready, func_write_valid, func_busy}
  ));

  ready_after_interval :
  assert property (@(posedge clk) disable iff (checks_off)
      issue_accept |=> !func_issue_ready [* (INTERVAL - 1)] ##1 func_issue_ready);

  // Every instruction writes once, a fixed time later, to its own register
  write_follows_issue :
  assert property (@(posedge clk) disable iff (checks_off)
      issue_accept |-> ##LATENCY func_write_valid);

  write_has_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      func_write_valid |-> accept_history_q[LATENCY-1]);

  write_register :
  assert property (@(posedge clk) disable iff (!rst_n)
      func_write_valid |-> func_write_rd == rd_history_q[LATENCY-1]);

  idle_means_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) !func_busy |-> !func_write_valid);

endmodule
