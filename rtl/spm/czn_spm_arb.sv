// Bank arbiter of the scratchpad. Every cycle it grants a set of requests
// whose banks are disjoint. A rotating pointer gives each port a turn, and the
// port on turn holds its banks even while it waits. The operand ports win bank
// conflicts against the other ports unless those have waited AGE_LIMIT cycles
// or are in the second cycle of their turn, so the grid keeps its rate and every
// wait stays bounded. All ports are resolved in parallel, not in a serial chain.
module czn_spm_arb #(
    parameter int unsigned PORTS = czn_pkg::SPM_PORTS,
    parameter int unsigned BANKS = 20,
    parameter logic [PORTS-1:0] HIGH_PORTS = '0,
    parameter int unsigned AGE_LIMIT = 2
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        arb_enable,
    input  logic [PORTS-1:0]            req_valid,
    input  logic [PORTS-1:0][BANKS-1:0] req_banks,
    input  logic [PORTS-1:0][BANKS-1:0] req_rmw_banks,
    output logic [PORTS-1:0]            req_grant,
    output logic [PORTS-1:0]            top_port,
    output logic [BANKS-1:0]            held_banks
);

  // A turn lasts at most two cycles, because the holder's banks are reserved in
  // the first against every port that can merge, a merge holds a bank for one
  // cycle only, and the holder ranks first in the second. A new request may find
  // the pointer just past it, wait two cycles for each of the other ports, and
  // then one more on its own turn.
  localparam int unsigned SPM_WAIT_BOUND = 2 * PORTS - 1;
  localparam int unsigned AGE_W = $clog2(AGE_LIMIT + 1);

  logic [PORTS-1:0] top_q;
  logic promoted_q;
  // Operand ports never age, so their entries are constant and unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PORTS-1:0] aged;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PORTS-1:0] next_port;
  logic [BANKS-1:0] held_q;
  logic [BANKS-1:0] held_d;
  logic [PORTS-1:0] valid;
  logic [PORTS-1:0] eligible;
  logic [PORTS-1:0] claims;
  logic [PORTS-1:0] first;
  logic [PORTS-1:0] advance_top;
  logic advance;

  // Bit t of closer_mask(q, p) is set when q is nearer than p to the pointer at port t
  function automatic logic [PORTS-1:0] closer_mask(int unsigned q, int unsigned p);
    logic [PORTS-1:0] mask;
    for (int unsigned t = 0; t < PORTS; t++) begin
      mask[t] = ((q + PORTS - t) % PORTS) < ((p + PORTS - t) % PORTS);
    end
    return mask;
  endfunction

  assign valid = arb_enable ? req_valid : '0;
  assign next_port = {top_q[PORTS-2:0], top_q[PORTS-1]};

  // Turn holder
  // An operand port ranks first on its turn at once, any other port once promoted.
  assign first = top_q & (HIGH_PORTS | {PORTS{promoted_q}});

  // Eligibility and claims
  for (genvar p = 0; p < PORTS; p++) begin : g_eligible
    assign eligible[p] = valid[p] && !(|(req_banks[p] & held_q));
    assign claims[p]   = top_q[p] ? valid[p] : eligible[p];
  end

  // Conflicts with higher rank
  // Below the first place, the operand ports rank ahead of the other ports unless
  // those have aged. The other ports rank among themselves by distance from the
  // pointer, the turn holder first, so the holder's banks are safe from merges.
  for (genvar p = 0; p < PORTS; p++) begin : g_grant
    logic [PORTS-1:0] blocked_by;

    for (genvar q = 0; q < PORTS; q++) begin : g_other
      if (q == p) begin : g_self
        assign blocked_by[q] = 1'b0;
      end else begin : g_pair
        localparam logic [PORTS-1:0] CLOSER = closer_mask(q, p);

        logic ahead;

        if (HIGH_PORTS[q] && HIGH_PORTS[p]) begin : g_high_high
          assign ahead = first[q] || (!first[p] && (|(top_q & CLOSER)));
        end else if (HIGH_PORTS[q]) begin : g_high_low
          assign ahead = first[q] || (!first[p] && !aged[p]);
        end else if (HIGH_PORTS[p]) begin : g_low_high
          assign ahead = first[q] || (!first[p] && aged[q]);
        end else begin : g_low_low
          assign ahead = |(top_q & CLOSER);
        end

        assign blocked_by[q] = ahead && claims[q] && (|(req_banks[q] & req_banks[p]));
      end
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

  // Age of each waiting request
  for (genvar p = 0; p < PORTS; p++) begin : g_age
    if (HIGH_PORTS[p]) begin : g_none
      assign aged[p] = 1'b0;
    end else begin : g_count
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
