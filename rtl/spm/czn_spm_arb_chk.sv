// Assertions for the scratchpad bank arbiter
module czn_spm_arb_chk #(
    parameter int unsigned PORTS = czn_pkg::SPM_PORTS,
    parameter int unsigned BANKS = 20,
    parameter int unsigned WAIT_BOUND = 2 * PORTS - 1,
    parameter logic [PORTS-1:0] HIGH_PORTS = '0,
    parameter int unsigned AGE_LIMIT = 2
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        arb_enable,
    input logic [PORTS-1:0]            req_valid,
    input logic [PORTS-1:0][BANKS-1:0] req_banks,
    input logic [PORTS-1:0][BANKS-1:0] req_rmw_banks,
    input logic [PORTS-1:0]            req_grant,
    input logic [PORTS-1:0]            top_port,
    input logic [BANKS-1:0]            held_banks
);

  localparam int unsigned WAIT_W = $clog2(WAIT_BOUND + 2);
  localparam logic [WAIT_W-1:0] WAIT_MAX = {WAIT_W{1'b1}};

  logic [PORTS-1:0][WAIT_W-1:0] wait_q;
  logic [PORTS-1:0] over_bound;
  logic [BANKS-1:0] bank_taken;
  logic overlap;
  logic top_waited_q;
  logic [PORTS-1:0] top_prev_q;
  logic top_granted;
  logic top_valid;
  logic top_second_missed;
  logic grant_without_request;
  logic grant_on_held;
  logic top_not_onehot;
  logic rmw_outside_banks;
  logic top_second;
  logic [PORTS-1:0] over_potential;
  logic [PORTS-1:0] high_eligible;
  logic precedence_lost;
  logic high_rmw;
  logic turn_over_high;
  logic aged_over_high;
  int unsigned top_index;

  // Waiting time per port
  for (genvar p = 0; p < PORTS; p++) begin : g_wait
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q[p] <= '0;
      end else if (req_valid[p] && !req_grant[p] && arb_enable) begin
        if (wait_q[p] != WAIT_MAX) begin
          wait_q[p] <= wait_q[p] + 1'b1;
        end
      end else begin
        wait_q[p] <= '0;
      end
    end

    assign over_bound[p] = req_valid[p] && (wait_q[p] > WAIT_W'(WAIT_BOUND));
  end

  // Banks claimed by more than one grant
  always_comb begin
    bank_taken = '0;
    overlap = 1'b0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      if (req_grant[p]) begin
        overlap |= |(bank_taken & req_banks[p]);
        bank_taken |= req_banks[p];
      end
    end
  end

  // A top port that waited one cycle has no held bank in its way
  assign top_granted = |(top_port & req_grant);
  assign top_valid   = |(top_port & req_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_waited_q <= 1'b0;
      top_prev_q   <= '0;
    end else begin
      top_waited_q <= arb_enable && top_valid && !top_granted;
      top_prev_q   <= top_port;
    end
  end

  assign top_second_missed = top_second && top_valid && !top_granted;
  // Turns left before a waiting port is granted
  // A port at distance d from the top still has at most two cycles per port
  // ahead of it plus one of its own, less one if the top has already waited.
  assign top_second = top_waited_q && (top_prev_q == top_port);

  always_comb begin
    top_index = 0;
    for (int unsigned t = 0; t < PORTS; t++) begin
      if (top_port[t]) begin
        top_index = t;
      end
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_potential
    int unsigned distance;
    int unsigned remaining;

    assign distance = (p + PORTS - top_index) % PORTS;
    assign remaining = 2 * distance + (top_second ? 0 : 1);
    assign over_potential[p] = arb_enable && req_valid[p] &&
        (int'(wait_q[p]) + remaining > WAIT_BOUND);
  end

  // Operand precedence
  // Only a port in the second cycle of its turn, or one that has waited AGE_LIMIT
  // cycles, may take a bank from an eligible operand port.
  for (genvar h = 0; h < PORTS; h++) begin : g_high
    if (HIGH_PORTS[h]) begin : g_class
      assign high_eligible[h] = arb_enable && req_valid[h] && !(|(req_banks[h] & held_banks));
    end else begin : g_other
      assign high_eligible[h] = 1'b0;
    end
  end

  always_comb begin
    precedence_lost = 1'b0;
    turn_over_high = 1'b0;
    aged_over_high = 1'b0;
    high_rmw = 1'b0;
    for (int unsigned h = 0; h < PORTS; h++) begin
      high_rmw |= HIGH_PORTS[h] && req_valid[h] && (|req_rmw_banks[h]);
      for (int unsigned l = 0; l < PORTS; l++) begin
        if (!HIGH_PORTS[l] && req_grant[l] && high_eligible[h] &&
            (|(req_banks[l] & req_banks[h]))) begin
          if (top_port[l] && top_second) begin
            turn_over_high = 1'b1;
          end else if (int'(wait_q[l]) >= AGE_LIMIT) begin
            aged_over_high = 1'b1;
          end else begin
            precedence_lost = 1'b1;
          end
        end
      end
    end
  end

  assign grant_without_request = |(req_grant & ~req_valid) || (!arb_enable && (|req_grant));
  assign top_not_onehot = (top_port == '0) || ((top_port & (top_port - 1'b1)) != '0);

  always_comb begin
    grant_on_held = 1'b0;
    rmw_outside_banks = 1'b0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      grant_on_held |= req_grant[p] && (|(req_banks[p] & held_banks));
      rmw_outside_banks |= req_valid[p] && (|(req_rmw_banks[p] & ~req_banks[p]));
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (!overlap);
      assert (!grant_without_request);
      assert (!grant_on_held);
      assert (!top_not_onehot);
      assert (!top_second_missed);
      assert (!(|over_bound));
      assert (!(|over_potential));
      assert (!precedence_lost);
      cover (turn_over_high);
      cover (aged_over_high);
    end
  end
`else
  a_disjoint_grants :
  assert property (@(posedge clk) disable iff (!rst_n) !overlap)
  else $error("czn_spm_arb: two grants share a bank");

  a_grant_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) !grant_without_request)
  else $error("czn_spm_arb: grant without a request");

  a_no_grant_on_held_bank :
  assert property (@(posedge clk) disable iff (!rst_n) !grant_on_held)
  else $error("czn_spm_arb: grant on a bank in its merge cycle");

  a_top_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) !top_not_onehot)
  else $error("czn_spm_arb: top pointer not one-hot");

  a_top_second_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !top_second_missed)
  else $error("czn_spm_arb: top port refused in its second cycle");

  a_rmw_within_banks :
  assert property (@(posedge clk) disable iff (!rst_n) !rmw_outside_banks)
  else $error("czn_spm_arb: merge bank outside the request's banks");

  a_operand_precedence :
  assert property (@(posedge clk) disable iff (!rst_n) !precedence_lost)
  else $error("czn_spm_arb: operand port lost a bank to a port without precedence");

  a_operand_no_merge :
  assert property (@(posedge clk) disable iff (!rst_n) !high_rmw)
  else $error("czn_spm_arb: operand port with a read-modify-write");

  c_turn_over_operand :
  cover property (@(posedge clk) disable iff (!rst_n) turn_over_high);

  c_aged_over_operand :
  cover property (@(posedge clk) disable iff (!rst_n) aged_over_high);

  for (genvar p = 0; p < PORTS; p++) begin : g_bound
    a_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n) !over_bound[p])
    else $error("czn_spm_arb: port %0d waited more than %0d cycles", p, WAIT_BOUND);

    a_wait_potential :
    assert property (@(posedge clk) disable iff (!rst_n) !over_potential[p])
    else $error("czn_spm_arb: port %0d is further from a grant than its wait allows", p);
  end
`endif

endmodule
