// Sixteen counting semaphores with one combined update per cycle.
// Each semaphore moves by old - dispatch wait + completion signal + host delta in one step.
// The hardware terms go first: a completion whose signals would push any semaphore past the
// maximum applies none of them and reports an overflow, and we accept the host delta only if
// the full sum stays within 0 to SEM_MAX. Completion signals and host writes both arrive from
// flops loaded a cycle ahead, so the update starts from registers.
module czn_cmd_sem
  import czn_pkg::*;
  import czn_cmd_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic        [      RINGS-1:0]            dispatch_sem_take,
    input  sem_op_t     [      RINGS-1:0]            fetch_ring_wait0,
    input  sem_op_t     [      RINGS-1:0]            fetch_ring_wait1,
    input  sem_select_t [      RINGS-1:0]            fetch_ring_wait0_select,
    input  sem_select_t [      RINGS-1:0]            fetch_ring_wait1_select,
    input  logic                                     cpl_sem_load,
    input  sem_op_t                                  cpl_sem_next_signal0,
    input  sem_op_t                                  cpl_sem_next_signal1,
    input  logic                                     cpl_sem_valid,
    // The issue register's signals go to the checker only
    /* verilator lint_off UNUSEDSIGNAL */
    input  sem_op_t                                  cpl_sem_signal0,
    input  sem_op_t                                  cpl_sem_signal1,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                     sem_cpl_overflow,
    input  logic                                     regs_sem_write_valid,
    // The index goes to the checker and the coverage monitor only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [  SEM_IDX_W-1:0]            regs_sem_write_index,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [       SEMS-1:0]            regs_sem_write_select,
    input  logic        [AXIL_DATA_W-1:0]            regs_sem_write_delta,
    output logic                                     sem_regs_answer_ok,
    output logic        [       SEMS-1:0][SEM_W-1:0] sem_ring_count
);

  // Sums carry three guard bits above the count and a sign
  localparam int unsigned SUM_W = SEM_W + 4;
  localparam logic signed [SUM_W-1:0] SUM_MAX = SUM_W'(SEM_MAX);
  localparam int unsigned DELTA_W = SEM_W + 2;

  typedef logic signed [SUM_W-1:0] sum_t;

  logic [SEMS-1:0][SEM_W-1:0] count_q;
  logic [SEMS-1:0][SEM_W-1:0] next_increment;
  logic [SEMS-1:0][SEM_W-1:0] increment_q;
  logic [SEMS-1:0][SEM_W-1:0] bound_q;
  logic [SEMS-1:0] over;
  logic signal_applied;
  logic [SEMS-1:0] signal_lands;
  logic [SEMS-1:0][RINGS-1:0] waiting;
  logic [SEMS-1:0][RINGS-1:0] sem_take;
  logic any_take;
  sum_t [SEMS-1:0] own_plain;
  sum_t [SEMS-1:0] own_signalled;
  sum_t [SEMS-1:0][RINGS-1:0] own_plain_by_ring;
  sum_t [SEMS-1:0][RINGS-1:0] own_signalled_by_ring;
  sum_t hardware[SEMS];
  sum_t update[SEMS];
  logic delta_fits;
  logic host_write;
  sum_t host_delta;
  sum_t host_low;
  sum_t host_high;
  sum_t host_plain;
  sum_t host_signalled;
  sum_t [RINGS-1:0] host_plain_by_ring;
  sum_t [RINGS-1:0] host_signalled_by_ring;
  logic host_plain_ok;
  logic host_signalled_ok;
  logic [RINGS-1:0] host_plain_ok_by_ring;
  logic [RINGS-1:0] host_signalled_ok_by_ring;
  sum_t host_total;
  logic host_ok;
  logic host_accept;
  logic [RINGS-1:0] answer_take_q;
  logic [RINGS-1:0] answer_ring_ok_q;
  logic answer_idle_ok_q;

  // Dispatched descriptors never name one semaphore in both waits (that one is INVALID). The
  // waits come with one-hot selects, decoded when the head was loaded.
  function automatic logic [SEM_W-1:0] wait_amount(
      logic [SEM_W-1:0] count0, logic [SEM_W-1:0] count1, logic select0, logic select1);
    if (select0) return count0;
    if (select1) return count1;
    return '0;
  endfunction

  function automatic logic in_bounds(sum_t value, sum_t low, sum_t high);
    return (value >= low) && (value <= high);
  endfunction

  // Unsigned greater-than as a prefix tree of greater and equal bits, so that it stays a few
  // gates deep however much slack synthesis thinks it has (it maps a plain compare as a ripple
  // chain then).
  function automatic logic exceeds(logic [SEM_W-1:0] value, logic [SEM_W-1:0] bound);
    logic [SEM_W-1:0] greater;
    logic [SEM_W-1:0] equal;
    greater = value & ~bound;
    equal = ~(value ^ bound);
    for (int span = 1; span < SEM_W; span = span * 2) begin
      for (int i = SEM_W - 1; i >= span; i--) begin
        greater[i] = greater[i] || (equal[i] && greater[i-span]);
        equal[i] = equal[i] && equal[i-span];
      end
    end
    return greater[SEM_W-1];
  endfunction

  // Staged increments
  // They load with the completion unit's issue register and hold while it holds. The issue
  // register's fan-out to sixteen decoders sat on the path into the counts, and a whole build
  // charges wire on every sink. A completion never names one semaphore twice (that descriptor is
  // INVALID and signals nothing), so each semaphore gets at most one count.
  always_comb begin
    for (int unsigned s = 0; s < SEMS; s++) begin
      if (cpl_sem_next_signal0.enable && (cpl_sem_next_signal0.sem == SEM_IDX_W'(s))) begin
        next_increment[s] = cpl_sem_next_signal0.count;
      end else if (cpl_sem_next_signal1.enable && (cpl_sem_next_signal1.sem == SEM_IDX_W'(s))) begin
        next_increment[s] = cpl_sem_next_signal1.count;
      end else begin
        next_increment[s] = '0;
      end
    end
  end

  // The bound (SEM_MAX - increment) is staged beside the increment, so no adder sits in front of
  // the overflow decision.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      increment_q <= '0;
      bound_q <= {SEMS{SEM_W'(SEM_MAX)}};
    end else if (cpl_sem_load) begin
      increment_q <= next_increment;
      for (int unsigned s = 0; s < SEMS; s++) begin
        bound_q[s] <= SEM_W'(SEM_MAX) - next_increment[s];
      end
    end
  end

  // Completion signals
  // Overflow is judged on the count at the start of the cycle, without the wait of a dispatch
  // in the same cycle. That keeps the dispatch decision out of the completion status, and the
  // result still never exceeds SEM_MAX.
  always_comb begin
    for (int unsigned s = 0; s < SEMS; s++) begin
      over[s] = exceeds(count_q[s], bound_q[s]);
    end
  end

  assign sem_cpl_overflow = cpl_sem_valid && (|over);
  assign signal_applied   = cpl_sem_valid && !(|over);

  // Per-semaphore signal selects
  // The overflow decision settles last, so it must not reach every count bit. A semaphore whose
  // staged increment is zero ends the same with or without the signal, so only the counts of
  // signalled semaphores wait for the decision.
  always_comb begin
    for (int unsigned s = 0; s < SEMS; s++) begin
      signal_lands[s] = signal_applied && (increment_q[s] != '0);
    end
  end

  // Per-semaphore take selects
  // A take bit that picked among every count's per-ring results would drive all 128 count bits,
  // and a whole build charges wire on each sink. We AND the take with the rings known from the
  // head's registered selects to wait on each semaphore, so a take bit drives one gate per
  // semaphore and each select drives only its own count. A ring that does not wait on a
  // semaphore leaves it unchanged, so the result is the same for the one-hot take. The host's
  // response keeps the plain take, since it drives only the B response.
  always_comb begin
    for (int unsigned s = 0; s < SEMS; s++) begin
      for (int r = 0; r < RINGS; r++) begin
        waiting[s][r] = fetch_ring_wait0_select[r][s] || fetch_ring_wait1_select[r][s];
      end
    end
  end

  assign sem_take = waiting & {SEMS{dispatch_sem_take}};
  assign any_take = |dispatch_sem_take;

  // Hardware update
  // The dispatch winner and the overflow settle last, so every ring's wait is subtracted in
  // parallel, with and without the signal, and the semaphore's own take select and the overflow
  // pick a result at the end.
  function automatic sum_t pick_taken(logic [RINGS-1:0] take, sum_t idle,
                                      sum_t [RINGS-1:0] by_ring);
    sum_t result;
    result = (take == '0) ? idle : '0;
    for (int r = 0; r < RINGS; r++) begin
      result = result | ({SUM_W{take[r]}} & by_ring[r]);
    end
    return result;
  endfunction

  always_comb begin
    for (int unsigned s = 0; s < SEMS; s++) begin
      own_plain[s] = $signed(SUM_W'(count_q[s]));
      own_signalled[s] = own_plain[s] + $signed(SUM_W'(increment_q[s]));
      for (int r = 0; r < RINGS; r++) begin
        sum_t amount;
        amount = $signed(
            SUM_W'(wait_amount(
              fetch_ring_wait0[r].count,
              fetch_ring_wait1[r].count,
              fetch_ring_wait0_select[r][s],
              fetch_ring_wait1_select[r][s]
            ))
        );
        own_plain_by_ring[s][r] = own_plain[s] - amount;
        own_signalled_by_ring[s][r] = own_signalled[s] - amount;
      end
      hardware[s] = signal_lands[s] ?
          pick_taken(sem_take[s], own_signalled[s], own_signalled_by_ring[s]) :
          pick_taken(sem_take[s], own_plain[s], own_plain_by_ring[s]);
    end
  end

  // Host delta
  // The write comes from the register unit's staging flops, so its semaphore, delta and fit are
  // known at the start of the cycle in which it is applied. Deltas outside -512..511 can never
  // land in range, so only the low bits enter the sum. The written count, increment and waits
  // are picked with AND-OR by the one-hot semaphore ahead of the sums.
  assign delta_fits = (regs_sem_write_delta[AXIL_DATA_W-1:DELTA_W-1] == '0) ||
      (regs_sem_write_delta[AXIL_DATA_W-1:DELTA_W-1] == '1);
  assign host_write = regs_sem_write_valid && delta_fits;
  assign host_delta = SUM_W'($signed(regs_sem_write_delta[DELTA_W-1:0]));

  // The range check compares the hardware result with bounds taken from the delta alone, so the
  // check does not wait for the adder that puts the delta in.
  assign host_low = -host_delta;
  assign host_high = SUM_MAX - host_delta;

  always_comb begin
    logic [SEM_W-1:0] host_count;
    logic [SEM_W-1:0] host_increment;
    sum_t plain;
    sum_t signalled;
    host_count = '0;
    host_increment = '0;
    for (int unsigned s = 0; s < SEMS; s++) begin
      host_count |= count_q[s] & {SEM_W{regs_sem_write_select[s]}};
      host_increment |= increment_q[s] & {SEM_W{regs_sem_write_select[s]}};
    end
    plain = $signed(SUM_W'(host_count));
    signalled = plain + $signed(SUM_W'(host_increment));
    host_plain = plain + host_delta;
    host_signalled = signalled + host_delta;
    host_plain_ok = in_bounds(plain, host_low, host_high);
    host_signalled_ok = in_bounds(signalled, host_low, host_high);
    for (int r = 0; r < RINGS; r++) begin
      sum_t amount;
      amount = $signed(
          SUM_W'(wait_amount(
            fetch_ring_wait0[r].count,
            fetch_ring_wait1[r].count,
            |(fetch_ring_wait0_select[r] & regs_sem_write_select),
            |(fetch_ring_wait1_select[r] & regs_sem_write_select)
          ))
      );
      host_plain_by_ring[r] = host_plain - amount;
      host_signalled_by_ring[r] = host_signalled - amount;
      host_plain_ok_by_ring[r] = in_bounds(plain - amount, host_low, host_high);
      host_signalled_ok_by_ring[r] = in_bounds(signalled - amount, host_low, host_high);
    end
  end

  // Decision of the check cycle
  // The checkers, the coverage monitor and the proofs read it here. No register of the unit
  // waits for it: the B response is formed a cycle later from the answer registers below.
  always_comb begin
    if (signal_applied) begin
      host_total = pick_taken(dispatch_sem_take, host_signalled, host_signalled_by_ring);
      host_ok = (any_take ? 1'b0 : host_signalled_ok) ||
          (|(dispatch_sem_take & host_signalled_ok_by_ring));
    end else begin
      host_total = pick_taken(dispatch_sem_take, host_plain, host_plain_by_ring);
      host_ok = (any_take ? 1'b0 : host_plain_ok) || (|(dispatch_sem_take & host_plain_ok_by_ring));
    end
  end

  assign host_accept = host_write && host_ok;

  // Answer of the host write
  // The take settles at the end of the dispatch decision, so it goes straight into its own
  // registers, beside the range results of each ring and of no take, which are known earlier.
  // The register unit offers the B response in the next cycle, and the response is picked from
  // these registers then. They load only in the cycle of a check, so they hold the answer until
  // the response is taken, which comes before the next check.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_take_q <= '0;
      answer_ring_ok_q <= '0;
      answer_idle_ok_q <= 1'b0;
    end else if (regs_sem_write_valid) begin
      answer_take_q <= dispatch_sem_take;
      answer_idle_ok_q <= host_write && (signal_applied ? host_signalled_ok : host_plain_ok);
      for (int r = 0; r < RINGS; r++) begin
        answer_ring_ok_q[r] <= host_write && (signal_applied ? host_signalled_ok_by_ring[r] :
            host_plain_ok_by_ring[r]);
      end
    end
  end

  assign sem_regs_answer_ok = (answer_take_q == '0) ? answer_idle_ok_q :
      (|(answer_take_q & answer_ring_ok_q));

  // Update
  // Every count picks its next value by its own take select and the overflow decision, among
  // results worked out in front of them. For the written semaphore each of those results already
  // holds the host delta where the delta keeps it in range, so the host's range check and pick
  // sit beside the take instead of behind it. The signal select is an AND-OR at the very end,
  // because synthesis folds a mux there into the adders (count + (lands ? increment : 0)) and so
  // puts its heavy select in front of a carry chain.
  always_comb begin
    for (int unsigned s = 0; s < SEMS; s++) begin
      logic here;
      sum_t plain;
      sum_t signalled;
      sum_t [RINGS-1:0] plain_by_ring;
      sum_t [RINGS-1:0] signalled_by_ring;
      here = host_write && regs_sem_write_select[s];
      plain = (here && host_plain_ok) ? host_plain : own_plain[s];
      signalled = (here && host_signalled_ok) ? host_signalled : own_signalled[s];
      for (int r = 0; r < RINGS; r++) begin
        plain_by_ring[r] = (here && host_plain_ok_by_ring[r]) ? host_plain_by_ring[r] :
            own_plain_by_ring[s][r];
        signalled_by_ring[r] = (here && host_signalled_ok_by_ring[r]) ?
            host_signalled_by_ring[r] : own_signalled_by_ring[s][r];
      end
      update[s] = ({SUM_W{signal_lands[s]}} &
          pick_taken(sem_take[s], signalled, signalled_by_ring)) |
          ({SUM_W{!signal_lands[s]}} & pick_taken(sem_take[s], plain, plain_by_ring));
    end
  end

  // Counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      for (int unsigned s = 0; s < SEMS; s++) begin
        count_q[s] <= SEM_W'(update[s]);
      end
    end
  end

  assign sem_ring_count = count_q;

endmodule
