// Power controller testbench
module tb_pwr;
  timeunit 1ns; timeprecision 1ps;

  import czn_pkg::*;
  import czn_pwr_pkg::*;

  localparam int unsigned HALF_PERIOD_PS = 1250;
  localparam int unsigned HOLD_CYCLES = SPM_RD_LATENCY;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned ANSWER_TIMEOUT = 400;
  localparam int unsigned MAX_DELAY_PS = 6000;
  localparam int unsigned DESC_MAX = 4096;
  localparam int unsigned SYNC_TARGET = GATED_UNITS;

  // Descriptor stages in the command model
  localparam int unsigned STAGE_FETCH = 0;
  localparam int unsigned STAGE_RUN = 1;
  localparam int unsigned STAGE_RECORD = 2;
  localparam int unsigned STAGE_DONE = 3;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int unsigned seed;
  int unsigned checks;
  int unsigned errors;

  // Device ports
  logic qreq_n;
  logic qaccept_n;
  logic qdeny;
  logic qactive;
  logic pwr_cmd_axil_close;
  logic cmd_pwr_axil_busy;
  logic cmd_pwr_idle;
  logic cmd_pwr_active;
  logic pwr_cmd_stop;
  logic [15:0] pwr_cmd_status;
  logic s_axil_request;
  logic [GATED_UNITS-1:0] unit_busy;
  logic [GATED_UNITS-1:0] unit_pending;
  logic dma_pwr_outstanding;
  logic [GATED_UNITS-1:0] clock_enable;
  logic [GATED_UNITS-1:0] gated_clk;

  // Host register port
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic aw_doorbell;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic host_write_busy;
  int unsigned reset_epoch;
  logic host_read_busy;
  int unsigned host_bias;

  // Command model
  logic aw_held_q;
  logic w_held_q;
  logic doorbell_held_q;
  logic ar_held_q;
  logic port_open;
  logic write_fire;
  logic read_fire;
  logic idle_now;
  int unsigned posted_q;
  int unsigned fetch_issued_q;
  int unsigned retired_q;
  int unsigned completion_hold_q;
  int unsigned completion_hold_request;
  logic completion_hold_load;
  int unsigned desc_stage[DESC_MAX];
  int unsigned desc_target[DESC_MAX];
  longint unsigned record_due[$];
  int unsigned record_id[$];
  int unsigned job_queue[GATED_UNITS][$];
  logic [GATED_UNITS-1:0] offer_valid_q;
  int unsigned offer_job_q[GATED_UNITS];
  logic [GATED_UNITS-1:0] done_ready_q;
  int unsigned sent[GATED_UNITS];
  int unsigned done_taken[GATED_UNITS];

  // Unit models on the gated clocks
  wire [GATED_UNITS-1:0] job_ready;
  wire [GATED_UNITS-1:0] unit_busy_q;
  wire [GATED_UNITS-1:0] done_valid_q;
  bit long_jobs;
  int unsigned unit_job_q[GATED_UNITS];
  int unsigned unit_count_q[GATED_UNITS];
  int unsigned taken[GATED_UNITS];
  int unsigned done_given[GATED_UNITS];
  logic outstanding_q;
  int unsigned outstanding_hold_q;
  int unsigned outstanding_hold_request;
  logic outstanding_hold_load;

  // Scratchpad model
  wire [1:0] spm_req_valid_q;
  int unsigned spm_tag_q[2];
  logic [SPM_RD_LATENCY-1:0] spm_pipe_valid_q;
  int unsigned spm_pipe_tag_q[SPM_RD_LATENCY];
  int unsigned spm_tag_next;
  longint unsigned spm_due[$];
  int unsigned spm_due_tag[$];

  // Reference model of the device
  logic [1:0] ref_sync_q;
  pwr_state_e ref_state_q;
  logic ref_denied_q;
  logic ref_activity_q;
  int unsigned ref_hold_q[GATED_UNITS];

  // Test statistics
  int unsigned accepts;
  int unsigned denials;
  int unsigned resets;
  int unsigned wakes;
  int unsigned stopped_cycles;
  int unsigned spm_responses;
  bit random_phase;

  initial clk = 1'b0;
  always #(HALF_PERIOD_PS * 1ps) clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_pwr: watchdog expired after %0d cycles", cycle);
    end
  end

  function automatic void fail(string message);
    errors++;
    $error("tb_pwr: %s", message);
  endfunction

  function automatic void expect_true(bit condition, string message);
    checks++;
    if (!condition) begin
      fail(message);
    end
  endfunction

  // Device and clock gates
  czn_pwr u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .qreq_n                 (qreq_n),
      .qaccept_n              (qaccept_n),
      .qdeny                  (qdeny),
      .qactive                (qactive),
      .pwr_cmd_axil_close     (pwr_cmd_axil_close),
      .cmd_pwr_axil_busy      (cmd_pwr_axil_busy),
      .cmd_pwr_idle           (cmd_pwr_idle),
      .cmd_pwr_active         (cmd_pwr_active),
      .pwr_cmd_stop           (pwr_cmd_stop),
      .pwr_cmd_status         (pwr_cmd_status),
      .s_axil_request         (s_axil_request),
      .dma_pwr_busy           (unit_busy[UNIT_DMA]),
      .dma_pwr_outstanding    (dma_pwr_outstanding),
      .spm_pwr_busy           (unit_busy[UNIT_SPM]),
      .matrix_pwr_busy        (unit_busy[UNIT_MATRIX]),
      .qnt_pwr_busy           (unit_busy[UNIT_QNT]),
      .vpu_pwr_busy           (unit_busy[UNIT_VPU]),
      .cmd_pwr_dma_pending    (unit_pending[UNIT_DMA]),
      .spm_pwr_pending        (unit_pending[UNIT_SPM]),
      .cmd_pwr_matrix_pending (unit_pending[UNIT_MATRIX]),
      .cmd_pwr_qnt_pending    (unit_pending[UNIT_QNT]),
      .cmd_pwr_vpu_pending    (unit_pending[UNIT_VPU]),
      .pwr_dma_clock_enable   (clock_enable[UNIT_DMA]),
      .pwr_spm_clock_enable   (clock_enable[UNIT_SPM]),
      .pwr_matrix_clock_enable(clock_enable[UNIT_MATRIX]),
      .pwr_qnt_clock_enable   (clock_enable[UNIT_QNT]),
      .pwr_vpu_clock_enable   (clock_enable[UNIT_VPU])
  );

  for (genvar u = 0; u < GATED_UNITS; u++) begin : g_gate
    czn_clock_gate u_gate (
        .clk        (clk),
        .enable     (clock_enable[u]),
        .test_enable(1'b0),
        .gated_clk  (gated_clk[u])
    );
  end

  // Register port of the command model
  // Same rules as the command unit: a closed port still completes a write whose address or
  // data it has taken, and a stopped port takes nothing.
  assign s_axil_request = s_axil_awvalid || s_axil_wvalid || s_axil_arvalid;
  assign port_open = !pwr_cmd_stop && !pwr_cmd_axil_close;
  assign s_axil_awready = !pwr_cmd_stop && !aw_held_q && (port_open || w_held_q);
  assign s_axil_wready = !pwr_cmd_stop && !w_held_q && (port_open || aw_held_q);
  assign s_axil_arready = port_open && !ar_held_q;
  assign write_fire = aw_held_q && w_held_q && (!s_axil_bvalid || s_axil_bready);
  assign read_fire = ar_held_q && (!s_axil_rvalid || s_axil_rready);
  assign cmd_pwr_axil_busy = aw_held_q || w_held_q || s_axil_bvalid || ar_held_q || s_axil_rvalid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      w_held_q <= 1'b0;
      doorbell_held_q <= 1'b0;
      ar_held_q <= 1'b0;
      s_axil_bvalid <= 1'b0;
      s_axil_rvalid <= 1'b0;
      posted_q <= 0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held_q <= 1'b1;
        doorbell_held_q <= aw_doorbell;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held_q <= 1'b1;
      end
      if (write_fire) begin
        aw_held_q <= 1'b0;
        w_held_q <= 1'b0;
        s_axil_bvalid <= 1'b1;
        if (doorbell_held_q) begin
          posted_q <= posted_q + 1;
        end
      end else if (s_axil_bvalid && s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        ar_held_q <= 1'b1;
      end
      if (read_fire) begin
        ar_held_q <= 1'b0;
        s_axil_rvalid <= 1'b1;
      end else if (s_axil_rvalid && s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

  // Work of the command model
  // Each doorbell posts one descriptor. It is fetched by a DMA job, runs on a random unit (or
  // completes at once as a SYNC), waits a few cycles for its record, and the record is written
  // by a second DMA job. Idle is registered, one cycle behind, as in the command unit.
  assign idle_now = (retired_q == posted_q) && (completion_hold_q == 0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_pwr_idle <= 1'b0;
    end else begin
      cmd_pwr_idle <= idle_now;
    end
  end

  assign cmd_pwr_active = !cmd_pwr_idle;

  function automatic int unsigned job_code(int unsigned id, int unsigned stage);
    return id * 4 + stage;
  endfunction

  function automatic int unsigned random_target();
    int unsigned pick = $urandom_range(5);
    case (pick)
      0: return UNIT_DMA;
      1: return UNIT_MATRIX;
      2: return UNIT_QNT;
      3: return UNIT_VPU;
      default: return SYNC_TARGET;
    endcase
  endfunction

  task automatic queue_record(int unsigned id);
    record_due.push_back(cycle + $urandom_range(1, 6));
    record_id.push_back(id);
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_issued_q <= 0;
      retired_q <= 0;
      completion_hold_q <= 0;
      offer_valid_q <= '0;
      done_ready_q <= '0;
      record_due.delete();
      record_id.delete();
      for (int u = 0; u < GATED_UNITS; u++) begin
        job_queue[u].delete();
        offer_job_q[u] <= 0;
        sent[u] = 0;
        done_taken[u] = 0;
      end
    end else begin
      // Completion hold requested by a test
      if (completion_hold_load) begin
        completion_hold_q <= completion_hold_request;
      end else if (completion_hold_q != 0) begin
        completion_hold_q <= completion_hold_q - 1;
      end

      // Fetch, never while stopped
      if (!pwr_cmd_stop && fetch_issued_q < posted_q) begin
        desc_stage[fetch_issued_q%DESC_MAX]  = STAGE_FETCH;
        desc_target[fetch_issued_q%DESC_MAX] = random_target();
        job_queue[UNIT_DMA].push_back(job_code(fetch_issued_q % DESC_MAX, STAGE_FETCH));
        fetch_issued_q <= fetch_issued_q + 1;
      end

      // Records whose wait is over go to the DMA
      while (record_due.size() != 0 && record_due[0] <= cycle) begin
        job_queue[UNIT_DMA].push_back(job_code(record_id[0], STAGE_RECORD));
        void'(record_due.pop_front());
        void'(record_id.pop_front());
      end

      for (int u = 0; u < GATED_UNITS; u++) begin
        logic offer_free;
        if (u == UNIT_SPM) begin
          continue;
        end

        // Job handshake
        if (offer_valid_q[u] && job_ready[u]) begin
          sent[u]++;
          offer_valid_q[u] <= 1'b0;
        end
        offer_free = !offer_valid_q[u] || job_ready[u];
        if (offer_free && job_queue[u].size() != 0 && !pwr_cmd_stop && $urandom_range(3) != 0) begin
          offer_valid_q[u] <= 1'b1;
          offer_job_q[u]   <= job_queue[u].pop_front();
        end

        // Done handshake
        if (done_valid_q[u] && done_ready_q[u]) begin
          int unsigned id;
          int unsigned stage;
          done_taken[u]++;
          id = unit_job_q[u] / 4;
          stage = unit_job_q[u] % 4;
          checks++;
          if (desc_stage[id] != stage) begin
            fail($sformatf(
                 "descriptor %0d: done for stage %0d in stage %0d", id, stage, desc_stage[id]));
          end
          if (stage == STAGE_FETCH) begin
            if (desc_target[id] == SYNC_TARGET) begin
              desc_stage[id] = STAGE_RECORD;
              queue_record(id);
            end else begin
              desc_stage[id] = STAGE_RUN;
              job_queue[desc_target[id]].push_back(job_code(id, STAGE_RUN));
            end
          end else if (stage == STAGE_RUN) begin
            desc_stage[id] = STAGE_RECORD;
            queue_record(id);
          end else begin
            desc_stage[id] = STAGE_DONE;
            retired_q <= retired_q + 1;
          end
        end
        done_ready_q[u] <= $urandom_range(2) != 0;
      end
    end
  end

  always_comb begin
    unit_pending = offer_valid_q;
    unit_pending[UNIT_SPM] = |spm_req_valid_q;
  end

  // Job units on gated clocks
  for (genvar u = 0; u < GATED_UNITS; u++) begin : g_unit
    if (u != UNIT_SPM) begin : g_job
      logic busy_q;
      logic done_q;

      always @(posedge gated_clk[u] or negedge rst_n) begin
        if (!rst_n) begin
          busy_q <= 1'b0;
          done_q <= 1'b0;
          unit_job_q[u] <= 0;
          unit_count_q[u] <= 0;
          taken[u] = 0;
          done_given[u] = 0;
        end else begin
          if (offer_valid_q[u] && !busy_q) begin
            taken[u]++;
            busy_q <= 1'b1;
            unit_job_q[u] <= offer_job_q[u];
            unit_count_q[u] <= long_jobs ? $urandom_range(100, 200) : $urandom_range(1, 24);
          end else if (busy_q && !done_q) begin
            if (unit_count_q[u] > 1) begin
              unit_count_q[u] <= unit_count_q[u] - 1;
            end else begin
              done_q <= 1'b1;
            end
          end
          if (done_q && done_ready_q[u]) begin
            done_given[u]++;
            done_q <= 1'b0;
            busy_q <= 1'b0;
          end
        end
      end

      assign unit_busy_q[u] = busy_q;
      assign done_valid_q[u] = done_q;
      assign job_ready[u] = !busy_q;
    end else begin : g_spm
      assign unit_busy_q[u] = 1'b0;
      assign done_valid_q[u] = 1'b0;
      assign job_ready[u] = 1'b0;
    end
  end

  // The scratchpad model reports no busy at all, so its read pipeline relies on the hold.
  assign unit_busy = unit_busy_q;

  // DMA transactions outstanding while it works
  always @(posedge gated_clk[UNIT_DMA] or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= 1'b0;
    end else begin
      outstanding_q <= unit_busy_q[UNIT_DMA] && !done_valid_q[UNIT_DMA] && ($urandom_range(3) != 0);
    end
  end

  // A test can also hold a transaction outstanding with the DMA otherwise idle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_hold_q <= 0;
    end else if (outstanding_hold_load) begin
      outstanding_hold_q <= outstanding_hold_request;
    end else if (outstanding_hold_q != 0) begin
      outstanding_hold_q <= outstanding_hold_q - 1;
    end
  end

  assign dma_pwr_outstanding = outstanding_q || (outstanding_hold_q != 0);

  // Scratchpad reads from the DMA and the matrix path, issued on their own gated clocks
  for (genvar c = 0; c < 2; c++) begin : g_client
    localparam int unsigned UNIT = (c == 0) ? UNIT_DMA : UNIT_MATRIX;
    logic valid_q;

    always @(posedge gated_clk[UNIT] or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= 1'b0;
        spm_tag_q[c] <= 0;
      end else begin
        valid_q <= unit_busy_q[UNIT] && !done_valid_q[UNIT] && ($urandom_range(2) == 0);
        spm_tag_q[c] <= $urandom;
      end
    end

    assign spm_req_valid_q[c] = valid_q;
  end

  always @(posedge gated_clk[UNIT_SPM] or negedge rst_n) begin
    if (!rst_n) begin
      spm_pipe_valid_q <= '0;
      for (int s = 0; s < SPM_RD_LATENCY; s++) begin
        spm_pipe_tag_q[s] <= 0;
      end
    end else begin
      spm_pipe_valid_q[0] <= |spm_req_valid_q;
      spm_pipe_tag_q[0]   <= spm_req_valid_q[0] ? spm_tag_q[0] : spm_tag_q[1];
      for (int s = 1; s < SPM_RD_LATENCY; s++) begin
        spm_pipe_valid_q[s] <= spm_pipe_valid_q[s-1];
        spm_pipe_tag_q[s]   <= spm_pipe_tag_q[s-1];
      end
    end
  end

  // One request per cycle reaches the scratchpad model (DMA first), which answers exactly
  // SPM_RD_LATENCY cycles after the grant and exactly once.
  always @(posedge clk) begin
    if (!rst_n) begin
      spm_due.delete();
      spm_due_tag.delete();
    end else begin
      if (spm_pipe_valid_q[SPM_RD_LATENCY-1]) begin
        checks++;
        spm_responses++;
        if (spm_due.size() == 0 || spm_due[0] != cycle) begin
          fail($sformatf("scratchpad response in cycle %0d not expected", cycle));
        end else begin
          if (spm_pipe_tag_q[SPM_RD_LATENCY-1] != spm_due_tag[0]) begin
            fail("scratchpad response with the wrong tag");
          end
          void'(spm_due.pop_front());
          void'(spm_due_tag.pop_front());
        end
      end else if (spm_due.size() != 0 && spm_due[0] == cycle) begin
        checks++;
        fail($sformatf("scratchpad response missing in cycle %0d", cycle));
        void'(spm_due.pop_front());
        void'(spm_due_tag.pop_front());
      end
      if (|spm_req_valid_q) begin
        spm_due.push_back(cycle + SPM_RD_LATENCY);
        spm_due_tag.push_back(spm_req_valid_q[0] ? spm_tag_q[0] : spm_tag_q[1]);
      end
    end
  end

  // Transfers across the gates, compared after every edge
  always @(negedge clk) begin
    if (rst_n) begin
      for (int u = 0; u < GATED_UNITS; u++) begin
        if (u == UNIT_SPM) begin
          continue;
        end
        checks++;
        if (sent[u] != taken[u]) begin
          fail($sformatf("unit %0d: %0d jobs sent, %0d taken", u, sent[u], taken[u]));
        end
        if (done_taken[u] != done_given[u]) begin
          fail($sformatf("unit %0d: %0d done taken, %0d given", u, done_taken[u], done_given[u]));
        end
      end
    end
  end

  // Reference model of the device
  // Written from the rules of the interface: two synchronizer flops that reset to a request,
  // Q_STOPPED in reset, close, drain, judge one cycle later, and hold each gate open for
  // SPM_RD_LATENCY cycles after its last activity.
  function automatic logic [GATED_UNITS-1:0] ref_enables();
    logic [GATED_UNITS-1:0] enables;
    for (int u = 0; u < GATED_UNITS; u++) begin
      enables[u] = unit_busy[u] || unit_pending[u] || (ref_hold_q[u] != 0) ||
          ((u == UNIT_DMA) && dma_pwr_outstanding);
    end
    return enables;
  endfunction

  function automatic logic ref_quiet();
    return cmd_pwr_idle && !dma_pwr_outstanding && (unit_busy == '0) && (unit_pending == '0);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_sync_q <= 2'b00;
      ref_state_q <= PWR_STOPPED;
      ref_denied_q <= 1'b0;
      ref_activity_q <= 1'b0;
      for (int u = 0; u < GATED_UNITS; u++) begin
        ref_hold_q[u] <= 0;
      end
    end else begin
      logic [GATED_UNITS-1:0] enables;
      logic [GATED_UNITS-1:0] active;
      logic [15:0] status;

      // Compare
      enables = ref_enables();
      status  = {3'b000, enables, 6'b000000, ref_denied_q, ref_state_q == PWR_STOPPED};
      checks++;
      if (qaccept_n !== (ref_state_q != PWR_STOPPED) || qdeny !== (ref_state_q == PWR_DENIED)) begin
        fail($sformatf("qaccept_n %b qdeny %b, model state %s", qaccept_n, qdeny, ref_state_q.name()
             ));
      end
      checks++;
      if (pwr_cmd_stop !== (ref_state_q == PWR_STOPPED) ||
          pwr_cmd_axil_close !== (ref_state_q inside {PWR_DRAIN, PWR_JUDGE, PWR_STOPPED})) begin
        fail(
            $sformatf(
            "stop %b close %b, model state %s", pwr_cmd_stop, pwr_cmd_axil_close, ref_state_q.name()
            ));
      end
      checks++;
      if (clock_enable !== enables) begin
        fail($sformatf("clock enables %b, model %b", clock_enable, enables));
      end
      checks++;
      if (pwr_cmd_status !== status) begin
        fail($sformatf("PWR_STATUS %h, model %h", pwr_cmd_status, status));
      end
      checks++;
      if (qactive !== (ref_activity_q || s_axil_request)) begin
        fail($sformatf("qactive %b, model %b", qactive, ref_activity_q || s_axil_request));
      end

      // Advance
      active = unit_busy | unit_pending;
      active[UNIT_DMA] = active[UNIT_DMA] || dma_pwr_outstanding;
      for (int u = 0; u < GATED_UNITS; u++) begin
        if (active[u]) begin
          ref_hold_q[u] <= HOLD_CYCLES;
        end else if (ref_hold_q[u] != 0) begin
          ref_hold_q[u] <= ref_hold_q[u] - 1;
        end
      end
      ref_activity_q <= cmd_pwr_active || (active != '0);
      ref_sync_q <= {ref_sync_q[0], qreq_n};
      case (ref_state_q)
        PWR_RUN:   if (!ref_sync_q[1]) ref_state_q <= PWR_DRAIN;
        PWR_DRAIN: if (!cmd_pwr_axil_busy) ref_state_q <= PWR_JUDGE;
        PWR_JUDGE: begin
          ref_state_q  <= ref_quiet() ? PWR_STOPPED : PWR_DENIED;
          ref_denied_q <= !ref_quiet();
        end
        default:   if (ref_sync_q[1]) ref_state_q <= PWR_RUN;
      endcase
    end
  end

  // Q-Channel rules, seen from the controller
  logic prev_qreq_n;
  logic prev_qaccept_n;
  logic prev_qdeny;

  always @(posedge clk) begin
    if (!rst_n) begin
      checks++;
      if (qaccept_n !== 1'b0 || qdeny !== 1'b0) begin
        fail("qaccept_n or qdeny high in reset");
      end
    end else begin
      checks++;
      if (!qaccept_n && qdeny) begin
        fail("qaccept_n low and qdeny high together");
      end
      if (prev_qaccept_n && !qaccept_n && !(!qreq_n && !qdeny)) begin
        fail("qaccept_n fell outside Q_REQUEST");
      end
      if (!prev_qaccept_n && qaccept_n && !(qreq_n && !qdeny)) begin
        fail("qaccept_n rose outside Q_EXIT");
      end
      if (!prev_qdeny && qdeny && !(!qreq_n && qaccept_n)) begin
        fail("qdeny rose outside Q_REQUEST");
      end
      if (prev_qdeny && !qdeny && !(qreq_n && qaccept_n)) begin
        fail("qdeny fell outside Q_CONTINUE");
      end
      if (prev_qaccept_n !== qaccept_n && prev_qdeny !== qdeny) begin
        fail("qaccept_n and qdeny changed in one cycle");
      end
    end
    prev_qreq_n <= qreq_n;
    prev_qaccept_n <= qaccept_n;
    prev_qdeny <= qdeny;
  end

  // Nothing is left to do while stopped
  always @(posedge clk) begin
    if (rst_n && !qaccept_n) begin
      stopped_cycles++;
      checks++;
      if (posted_q != retired_q || fetch_issued_q != posted_q || unit_busy != '0 ||
          unit_pending != '0 || dma_pwr_outstanding || record_due.size() != 0 ||
          cmd_pwr_axil_busy) begin
        fail($sformatf(
             "stopped with work: posted %0d retired %0d busy %b pending %b",
             posted_q,
             retired_q,
             unit_busy,
             unit_pending
             ));
      end
    end
  end

  // Host
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_bready <= 1'b0;
      s_axil_rready <= 1'b0;
    end else begin
      s_axil_bready <= $urandom_range(99) < host_bias;
      s_axil_rready <= $urandom_range(99) < host_bias;
    end
  end

  `include "tb_pwr_tests.svh"

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    process::self().srandom(seed);
    cycle = 0;
    checks = 0;
    errors = 0;
    host_bias = 70;
    random_phase = 1'b0;
    run_tests();

    checks++;
    if (accepts == 0 || denials == 0 || resets == 0 || wakes == 0 || spm_responses == 0) begin
      fail($sformatf(
           "too little exercised: %0d accepts %0d denials %0d resets %0d wakes %0d reads",
           accepts,
           denials,
           resets,
           wakes,
           spm_responses
           ));
    end
    $display("tb_pwr: %0d accepts, %0d denials, %0d resets, %0d wakes, %0d scratchpad reads",
             accepts, denials, resets, wakes, spm_responses);
    if (errors == 0 && checks > 0) begin
      $display("PASS pwr seed=%0d checks=%0d", seed, checks);
    end else begin
      $display("FAIL pwr seed=%0d checks=%0d errors=%0d", seed, checks, errors);
    end
    $finish;
  end

endmodule
