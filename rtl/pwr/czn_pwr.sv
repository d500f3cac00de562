// Q-Channel device and the clock enables of the gated units. On a request the block closes
// the register port, waits until no register transaction is part-way and judges idle one cycle
// later, so a doorbell taken just before the close counts. It then stops or denies. Each
// unit's clock runs while the unit is busy or a transfer toward it is pending, and for
// HOLD_CYCLES cycles after.
module czn_pwr
  import czn_pkg::*;
  import czn_pwr_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        qreq_n,
    output logic        qaccept_n,
    output logic        qdeny,
    output logic        qactive,
    output logic        pwr_cmd_axil_close,
    input  logic        cmd_pwr_axil_busy,
    input  logic        cmd_pwr_idle,
    input  logic        cmd_pwr_active,
    output logic        pwr_cmd_stop,
    output logic [15:0] pwr_cmd_status,
    input  logic        s_axil_request,
    input  logic        dma_pwr_busy,
    input  logic        dma_pwr_outstanding,
    input  logic        spm_pwr_busy,
    input  logic        matrix_pwr_busy,
    input  logic        qnt_pwr_busy,
    input  logic        vpu_pwr_busy,
    input  logic        cmd_pwr_dma_pending,
    input  logic        spm_pwr_pending,
    input  logic        cmd_pwr_matrix_pending,
    input  logic        cmd_pwr_qnt_pending,
    input  logic        cmd_pwr_vpu_pending,
    output logic        pwr_dma_clock_enable,
    output logic        pwr_spm_clock_enable,
    output logic        pwr_matrix_clock_enable,
    output logic        pwr_qnt_clock_enable,
    output logic        pwr_vpu_clock_enable
);

  // A read granted in the last cycle the scratchpad sees a request returns its data
  // SPM_RD_LATENCY cycles later and needs one more edge to drop its valid. Holding every gate
  // open this long covers that pipeline, and any unit whose busy flag falls one edge early.
  localparam int unsigned HOLD_CYCLES = SPM_RD_LATENCY;
  localparam int unsigned HOLD_W = $clog2(HOLD_CYCLES + 1);

  logic                          qreq_n_sync;
  pwr_state_e                    state_q;
  pwr_state_e                    state_next;
  logic                          state_enable;
  logic                          qaccept_n_q;
  logic                          qdeny_q;
  logic                          judge;
  logic                          denied_q;
  logic                          activity;
  logic                          activity_q;
  logic                          quiet;
  logic        [GATED_UNITS-1:0] unit_busy;
  logic        [GATED_UNITS-1:0] unit_pending;
  logic        [GATED_UNITS-1:0] unit_active;
  logic        [GATED_UNITS-1:0] clock_enable;
  pwr_status_t                   status;

  // Request synchronizer
  // It resets to a request, matching qaccept_n low in reset, so the block leaves reset in
  // Q_STOPPED and only runs after it has seen qreq_n high.
  czn_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_qreq_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(qreq_n),
      .sync_out(qreq_n_sync)
  );

  // Unit activity
  always_comb begin
    unit_busy = '0;
    unit_busy[UNIT_DMA] = dma_pwr_busy || dma_pwr_outstanding;
    unit_busy[UNIT_SPM] = spm_pwr_busy;
    unit_busy[UNIT_MATRIX] = matrix_pwr_busy;
    unit_busy[UNIT_QNT] = qnt_pwr_busy;
    unit_busy[UNIT_VPU] = vpu_pwr_busy;

    unit_pending = '0;
    unit_pending[UNIT_DMA] = cmd_pwr_dma_pending;
    unit_pending[UNIT_SPM] = spm_pwr_pending;
    unit_pending[UNIT_MATRIX] = cmd_pwr_matrix_pending;
    unit_pending[UNIT_QNT] = cmd_pwr_qnt_pending;
    unit_pending[UNIT_VPU] = cmd_pwr_vpu_pending;
  end

  assign unit_active = unit_busy | unit_pending;
  assign quiet = cmd_pwr_idle && !(|unit_active);

  // Handshake
  always_comb begin
    state_next = state_q;
    unique case (state_q)
      PWR_RUN: begin
        if (!qreq_n_sync) begin
          state_next = PWR_DRAIN;
        end
      end
      PWR_DRAIN: begin
        if (!cmd_pwr_axil_busy) begin
          state_next = PWR_JUDGE;
        end
      end
      PWR_JUDGE: begin
        state_next = quiet ? PWR_STOPPED : PWR_DENIED;
      end
      PWR_DENIED, PWR_STOPPED: begin
        if (qreq_n_sync) begin
          state_next = PWR_RUN;
        end
      end
      default: begin
        state_next = PWR_STOPPED;
      end
    endcase
  end

  assign state_enable = state_next != state_q;
  assign judge = state_q == PWR_JUDGE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PWR_STOPPED;
      qaccept_n_q <= 1'b0;
      qdeny_q <= 1'b0;
    end else if (state_enable) begin
      state_q <= state_next;
      qaccept_n_q <= state_next != PWR_STOPPED;
      qdeny_q <= state_next == PWR_DENIED;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      denied_q <= 1'b0;
    end else if (judge) begin
      denied_q <= !quiet;
    end
  end

  assign qaccept_n = qaccept_n_q;
  assign qdeny = qdeny_q;
  assign pwr_cmd_stop = !qaccept_n_q;
  assign pwr_cmd_axil_close = (state_q == PWR_DRAIN) || (state_q == PWR_JUDGE) ||
      (state_q == PWR_STOPPED);

  // Activity hint
  // The host's request reaches qactive without a flop so that a stopped block can be woken
  // by a register access, which it cannot accept while stopped.
  assign activity = cmd_pwr_active || (|unit_active);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      activity_q <= 1'b0;
    end else begin
      activity_q <= activity;
    end
  end

  assign qactive = activity_q || s_axil_request;

  // Clock enables
  for (genvar u = 0; u < GATED_UNITS; u++) begin : g_unit
    logic [HOLD_W-1:0] hold_q;
    logic              hold_enable;

    assign hold_enable = unit_active[u] || (hold_q != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_q <= '0;
      end else if (hold_enable) begin
        hold_q <= unit_active[u] ? HOLD_W'(HOLD_CYCLES) : hold_q - 1'b1;
      end
    end

    assign clock_enable[u] = unit_active[u] || (hold_q != '0);
  end

  assign pwr_dma_clock_enable = clock_enable[UNIT_DMA];
  assign pwr_spm_clock_enable = clock_enable[UNIT_SPM];
  assign pwr_matrix_clock_enable = clock_enable[UNIT_MATRIX];
  assign pwr_qnt_clock_enable = clock_enable[UNIT_QNT];
  assign pwr_vpu_clock_enable = clock_enable[UNIT_VPU];

  // Status register
  always_comb begin
    status = '0;
    status.stopped = !qaccept_n_q;
    status.denied = denied_q;
    status.clock_enable = clock_enable;
  end

  assign pwr_cmd_status = status;

endmodule
