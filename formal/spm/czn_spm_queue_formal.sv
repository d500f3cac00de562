// Formal harness of the request queues in front of the bank arbiter, wired as
// in the scratchpad, with free pushes, urgency and reset on a reduced bank count
module czn_spm_queue_formal #(
    parameter int unsigned PORTS = czn_pkg::SPM_PORTS,
    parameter int unsigned BANKS = 4,
    parameter logic [PORTS-1:0] URGENT_PORTS = PORTS'((1 << czn_pkg::SPM_PORT_OPF_A) |
        (1 << czn_pkg::SPM_PORT_OPF_B) | (1 << czn_pkg::SPM_PORT_OPF_S)),
    parameter int unsigned AGE_LIMIT = 2,
    parameter bit RANK_CHECKS = 1'b1
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [PORTS-1:0]            push_valid,
    input logic [PORTS-1:0][BANKS-1:0] push_banks,
    input logic [PORTS-1:0][BANKS-1:0] push_merge,
    input logic [PORTS-1:0]            push_urgent
);

  localparam int unsigned ENTRY_W = 2 * BANKS;

  logic active_q;
  logic [PORTS-1:0] urgent_q;
  logic [PORTS-1:0] push_ready;
  logic [PORTS-1:0] head_valid;
  logic [PORTS-1:0][BANKS-1:0] head_banks;
  logic [PORTS-1:0][BANKS-1:0] head_rmw_banks;
  logic [PORTS-1:0] grant;
  logic [PORTS-1:0] top_port;
  logic [BANKS-1:0] held_banks;
  logic started_q;
  logic [PORTS-1:0] full_at_reset_q;
  logic reset_seen_q;
  logic granted_after_reset;

  // Arbiter enable and urgency registers as in the scratchpad
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      urgent_q <= '0;
    end else begin
      active_q <= 1'b1;
      urgent_q <= push_urgent & URGENT_PORTS;
    end
  end

  // Queues. An entry carries the banks and a merge selection; the merge banks are
  // the selected banks of a write port, so they never leave the request's banks.
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    logic [ENTRY_W-1:0] head;

    czn_spm_queue #(
        .WIDTH(ENTRY_W),
        .DEPTH(czn_pkg::SPM_QUEUE_DEPTH)
    ) u_queue (
        .clk               (clk),
        .rst_n             (rst_n),
        .client_queue_valid(push_valid[p]),
        .queue_client_ready(push_ready[p]),
        .client_queue_data ({push_banks[p], push_merge[p]}),
        .queue_arb_valid   (head_valid[p]),
        .queue_arb_data    (head),
        .arb_queue_pop     (grant[p])
    );

    czn_spm_queue_chk #(
        .WIDTH    (ENTRY_W),
        .DEPTH    (czn_pkg::SPM_QUEUE_DEPTH),
        .HEAD_WAIT(2 * PORTS - 1),
        .PUSH_WAIT(4 * PORTS - 1)
    ) u_queue_chk (
        .clk               (clk),
        .rst_n             (rst_n),
        .client_queue_valid(push_valid[p]),
        .queue_client_ready(push_ready[p]),
        .client_queue_data ({push_banks[p], push_merge[p]}),
        .queue_arb_valid   (head_valid[p]),
        .queue_arb_data    (head),
        .arb_queue_pop     (grant[p]),
        .entry_data        (u_queue.entry_q),
        .read_pointer      (u_queue.read_q),
        .write_pointer     (u_queue.write_q),
        .entry_count       (u_queue.count_q)
    );

    assign head_banks[p] = head[ENTRY_W-1:BANKS];
    assign head_rmw_banks[p] = URGENT_PORTS[p] ? '0 : (head[ENTRY_W-1:BANKS] & head[BANKS-1:0]);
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
      .req_valid    (head_valid),
      .req_urgent   (urgent_q),
      .req_banks    (head_banks),
      .req_rmw_banks(head_rmw_banks),
      .req_grant    (grant),
      .top_port     (top_port),
      .held_banks   (held_banks)
  );

  czn_spm_arb_chk #(
      .PORTS       (PORTS),
      .BANKS       (BANKS),
      .WAIT_BOUND  (2 * PORTS - 1),
      .URGENT_PORTS(URGENT_PORTS),
      .AGE_LIMIT   (AGE_LIMIT),
      .RANK_CHECKS (RANK_CHECKS)
  ) u_chk (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_enable   (active_q),
      .req_valid    (head_valid),
      .req_urgent   (urgent_q),
      .req_banks    (head_banks),
      .req_rmw_banks(head_rmw_banks),
      .req_grant    (grant),
      .top_port     (top_port),
      .held_banks   (held_banks),
      .rank_ahead   (u_arb.ahead)
  );

  // Start in reset; rst_n is free afterwards
  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // Both checkers count the same head wait. Stating it lets the induction carry the
  // arbiter's bound over to the queue's ages.
  for (genvar p = 0; p < PORTS; p++) begin : g_link
    always_comb begin
      if (rst_n) begin
        assert (int'(g_port[p].u_queue_chk.wait_q) == int'(u_chk.wait_q[p]));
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

  // A reset that finds a full queue, and a later grant at that port
  always_ff @(posedge clk) begin
    if (!started_q) begin
      full_at_reset_q <= '0;
    end else if (rst_n && !reset_seen_q) begin
      full_at_reset_q <= head_valid & ~push_ready;
    end
    reset_seen_q <= started_q && (reset_seen_q || !rst_n);
  end

  assign granted_after_reset = rst_n && reset_seen_q && (|(grant & full_at_reset_q));

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (granted_after_reset);
    end
  end

endmodule
