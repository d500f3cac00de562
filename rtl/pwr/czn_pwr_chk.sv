// Q-Channel handshake and clock enable checks
module czn_pwr_chk
  import czn_pkg::*;
  import czn_pwr_pkg::*;
#(
    parameter int unsigned HOLD_CYCLES = SPM_RD_LATENCY
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         qreq_n_sync,
    input pwr_state_e                   state_q,
    input logic                         qaccept_n,
    input logic                         qdeny,
    input logic                         qactive,
    input logic                         pwr_cmd_axil_close,
    input logic                         pwr_cmd_stop,
    input logic       [           15:0] pwr_cmd_status,
    input logic                         cmd_pwr_axil_busy,
    input logic                         cmd_pwr_idle,
    input logic                         s_axil_request,
    input logic       [GATED_UNITS-1:0] unit_busy,
    input logic       [GATED_UNITS-1:0] unit_pending,
    input logic       [GATED_UNITS-1:0] clock_enable
);

  logic                          quiet;
  logic        [GATED_UNITS-1:0] unit_active;
  logic        [GATED_UNITS-1:0] recent_q    [HOLD_CYCLES];
  logic        [GATED_UNITS-1:0] recent_any;
  pwr_status_t                   status;

  assign unit_active = unit_busy | unit_pending;
  assign quiet = cmd_pwr_idle && !(|unit_active);
  assign status = pwr_cmd_status;

  // Activity of the last HOLD_CYCLES cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < HOLD_CYCLES; k++) begin
        recent_q[k] <= '0;
      end
    end else begin
      recent_q[0] <= unit_active;
      for (int k = 1; k < HOLD_CYCLES; k++) begin
        recent_q[k] <= recent_q[k-1];
      end
    end
  end

  always_comb begin
    recent_any = unit_active;
    for (int k = 0; k < HOLD_CYCLES; k++) begin
      recent_any = recent_any | recent_q[k];
    end
  end

  // Handshake outputs
  accept_deny_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(!qaccept_n && qdeny))
  else $error("qaccept_n and qdeny asserted together");

  reset_answer :
  assert property (@(posedge clk) !rst_n |-> !qaccept_n && !qdeny)
  else $error("qaccept_n or qdeny high in reset");

  accept_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(qaccept_n) |-> $past(!qreq_n_sync))
  else $error("accepted without a request");

  accept_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      qaccept_n
  ) |-> $past(
      pwr_cmd_axil_close
  ) && $past(
      pwr_cmd_axil_close, 2
  ) && $past(
      !cmd_pwr_axil_busy, 2
  ))
  else $error("accepted before the register port drained");

  accept_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(qaccept_n) |-> $past(quiet))
  else $error("accepted while not idle");

  deny_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      qdeny
  ) |-> qaccept_n && $past(
      !qreq_n_sync
  ))
  else $error("denied without a request");

  deny_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      qdeny
  ) |-> $past(
      pwr_cmd_axil_close
  ) && $past(
      !cmd_pwr_axil_busy, 2
  ))
  else $error("denied before the register port drained");

  deny_only_busy :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(qdeny) |-> $past(!quiet))
  else $error("denied while idle");

  exit_on_release :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(qaccept_n) |-> $past(qreq_n_sync))
  else $error("left Q_STOPPED while the request was held");

  deny_until_release :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(qdeny) |-> $past(qreq_n_sync))
  else $error("qdeny fell while the request was held");

  answer_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    !qreq_n_sync && (!qaccept_n || qdeny) |=> $stable(
      {qaccept_n, qdeny}
  ))
  else $error("answer changed while the request was held");

  // Controller side: qreq_n may rise only after an answer
  request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state_q == PWR_DRAIN) || (state_q == PWR_JUDGE) |-> !qreq_n_sync)
  else $error("qreq_n released before accept or deny");

  // Command unit controls
  stopped_when_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_cmd_stop == !qaccept_n)
  else $error("pwr_cmd_stop does not follow qaccept_n");

  closed_when_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_cmd_stop |-> pwr_cmd_axil_close)
  else $error("register port open while stopped");

  open_when_denied :
  assert property (@(posedge clk) disable iff (!rst_n) qdeny |-> !pwr_cmd_axil_close)
  else $error("register port closed after a denial");

  closed_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) qaccept_n && !qdeny && $past(
      !qreq_n_sync
  ) && $past(
      qaccept_n
  ) && $past(
      !qdeny
  ) |-> pwr_cmd_axil_close)
  else $error("register port open during a request");

  // Activity hint
  wake_on_host :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_request |-> qactive)
  else $error("host request without qactive");

  // Status register
  status_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    status.stopped == !qaccept_n && status.clock_enable == clock_enable &&
        status.reserved_high == '0 && status.reserved_low == '0)
  else $error("PWR_STATUS does not match the outputs");

  denied_flag :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(qdeny) |-> status.denied)
  else $error("PWR_STATUS.denied not set by a denial");

  // Clock enables
  enable_when_active :
  assert property (@(posedge clk) disable iff (!rst_n) (clock_enable & unit_active) == unit_active)
  else $error("unit busy or request pending with its clock gated");

  enable_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (clock_enable & recent_any) == recent_any)
  else $error("clock gated within the hold after activity");

  enable_closes :
  assert property (@(posedge clk) disable iff (!rst_n) (clock_enable & ~recent_any) == '0)
  else $error("clock enabled after the hold expired");

endmodule
