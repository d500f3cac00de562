// Cycle, matrix-busy and MAC counters with a high word latched on each low-word read
module czn_cmd_perf
  import czn_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         regs_perf_clear,
    input  logic [ 2:0]                  regs_perf_latch,
    input  logic                         opf_cmd_busy,
    input  logic [15:0]                  opf_cmd_macs,
    output logic [ 2:0][AXIL_DATA_W-1:0] perf_regs_low,
    output logic [ 2:0][AXIL_DATA_W-1:0] perf_regs_high
);

  localparam int unsigned CYCLES = 0;
  localparam int unsigned BUSY = 1;
  localparam int unsigned MACS = 2;

  logic [2:0][AXIL_DATA_W-1:0] low_q;
  logic [2:0][AXIL_DATA_W-1:0] high_q;
  logic [2:0] carry_q;
  logic [2:0][AXIL_DATA_W-1:0] latched_q;
  logic [2:0][AXIL_DATA_W-1:0] step;
  logic busy_q;
  logic [15:0] macs_q;

  // The inputs come from the far side of the matrix path, so we flop them before the adders
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      macs_q <= '0;
    end else begin
      busy_q <= opf_cmd_busy;
      macs_q <= opf_cmd_macs;
    end
  end

  assign step[CYCLES] = AXIL_DATA_W'(1);
  assign step[BUSY]   = AXIL_DATA_W'(busy_q);
  assign step[MACS]   = AXIL_DATA_W'(macs_q);

  // Counters
  // Each 64-bit count is two 32-bit halves with the carry between them in a flop, so the high
  // half trails by one cycle. A read of the low half latches the high half with that carry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q <= '0;
      high_q <= '0;
      carry_q <= '0;
      latched_q <= '0;
    end else begin
      for (int i = 0; i < 3; i++) begin
        if (regs_perf_clear) begin
          low_q[i]   <= '0;
          high_q[i]  <= '0;
          carry_q[i] <= 1'b0;
        end else begin
          {carry_q[i], low_q[i]} <= {1'b0, low_q[i]} + {1'b0, step[i]};
          high_q[i] <= high_q[i] + AXIL_DATA_W'(carry_q[i]);
        end
        if (regs_perf_latch[i]) begin
          latched_q[i] <= high_q[i] + AXIL_DATA_W'(carry_q[i]);
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      perf_regs_low[i]  = low_q[i];
      perf_regs_high[i] = latched_q[i];
    end
  end

endmodule
