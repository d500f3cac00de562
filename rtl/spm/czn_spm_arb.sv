// Bank arbiter of the scratchpad. Every cycle it grants a set of requests
// whose banks are disjoint, with priority rotating from a top port. A request
// loses to any higher-priority request that could be granted on a shared bank,
// and a requesting top port holds its banks even while it waits, so we resolve
// all ports in parallel rather than in a serial chain. The pointer moves on once
// the top port is granted or idle, which bounds every wait (SPM_WAIT_BOUND).
module czn_spm_arb #(
    parameter int unsigned PORTS = czn_pkg::SPM_PORTS,
    parameter int unsigned BANKS = 20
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

  // A requesting top port is granted by its second cycle, because its banks
  // are reserved in the first and a merge holds a bank for one cycle only. A
  // new request may find the pointer just past it, wait two cycles for each of
  // the other ports, and then one more as top.
  localparam int unsigned SPM_WAIT_BOUND = 2 * PORTS - 1;

  logic [PORTS-1:0] top_q;
  logic [PORTS-1:0] next_port;
  logic [BANKS-1:0] held_q;
  logic [BANKS-1:0] held_d;
  logic [BANKS-1:0] next_banks;
  logic [PORTS-1:0] valid;
  logic [PORTS-1:0] eligible;
  logic [PORTS-1:0] claims;
  logic [PORTS-1:0] advance_top;
  logic advance;

  // Priority order
  // Bit t of ahead_mask(q, p) is set when q comes before p with port t on top.
  function automatic logic [PORTS-1:0] ahead_mask(int unsigned q, int unsigned p);
    logic [PORTS-1:0] mask;
    for (int unsigned t = 0; t < PORTS; t++) begin
      mask[t] = ((q + PORTS - t) % PORTS) < ((p + PORTS - t) % PORTS);
    end
    return mask;
  endfunction

  assign valid = arb_enable ? req_valid : '0;
  assign next_port = {top_q[PORTS-2:0], top_q[PORTS-1]};

  always_comb begin
    next_banks = '0;
    for (int unsigned k = 0; k < PORTS; k++) begin
      if (next_port[k] && valid[k]) begin
        next_banks |= req_banks[k];
      end
    end
  end

  // Eligibility alone
  // A read-modify-write from below the top two ports stays off the banks of the
  // next port in turn, so that port can find a held bank only after a merge by
  // the top port itself.
  for (genvar p = 0; p < PORTS; p++) begin : g_eligible
    logic held_hit;
    logic rmw_hit;

    assign held_hit = |(req_banks[p] & held_q);
    assign rmw_hit = !top_q[p] && !next_port[p] && (|(req_rmw_banks[p] & next_banks));
    assign eligible[p] = valid[p] && !held_hit && !rmw_hit;
    assign claims[p] = top_q[p] ? valid[p] : eligible[p];
  end

  // Conflicts with higher priority
  for (genvar p = 0; p < PORTS; p++) begin : g_grant
    logic [PORTS-1:0] blocked_by;

    for (genvar q = 0; q < PORTS; q++) begin : g_other
      if (q == p) begin : g_self
        assign blocked_by[q] = 1'b0;
      end else begin : g_pair
        localparam logic [PORTS-1:0] AHEAD = ahead_mask(q, p);

        assign blocked_by[q] = (|(top_q & AHEAD)) && claims[q] && (|(req_banks[q] & req_banks[p]));
      end
    end

    assign req_grant[p] = eligible[p] && !(|blocked_by);
  end

  // Pointer
  assign advance_top = top_q & (req_grant | ~valid);
  assign advance = |advance_top;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_q <= PORTS'(1);
    end else if (advance) begin
      top_q <= next_port;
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
