// Ring arbitration and the engine job queues.
// Each cycle we take at most one descriptor, from the lowest ring whose head can go: an engine
// job into its engine's two-entry queue, a SYNC or FENCE, a descriptor that failed fetch or
// decode, or one being aborted. Everything but an engine job goes straight to the completion
// unit. Wait counts are checked against the semaphore values at the start of the cycle and
// subtracted in the same cycle, so the next decision already sees the new values.
module czn_cmd_dispatch
  import czn_pkg::*;
  import czn_cmd_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic        [  RINGS-1:0]            fetch_dispatch_valid,
    input  logic        [  RINGS-1:0]            fetch_dispatch_read_ok,
    input  logic        [  RINGS-1:0]            fetch_ring_caught_up,
    input  desc_t       [  RINGS-1:0]            fetch_dispatch_desc,
    input  desc_info_t  [  RINGS-1:0]            fetch_dispatch_info,
    input  sem_op_t     [  RINGS-1:0]            fetch_ring_wait0,
    input  sem_op_t     [  RINGS-1:0]            fetch_ring_wait1,
    input  sem_select_t [  RINGS-1:0]            fetch_ring_wait0_select,
    input  sem_select_t [  RINGS-1:0]            fetch_ring_wait1_select,
    input  logic        [  RINGS-1:0]            regs_ring_halted,
    input  logic        [  RINGS-1:0]            regs_ring_aborting,
    input  ring_ptr_t   [  RINGS-1:0]            regs_ring_abort_end,
    input  ring_ptr_t   [  RINGS-1:0]            regs_ring_tail,
    input  ring_ptr_t   [  RINGS-1:0]            regs_ring_cq_head,
    input  ring_size_t  [  RINGS-1:0]            regs_ring_size,
    input  ring_ptr_t   [  RINGS-1:0]            cpl_ring_issued,
    input  logic                                 cpl_dispatch_tag_valid,
    input  job_tag_t                             cpl_dispatch_tag,
    output logic                                 dispatch_cpl_alloc_valid,
    output job_entry_t                           dispatch_cpl_alloc_entry,
    input  logic                                 cpl_dispatch_imm_ready,
    output logic                                 dispatch_cpl_imm_valid,
    output cpl_entry_t                           dispatch_cpl_imm_entry,
    input  logic        [   SEMS-1:0][SEM_W-1:0] sem_ring_count,
    output logic        [  RINGS-1:0]            dispatch_sem_take,
    output logic                                 dispatch_fetch_take_valid,
    output ring_idx_t                            dispatch_fetch_take_ring,
    output ring_ptr_t   [  RINGS-1:0]            dispatch_ring_head,
    output logic        [  RINGS-1:0]            dispatch_regs_fail,
    output status_e     [  RINGS-1:0]            dispatch_regs_fail_status,
    output logic        [ENGINES-1:0]            cmd_engine_job_valid,
    input  logic        [ENGINES-1:0]            engine_cmd_job_ready,
    output job_t        [ENGINES-1:0]            cmd_engine_job,
    output logic                                 dispatch_cmd_queues_empty
);

  ring_ptr_t [RINGS-1:0] head;
  ring_ptr_t [RINGS-1:0] head_q;
  ring_ptr_t [RINGS-1:0] head_next_q;
  logic [RINGS-1:0] head_last;
  logic [RINGS-1:0] wrap_q;
  logic [RINGS-1:0][SEQ_W-RING_PTR_W-1:0] lap_q;
  logic [RINGS-1:0][SEQ_W-RING_PTR_W-1:0] lap;
  logic [RINGS-1:0][SEQ_W-1:0] seq;
  logic [RINGS-1:0] run;
  logic [RINGS-1:0] cq_room_q;
  logic [RINGS-1:0] room_now;
  logic [RINGS-1:0] room_after;
  logic [RINGS-1:0] abort;
  logic [RINGS-1:0] take;
  logic [RINGS-1:0] taken;
  logic [RINGS-1:0] engine_job;
  logic [RINGS-1:0] head_fail;
  logic [RINGS-1:0][ENGINES-1:0] engine_of;
  logic take_valid;
  ring_idx_t winner;
  desc_t winner_desc;
  status_e winner_status;
  logic winner_fail;
  logic winner_read_ok;
  logic winner_abort;
  logic [ENGINES-1:0] queue_push_valid;
  logic [ENGINES-1:0] queue_push_ready;
  logic [ENGINES-1:0][$clog2(ENGINE_QUEUE_DEPTH+1)-1:0] queue_level;
  job_t queue_push_data;
  logic [2**$bits(engine_e)-1:0] queue_room;
  logic queue_live_q;
  logic [ENGINES-1:0] queue_clock_enable;
  logic [ENGINES-1:0] queue_clk;

  // The wait's one-hot select, decoded when the head was loaded, picks the count with AND-OR
  // ahead of a single compare, so each wait count bit drives one comparator instead of sixteen.
  function automatic logic wait_met(logic enable, logic [SEM_W-1:0] amount, sem_select_t select,
                                    logic [SEMS-1:0][SEM_W-1:0] count);
    logic [SEM_W-1:0] picked;
    picked = '0;
    for (int s = 0; s < SEMS; s++) begin
      picked |= count[s] & {SEM_W{select[s]}};
    end
    return !enable || (picked >= amount);
  endfunction

  assign head = head_q;

  // Opcodes map only onto the five engines, and the padding keeps the lookup in range
  assign queue_room = $bits(queue_room)'(queue_push_ready);

  // Per-ring readiness
  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      logic has_work;
      logic waits_ok;
      logic fence_ok;
      desc_kind_e kind;
      engine_e engine;
      kind = fetch_dispatch_info[r].kind;
      engine = fetch_dispatch_info[r].engine;
      has_work = (regs_ring_tail[r] != head[r]);
      waits_ok = wait_met(
        fetch_ring_wait0[r].enable,
        fetch_ring_wait0[r].count,
        fetch_ring_wait0_select[r],
        sem_ring_count
      ) && wait_met(
        fetch_ring_wait1[r].enable,
        fetch_ring_wait1[r].count,
        fetch_ring_wait1_select[r],
        sem_ring_count
      );
      fence_ok = (cpl_ring_issued[r] == head[r]);
      run[r] = 1'b0;
      if (has_work && fetch_dispatch_valid[r] && cq_room_q[r] && !regs_ring_halted[r]) begin
        case (kind)
          KIND_ENGINE: run[r] = waits_ok && queue_room[engine] && cpl_dispatch_tag_valid;
          KIND_SYNC: run[r] = waits_ok && cpl_dispatch_imm_ready;
          KIND_FENCE: run[r] = waits_ok && fence_ok && cpl_dispatch_imm_ready;
          default: run[r] = cpl_dispatch_imm_ready;
        endcase
      end
      abort[r] = regs_ring_aborting[r] && (head[r] != regs_ring_abort_end[r]) &&
          (fetch_dispatch_valid[r] || fetch_ring_caught_up[r]) && cq_room_q[r] &&
          cpl_dispatch_imm_ready;
      take[r] = run[r] || abort[r];
    end
  end

  // Lowest ring wins
  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      logic lower;
      lower = 1'b0;
      for (int q = 0; q < r; q++) lower = lower || take[q];
      taken[r] = take[r] && !lower;
    end
  end

  always_comb begin
    winner = '0;
    for (int r = RINGS - 1; r >= 0; r--) begin
      if (take[r]) begin
        winner = RING_W'(r);
      end
    end
  end

  assign take_valid = |take;

  // Winner's descriptor
  // The one-hot take picks with AND-OR, so each of its bits drives one gate per descriptor bit
  // and no index is encoded in front of the wide select.
  always_comb begin
    logic [$bits(status_e)-1:0] status;
    winner_desc = '0;
    status = '0;
    winner_read_ok = 1'b0;
    winner_abort = 1'b0;
    for (int r = 0; r < RINGS; r++) begin
      winner_desc = winner_desc | (fetch_dispatch_desc[r] & {$bits(desc_t){taken[r]}});
      status = status | (fetch_dispatch_info[r].status & {$bits(status_e){taken[r]}});
      winner_read_ok = winner_read_ok | (fetch_dispatch_read_ok[r] & taken[r]);
      winner_abort = winner_abort | (abort[r] & taken[r]);
    end
    winner_status = status_e'(status);
  end

  // What each ring's head would start if taken, known before the take: an engine job (and its
  // engine) or a head failure. The valids below are then one AND-OR behind the take.
  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      engine_job[r] = !abort[r] && (fetch_dispatch_info[r].kind == KIND_ENGINE);
      head_fail[r] = !abort[r] && (fetch_dispatch_info[r].kind == KIND_FAIL);
      for (int e = 0; e < ENGINES; e++) begin
        engine_of[r][e] = engine_job[r] && (fetch_dispatch_info[r].engine == engine_e'(e));
      end
    end
  end

  // Completion-queue reservation
  // Room for the next record is worked out a cycle ahead from the head after this cycle's take.
  // CQ_HEAD is used as it was before any write in this cycle. A write only adds room, so the
  // one-cycle lag is on the safe side.
  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      ring_ptr_t reserved;
      reserved = head[r] - regs_ring_cq_head[r];
      room_now[r] = ({1'b0, reserved} < ring_entries(regs_ring_size[r]));
      room_after[r] = ({1'b0, reserved} + 1'b1 < ring_entries(regs_ring_size[r]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_room_q <= '1;
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        cq_room_q[r] <= taken[r] ? room_after[r] : room_now[r];
      end
    end
  end

  // Ring sequence counts
  // A take only copies the staged next head, so no carry chain follows the decision (synthesis
  // had folded the take into the increment's carry). The upper bits are a lap count, which
  // catches up a cycle after the head wraps and is bypassed in that cycle.
  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      head_last[r] = (head_q[r] == '1);
      lap[r] = wrap_q[r] ? lap_q[r] + 1'b1 : lap_q[r];
      seq[r] = {lap[r], head_q[r]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      head_next_q <= {RINGS{RING_PTR_W'(1)}};
      wrap_q <= '0;
      lap_q <= '0;
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        if (taken[r]) begin
          head_q[r] <= head_next_q[r];
          head_next_q[r] <= head_q[r] + RING_PTR_W'(2);
        end
        wrap_q[r] <= taken[r] && head_last[r];
        if (wrap_q[r]) begin
          lap_q[r] <= lap[r];
        end
      end
    end
  end

  assign dispatch_ring_head = head;
  assign dispatch_fetch_take_valid = take_valid;
  assign dispatch_fetch_take_ring = winner;

  // Completion entry for the taken descriptor
  // An abort may take a head that was never read, and a failed read leaves the error beat in
  // the slot. Neither may lend its irq bit or signals, so both are masked unless the head's
  // read returned OKAY.
  always_comb begin
    job_entry_t entry;
    entry.ring = winner;
    entry.seq = seq[winner];
    entry.irq = winner_read_ok && winner_desc.ctrl.irq;
    entry.signal0 = sem_op(winner_desc.sync.signal0) & {$bits(sem_op_t) {winner_read_ok}};
    entry.signal1 = sem_op(winner_desc.sync.signal1) & {$bits(sem_op_t) {winner_read_ok}};

    dispatch_cpl_alloc_valid = |(taken & engine_job);
    dispatch_cpl_alloc_entry = entry;

    dispatch_cpl_imm_valid = |(taken & ~engine_job);
    dispatch_cpl_imm_entry.job = entry;
    dispatch_cpl_imm_entry.counted = winner_fail;
    if (winner_abort) begin
      dispatch_cpl_imm_entry.status = STATUS_ABORTED;
    end else if (winner_fail) begin
      dispatch_cpl_imm_entry.status = winner_status;
    end else begin
      dispatch_cpl_imm_entry.status = STATUS_OK;
    end
  end

  // Semaphore waits
  // One-hot ring whose waits are consumed, found beside the winner rather than from it
  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      dispatch_sem_take[r] = taken[r] && run[r] && (fetch_dispatch_info[r].kind != KIND_FAIL);
    end
  end

  // Head failures halt the ring in the next cycle
  // One bit per ring, with the status of each ring's head; the failing index is that ring's head.
  assign dispatch_regs_fail = taken & head_fail;
  assign winner_fail = |dispatch_regs_fail;

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      dispatch_regs_fail_status[r] = fetch_dispatch_info[r].status;
    end
  end

  // Engine job queues
  assign queue_push_data.tag = cpl_dispatch_tag;
  assign queue_push_data.desc = winner_desc;

  // Each queue is clocked only in the cycles that may change it: a push, a pop, and the first
  // cycle after reset, in which the FIFO opens its input. Its flops keep their own enables.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_live_q <= 1'b0;
    end else begin
      queue_live_q <= 1'b1;
    end
  end

  for (genvar e = 0; e < ENGINES; e++) begin : g_queue
    logic [RINGS-1:0] ring_engine;

    for (genvar r = 0; r < RINGS; r++) begin : g_ring
      assign ring_engine[r] = engine_of[r][e];
    end

    assign queue_push_valid[e] = |(taken & ring_engine);
    assign queue_clock_enable[e] = !queue_live_q || queue_push_valid[e] ||
        (cmd_engine_job_valid[e] && engine_cmd_job_ready[e]);

    czn_clock_gate u_queue_clock_gate (
        .clk        (clk),
        .enable     (queue_clock_enable[e]),
        .test_enable(1'b0),
        .gated_clk  (queue_clk[e])
    );

    // The job port leaves the unit from the head register, with no read mux in front of it.
    czn_head_fifo #(
        .WIDTH($bits(job_t)),
        .DEPTH(ENGINE_QUEUE_DEPTH)
    ) u_queue (
        .clk(queue_clk[e]),
        .rst_n(rst_n),
        .push_valid(queue_push_valid[e]),
        .push_ready(queue_push_ready[e]),
        .push_data(queue_push_data),
        .pop_valid(cmd_engine_job_valid[e]),
        .pop_ready(engine_cmd_job_ready[e]),
        .pop_data(cmd_engine_job[e]),
        .level(queue_level[e])
    );
  end

  assign dispatch_cmd_queues_empty = (queue_level == '0);

endmodule
