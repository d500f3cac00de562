// Bank arbiter beside its copy with mutant row 37 applied, under the scratchpad's reset
module spm_arb_promoted_env #(
    parameter int unsigned PORTS = czn_pkg::SPM_PORTS,
    parameter int unsigned BANKS = 4,
    parameter logic [PORTS-1:0] URGENT_PORTS = PORTS'((1 << czn_pkg::SPM_PORT_OPF_A) |
        (1 << czn_pkg::SPM_PORT_OPF_B) | (1 << czn_pkg::SPM_PORT_OPF_S))
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [PORTS-1:0]            req_valid,
    input logic [PORTS-1:0]            req_urgent,
    input logic [PORTS-1:0][BANKS-1:0] req_banks,
    input logic [PORTS-1:0][BANKS-1:0] req_rmw_banks
);

  logic active_q;
  logic started;
  logic [PORTS-1:0] original_grant;
  logic [PORTS-1:0] original_top;
  logic [BANKS-1:0] original_held;
  logic [PORTS-1:0] mutant_grant;
  logic [PORTS-1:0] mutant_top;
  logic [BANKS-1:0] mutant_held;

  // Arbiter enable as the scratchpad makes it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  czn_spm_arb #(
      .PORTS     (PORTS),
      .BANKS     (BANKS),
      .URGENT_PORTS(URGENT_PORTS)
  ) u_original (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_enable   (active_q),
      .req_valid    (req_valid),
      .req_urgent   (req_urgent),
      .req_banks    (req_banks),
      .req_rmw_banks(req_rmw_banks),
      .req_grant    (original_grant),
      .top_port     (original_top),
      .held_banks   (original_held)
  );

  czn_spm_arb_row37 #(
      .PORTS     (PORTS),
      .BANKS     (BANKS),
      .URGENT_PORTS(URGENT_PORTS)
  ) u_mutant (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_enable   (active_q),
      .req_valid    (req_valid),
      .req_urgent   (req_urgent),
      .req_banks    (req_banks),
      .req_rmw_banks(req_rmw_banks),
      .req_grant    (mutant_grant),
      .top_port     (mutant_top),
      .held_banks   (mutant_held)
  );

  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  // Start in reset, then every output equal in every cycle
  always_comb begin
    if (!started) assume (!rst_n);
    assert (original_grant == mutant_grant);
    assert (original_top == mutant_top);
    assert (original_held == mutant_held);
  end

endmodule
