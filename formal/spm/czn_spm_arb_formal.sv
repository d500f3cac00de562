// Formal harness of the bank arbiter alone: free queue heads on a reduced bank count
module czn_spm_arb_formal #(
    parameter int unsigned PORTS = czn_pkg::SPM_PORTS,
    parameter int unsigned BANKS = 4,
    parameter logic [PORTS-1:0] URGENT_PORTS = PORTS'((1 << czn_pkg::SPM_PORT_OPF_A) |
        (1 << czn_pkg::SPM_PORT_OPF_B) | (1 << czn_pkg::SPM_PORT_OPF_S)),
    parameter int unsigned AGE_LIMIT = 2
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [PORTS-1:0]            req_valid,
    input logic [PORTS-1:0]            req_urgent,
    input logic [PORTS-1:0][BANKS-1:0] req_banks,
    input logic [PORTS-1:0][BANKS-1:0] req_rmw_banks
);

  logic active_q;
  logic [PORTS-1:0] req_grant;
  logic [PORTS-1:0] top_port;
  logic [BANKS-1:0] held_banks;
  logic started_q;
  logic [PORTS-1:0] pending_q;
  logic [PORTS-1:0][BANKS-1:0] banks_q;
  logic [PORTS-1:0][BANKS-1:0] rmw_banks_q;
  logic [PORTS-1:0][5:0] wait_q;
  logic [PORTS-1:0] at_bound;
  logic [PORTS-1:0] top_prev_q;
  logic [BANKS-1:0] merged_off_turn_q;
  logic [BANKS-1:0] merged_off_turn_d;
  logic turn_lost_to_merge;

  // Same reset behaviour as the scratchpad
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  czn_spm_arb #(
      .PORTS       (PORTS),
      .BANKS       (BANKS),
      .URGENT_PORTS(URGENT_PORTS),
      .AGE_LIMIT   (AGE_LIMIT)
  ) u_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_enable   (active_q),
      .req_valid    (req_valid),
      .req_urgent   (req_urgent),
      .req_banks    (req_banks),
      .req_rmw_banks(req_rmw_banks),
      .req_grant    (req_grant),
      .top_port     (top_port),
      .held_banks   (held_banks)
  );

  czn_spm_arb_chk #(
      .PORTS       (PORTS),
      .BANKS       (BANKS),
      .WAIT_BOUND  (2 * PORTS - 1),
      .URGENT_PORTS(URGENT_PORTS),
      .AGE_LIMIT   (AGE_LIMIT)
  ) u_chk (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_enable   (active_q),
      .req_valid    (req_valid),
      .req_urgent   (req_urgent),
      .req_banks    (req_banks),
      .req_rmw_banks(req_rmw_banks),
      .req_grant    (req_grant),
      .top_port     (top_port),
      .held_banks   (held_banks),
      .rank_ahead   (u_arb.ahead)
  );

  // Queue heads: a head stays, unchanged, until its grant, and the operand
  // ports only read. Urgency is free in every cycle.
  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    pending_q <= req_valid & ~req_grant;
    banks_q <= req_banks;
    rmw_banks_q <= req_rmw_banks;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    for (int unsigned p = 0; p < PORTS; p++) begin
      assume ((req_rmw_banks[p] & ~req_banks[p]) == '0);
      if (URGENT_PORTS[p]) begin
        assume (req_rmw_banks[p] == '0);
      end
      if (started_q && rst_n && pending_q[p]) begin
        assume (req_valid[p]);
        assume (req_banks[p] == banks_q[p]);
        assume (req_rmw_banks[p] == rmw_banks_q[p]);
      end
    end
  end

  // The arbiter's own age and promotion agree with the checker's counts. Stating
  // it shortens the induction.
  for (genvar p = 0; p < PORTS; p++) begin : g_agree
    always_comb begin
      if (rst_n) begin
        assert (int'(u_arb.g_age[p].age_q) ==
                ((int'(u_chk.wait_q[p]) >= AGE_LIMIT) ? AGE_LIMIT : int'(u_chk.wait_q[p])));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (u_arb.promoted_q == u_chk.top_second);
    end
  end

  // Reachability of the bound
  for (genvar p = 0; p < PORTS; p++) begin : g_wait
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q[p] <= '0;
      end else if (active_q && req_valid[p] && !req_grant[p]) begin
        wait_q[p] <= wait_q[p] + 1'b1;
      end else begin
        wait_q[p] <= '0;
      end
    end

    assign at_bound[p] = req_grant[p] && (wait_q[p] == 6'(2 * PORTS - 1));
  end

  // A new turn holder, already waiting in the cycle before, refused on a bank that a
  // port off turn merged in that cycle. The rule on the next port's banks ruled it out.
  always_comb begin
    merged_off_turn_d = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      if (req_grant[p] && !top_port[p]) begin
        merged_off_turn_d |= req_rmw_banks[p];
      end
    end
  end

  always_ff @(posedge clk) begin
    top_prev_q <= top_port;
    merged_off_turn_q <= merged_off_turn_d;
  end

  always_comb begin
    turn_lost_to_merge = 1'b0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      if (top_port[p] && !top_prev_q[p] && pending_q[p] && !req_grant[p] &&
          (|(req_banks[p] & merged_off_turn_q))) begin
        turn_lost_to_merge = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (|at_bound);
      cover (turn_lost_to_merge);
    end
  end

endmodule
