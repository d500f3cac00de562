// Assertions for the scratchpad bank arbiter
module czn_spm_arb_chk #(
    parameter int unsigned PORTS = czn_pkg::SPM_PORTS,
    parameter int unsigned BANKS = 20,
    parameter int unsigned WAIT_BOUND = 2 * PORTS - 1,
    parameter logic [PORTS-1:0] URGENT_PORTS = '0,
    parameter int unsigned AGE_LIMIT = 2,
    // The ranking takes no bank input, so a proof at more banks may leave its checks out.
    // Only the proof reads it.
    /* verilator lint_off UNUSEDPARAM */
    parameter bit RANK_CHECKS = 1'b1
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        arb_enable,
    input logic [PORTS-1:0]            req_valid,
    input logic [PORTS-1:0]            req_urgent,
    input logic [PORTS-1:0][BANKS-1:0] req_banks,
    input logic [PORTS-1:0][BANKS-1:0] req_rmw_banks,
    input logic [PORTS-1:0]            req_grant,
    input logic [PORTS-1:0]            top_port,
    input logic [BANKS-1:0]            held_banks,
    input logic [PORTS-1:0][PORTS-1:0] rank_ahead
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
  logic urgent_rmw;
  localparam int unsigned DIST_W = $clog2(PORTS);
  localparam int unsigned KEY_W = 3 + DIST_W;

  logic [PORTS-1:0][DIST_W-1:0] distance;

  // Reference ranking
  localparam int unsigned CLASS_PROMOTED = 0;
  localparam int unsigned CLASS_URGENT = 1;
  localparam int unsigned CLASS_TURN = 2;
  localparam int unsigned CLASS_AGED = 3;
  localparam int unsigned CLASS_OTHER = 4;

  logic [PORTS-1:0] valid;
  logic [PORTS-1:0] eligible;
  logic [PORTS-1:0][KEY_W-1:0] rank_key;
  logic [PORTS-1:0][PORTS-1:0] ahead_ref;
  logic [PORTS-1:0] claims_ref;
  logic holder_valid;
  logic [BANKS-1:0] holder_banks;
  logic rank_wrong;
  logic rank_not_total;
  logic rank_cycle;
  logic [BANKS-1:0] idle_unexplained;
  logic grant_unexplained;
  logic no_progress;
  logic precedence_lost;
  logic turn_over_urgent;
  logic urgent_over_turn;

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

  // Distance of each port from the pointer, from one constant per pointer position
  always_comb begin
    distance = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      for (int unsigned t = 0; t < PORTS; t++) begin
        if (top_port[t]) begin
          distance[p] |= DIST_W'((p + PORTS - t) % PORTS);
        end
      end
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_potential
    assign over_potential[p] = arb_enable && req_valid[p] &&
        (int'(wait_q[p]) + 2 * int'(distance[p]) + (top_second ? 0 : 1) > WAIT_BOUND);
  end

  // Class and distance of every port, then one key per port
  assign valid = arb_enable ? req_valid : '0;

  always_comb begin
    holder_valid = 1'b0;
    holder_banks = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      eligible[p] = valid[p] && ((req_banks[p] & held_banks) == '0);
      if (top_port[p]) begin
        holder_valid |= valid[p];
        holder_banks |= req_banks[p];
      end
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_key
    logic [2:0] rank_class;

    always_comb begin
      if (top_port[p] && top_second) begin
        rank_class = 3'(CLASS_PROMOTED);
      end else if (URGENT_PORTS[p] && valid[p] && req_urgent[p]) begin
        rank_class = 3'(CLASS_URGENT);
      end else if (top_port[p]) begin
        rank_class = 3'(CLASS_TURN);
      end else if (valid[p] && int'(wait_q[p]) >= AGE_LIMIT) begin
        rank_class = 3'(CLASS_AGED);
      end else begin
        rank_class = 3'(CLASS_OTHER);
      end
    end

    assign rank_key[p] = {rank_class, distance[p]};
  end

  // Claims: the turn holder and urgent heads whenever they have a request, another
  // port when none of its banks is held, and no port that the holder, ranked ahead
  // of it, meets
  always_comb begin
    for (int unsigned q = 0; q < PORTS; q++) begin
      for (int unsigned p = 0; p < PORTS; p++) begin
        ahead_ref[q][p] = rank_key[q] < rank_key[p];
      end
    end
    for (int unsigned p = 0; p < PORTS; p++) begin
      claims_ref[p] = (top_port[p] || (URGENT_PORTS[p] && req_urgent[p])) ? valid[p] : eligible[p];
      for (int unsigned t = 0; t < PORTS; t++) begin
        if (top_port[t] && t != p && valid[t] && ahead_ref[t][p] &&
            (req_banks[t] & req_banks[p]) != '0) begin
          claims_ref[p] = 1'b0;
        end
      end
    end
  end

  // Strict total order: the design's ranking equals the reference, every pair is
  // ordered one way, and no three ports rank in a cycle
  always_comb begin
    rank_wrong = 1'b0;
    rank_not_total = 1'b0;
    rank_cycle = 1'b0;
    for (int unsigned q = 0; q < PORTS; q++) begin
      rank_not_total |= rank_ahead[q][q];
      for (int unsigned p = 0; p < PORTS; p++) begin
        rank_wrong |= arb_enable && (rank_ahead[q][p] != ahead_ref[q][p]);
        if (p != q) begin
          rank_not_total |= rank_ahead[q][p] == rank_ahead[p][q];
        end
        for (int unsigned r = 0; r < PORTS; r++) begin
          rank_cycle |= rank_ahead[q][p] && rank_ahead[p][r] && rank_ahead[r][q];
        end
      end
    end
  end

  // Idle banks
  // A bank that a waiting head wants may stay idle only when one of that head's
  // banks is held or a port ranked ahead of it claims one of them, and a head is
  // granted only when neither holds.
  always_comb begin
    idle_unexplained  = '0;
    grant_unexplained = 1'b0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      logic refused;

      refused = (req_banks[p] & held_banks) != '0;
      for (int unsigned q = 0; q < PORTS; q++) begin
        refused |= ahead_ref[q][p] && claims_ref[q] && (req_banks[q] & req_banks[p]) != '0;
      end
      idle_unexplained |= (valid[p] && !refused) ? (req_banks[p] & ~bank_taken) : '0;
      grant_unexplained |= req_grant[p] && refused;
    end
    no_progress = 1'b0;

    for (int unsigned p = 0; p < PORTS; p++) begin
      no_progress |= eligible[p] && (top_port[p] || !holder_valid || (req_banks[p] & holder_banks) == '0);
    end
    // An urgent head keeps its banks while one of them is held, which can idle a cycle
    for (int unsigned p = 0; p < PORTS; p++) begin
      no_progress &= !(URGENT_PORTS[p] && req_urgent[p] && valid[p] && !eligible[p]);
    end
    no_progress &= req_grant == '0;
  end

  // Urgency precedence
  // A port of the aged or the lowest class may take a bank that an urgent
  // operand head wants, held or not, only when that head is itself behind the
  // promoted holder.
  always_comb begin
    precedence_lost = 1'b0;
    turn_over_urgent = 1'b0;
    urgent_over_turn = 1'b0;
    urgent_rmw = 1'b0;
    for (int unsigned h = 0; h < PORTS; h++) begin
      urgent_rmw |= URGENT_PORTS[h] && req_valid[h] && (|req_rmw_banks[h]);
      for (int unsigned l = 0; l < PORTS; l++) begin
        if (URGENT_PORTS[h] && req_urgent[h] && valid[h] && l != h && req_grant[l] &&
            (req_banks[l] & req_banks[h]) != '0) begin
          if (top_port[l]) begin
            turn_over_urgent |= top_second;
          end else if (rank_key[l][KEY_W-1:DIST_W] >= 3'(CLASS_AGED) && claims_ref[h]) begin
            precedence_lost = 1'b1;
          end
        end
        if (URGENT_PORTS[h] && req_urgent[h] && req_grant[h] && top_port[l] && valid[l] &&
            !top_second && (req_banks[l] & req_banks[h]) != '0) begin
          urgent_over_turn = 1'b1;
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
      assert (!urgent_rmw);
      assert (!rmw_outside_banks);
      if (RANK_CHECKS) begin
        assert (!rank_wrong);
        assert (!rank_not_total);
        assert (!rank_cycle);
      end
      assert (idle_unexplained == '0);
      assert (!grant_unexplained);
      assert (!no_progress);
      cover (turn_over_urgent);
      cover (urgent_over_turn);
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

  a_urgent_precedence :
  assert property (@(posedge clk) disable iff (!rst_n) !precedence_lost)
  else $error("czn_spm_arb: urgent operand head lost a bank to a port of a lower class");

  a_urgent_no_merge :
  assert property (@(posedge clk) disable iff (!rst_n) !urgent_rmw)
  else $error("czn_spm_arb: urgent port with a read-modify-write");

  a_rank_reference :
  assert property (@(posedge clk) disable iff (!rst_n) !rank_wrong)
  else $error("czn_spm_arb: ranking differs from class and distance");

  a_rank_total :
  assert property (@(posedge clk) disable iff (!rst_n) !rank_not_total)
  else $error("czn_spm_arb: a pair of ports not ordered exactly one way");

  a_rank_acyclic :
  assert property (@(posedge clk) disable iff (!rst_n) !rank_cycle)
  else $error("czn_spm_arb: three ports rank in a cycle");

  a_idle_bank :
  assert property (@(posedge clk) disable iff (!rst_n) idle_unexplained == '0)
  else $error("czn_spm_arb: bank %h idle under a head that nothing holds off", idle_unexplained);

  a_grant_rule :
  assert property (@(posedge clk) disable iff (!rst_n) !grant_unexplained)
  else $error("czn_spm_arb: grant on a held bank or under a claim ranked ahead");

  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) !no_progress)
  else $error("czn_spm_arb: no grant although a head is free of held and turn banks");

  c_turn_over_urgent :
  cover property (@(posedge clk) disable iff (!rst_n) turn_over_urgent);

  c_urgent_over_turn :
  cover property (@(posedge clk) disable iff (!rst_n) urgent_over_turn);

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
