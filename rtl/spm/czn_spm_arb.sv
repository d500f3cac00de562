// Bank arbiter of the scratchpad. Every cycle it ranks the queue heads in one
// strict order, first by class and then by distance from a rotating pointer,
// and grants each head that no port ranked ahead of it claims a bank of. The
// port on turn claims its banks even while it waits, and ranks first once it
// has been refused, so every turn ends within two cycles. All ports are
// resolved in parallel, not in a serial chain.
module czn_spm_arb #(
    parameter int unsigned PORTS = czn_pkg::SPM_PORTS,
    parameter int unsigned BANKS = 20,
    parameter logic [PORTS-1:0] URGENT_PORTS = '0,
    parameter int unsigned AGE_LIMIT = 2
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        arb_enable,
    input  logic [PORTS-1:0]            req_valid,
    input  logic [PORTS-1:0]            req_urgent,
    input  logic [PORTS-1:0][BANKS-1:0] req_banks,
    input  logic [PORTS-1:0][BANKS-1:0] req_rmw_banks,
    output logic [PORTS-1:0]            req_grant,
    output logic [PORTS-1:0]            top_port,
    output logic [BANKS-1:0]            held_banks
);

  // A head waits at most two cycles for each other port's turn and one of its
  // own. In the first cycle of a turn only urgent reads rank ahead of the
  // holder, and they never hold a bank, so the promoted holder always wins.
  localparam int unsigned SPM_WAIT_BOUND = 2 * PORTS - 1;
  localparam int unsigned AGE_W = $clog2(AGE_LIMIT + 1);

  logic [PORTS-1:0] top_q;
  logic promoted_q;
  logic [PORTS-1:0] aged;
  logic [PORTS-1:0] next_port;
  logic [BANKS-1:0] held_q;
  logic [BANKS-1:0] held_d;
  logic [PORTS-1:0] valid;
  logic [PORTS-1:0] urgent;
  logic [PORTS-1:0] eligible;
  logic [PORTS-1:0] claims;
  logic [PORTS-1:0] advance_top;
  logic advance;
  logic top_valid;
  logic [BANKS-1:0] top_banks;

  // Classes, highest first; each port is in exactly one
  logic [PORTS-1:0] class_promoted;
  logic [PORTS-1:0] class_urgent;
  logic [PORTS-1:0] class_turn;
  logic [PORTS-1:0] class_aged;
  logic [PORTS-1:0] class_other;

  // Row q of ahead is set at column p when port q ranks ahead of port p
  logic [PORTS-1:0][PORTS-1:0] ahead;
  logic [PORTS-1:0] top_ahead;

  // Bit t of closer_mask(q, p) is set when q is nearer than p to the pointer at port t
  function automatic logic [PORTS-1:0] closer_mask(int unsigned q, int unsigned p);
    logic [PORTS-1:0] mask;
    for (int unsigned t = 0; t < PORTS; t++) begin
      mask[t] = ((q + PORTS - t) % PORTS) < ((p + PORTS - t) % PORTS);
    end
    return mask;
  endfunction

  assign valid = arb_enable ? req_valid : '0;
  assign urgent = valid & req_urgent & URGENT_PORTS;
  assign next_port = {top_q[PORTS-2:0], top_q[PORTS-1]};

  // Classes
  assign class_promoted = top_q & {PORTS{promoted_q}};
  assign class_urgent = urgent & ~class_promoted;
  assign class_turn = top_q & ~class_promoted & ~class_urgent;
  assign class_aged = aged & ~top_q & ~class_urgent;
  assign class_other = ~(class_promoted | class_urgent | class_turn | class_aged);

  // Ranking
  for (genvar q = 0; q < PORTS; q++) begin : g_rank_row
    for (genvar p = 0; p < PORTS; p++) begin : g_rank
      if (q == p) begin : g_self
        assign ahead[q][p] = 1'b0;
      end else begin : g_pair
        localparam logic [PORTS-1:0] CLOSER = closer_mask(q, p);

        logic higher_class;
        logic same_class;

        assign higher_class = (class_promoted[q] && !class_promoted[p]) ||
            (class_urgent[q] && (class_turn[p] || class_aged[p] || class_other[p])) ||
            (class_turn[q] && (class_aged[p] || class_other[p])) ||
            (class_aged[q] && class_other[p]);
        assign same_class = (class_urgent[q] && class_urgent[p]) ||
            (class_aged[q] && class_aged[p]) || (class_other[q] && class_other[p]);
        assign ahead[q][p] = higher_class || (same_class && (|(top_q & CLOSER)));
      end
    end
  end

  // Turn holder's claim
  always_comb begin
    top_banks = '0;
    top_ahead = '0;
    for (int unsigned q = 0; q < PORTS; q++) begin
      if (top_q[q]) begin
        top_banks |= req_banks[q];
        top_ahead |= ahead[q];
      end
    end
  end

  assign top_valid = |(top_q & valid);

  // Eligibility and claims
  // A port that the turn holder already blocks claims nothing, so that it
  // cannot block a port behind it in turn. An urgent head claims its banks even
  // while one is held, so that merges on alternate banks cannot keep it out.
  for (genvar p = 0; p < PORTS; p++) begin : g_claim
    logic behind_top;

    assign behind_top  = top_valid && top_ahead[p] && (|(top_banks & req_banks[p]));
    assign eligible[p] = valid[p] && !(|(req_banks[p] & held_q));
    assign claims[p]   = top_q[p] ? valid[p] : ((urgent[p] ? valid[p] : eligible[p]) && !behind_top);
  end

  // Grants
  for (genvar p = 0; p < PORTS; p++) begin : g_grant
    logic [PORTS-1:0] blocked_by;

    for (genvar q = 0; q < PORTS; q++) begin : g_other
      assign blocked_by[q] = ahead[q][p] && claims[q] && (|(req_banks[q] & req_banks[p]));
    end

    assign req_grant[p] = eligible[p] && !(|blocked_by);
  end

  // Pointer and promotion
  // A turn holder that was not granted is promoted for the next cycle.
  assign advance_top = top_q & (req_grant | ~valid);
  assign advance = |advance_top;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_q <= PORTS'(1);
    end else if (advance) begin
      top_q <= next_port;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      promoted_q <= 1'b0;
    end else begin
      promoted_q <= !advance;
    end
  end

  // Age of each waiting head
  for (genvar p = 0; p < PORTS; p++) begin : g_age
    logic [AGE_W-1:0] age_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        age_q <= '0;
      end else if (!valid[p] || req_grant[p]) begin
        age_q <= '0;
      end else if (!aged[p]) begin
        age_q <= age_q + 1'b1;
      end
    end

    assign aged[p] = (age_q == AGE_W'(AGE_LIMIT));
  end

  // Second cycle of a read-modify-write
  always_comb begin
    held_d = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      if (req_grant[p]) begin
        held_d |= req_rmw_banks[p];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_d;
    end
  end

  assign top_port   = top_q;
  assign held_banks = held_q;

endmodule
