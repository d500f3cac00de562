// Assertions on the client ports of the scratchpad
module czn_spm_chk #(
    parameter int unsigned PORTS = czn_pkg::SPM_PORTS,
    parameter int unsigned MAX_WORDS = 4,
    parameter int unsigned BANKS = 20,
    parameter logic [PORTS-1:0] WRITE_PORTS = '0,
    parameter logic [PORTS-1:0] SCALE_SIDE_PORTS = '0,
    parameter logic [PORTS-1:0] URGENT_PORTS = '0
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic               [PORTS-1:0]                port_valid,
    input logic               [PORTS-1:0]                port_ready,
    input czn_pkg::spm_cmd_t  [PORTS-1:0]                port_req,
    input logic               [PORTS-1:0][MAX_WORDS-1:0] port_word_en,
    input czn_pkg::spm_word_t [PORTS-1:0][MAX_WORDS-1:0] port_wdata,
    input czn_pkg::spm_mask_t [PORTS-1:0][MAX_WORDS-1:0] port_wmask,
    input logic               [PORTS-1:0]                port_scale_en,
    input czn_pkg::spm_cmd_t  [PORTS-1:0]                port_scale_req,
    input czn_pkg::spm_word_t [PORTS-1:0]                port_scale_wdata,
    input logic               [PORTS-1:0][    BANKS-1:0] port_elem_banks,
    input logic               [PORTS-1:0][    BANKS-1:0] port_scale_banks,
    // Only the operand ports have an urgency input
    /* verilator lint_off UNUSEDSIGNAL */
    input logic               [PORTS-1:0]                port_urgent,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic               [PORTS-1:0]                head_valid,
    input logic               [PORTS-1:0]                arb_urgent,
    input logic               [PORTS-1:0]                port_grant,
    input logic               [PORTS-1:0]                grant_pulse,
    input logic               [PORTS-1:0]                rsp_valid,
    input logic                                          spm_busy
);

  import czn_pkg::*;

  logic settled_q;
  logic checks_off;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

  // Multi-cycle properties also end at the first edge after a reset, because a gated
  // clock can stop for the whole reset and Verilator tests disable iff at edges only
  assign checks_off = !rst_n || !settled_q;

  // Reset
  a_quiet_in_reset :
  assert property (@(posedge clk)
      !settled_q |-> port_ready == '0 && port_grant == '0 && grant_pulse == '0 && rsp_valid == '0)
  else $error("czn_spm: ready, grant or response in reset or in the cycle it is released");

  // Power
  a_busy_while_queued :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid != '0 |-> spm_busy)
  else $error("czn_spm: not busy while a queue holds a request");

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    // Client holds its request until the push
    a_valid_held :
    assert property (@(posedge clk) disable iff (checks_off)
        port_valid[p] && !port_ready[p] |=> port_valid[p] && $stable(
        port_req[p]
    ) && $stable(
        port_word_en[p]
    ) && $stable(
        port_wdata[p]
    ) && $stable(
        port_wmask[p]
    ) && $stable(
        port_scale_en[p]
    ) && $stable(
        port_scale_req[p]
    ) && $stable(
        port_scale_wdata[p]
    ))
    else $error("czn_spm: port %0d dropped or changed a request before its push", p);

    // A port with a scale side sends element words on its main side only
    a_scale_side :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_valid[p] && SCALE_SIDE_PORTS[p] |->
        !port_req[p].addr[czn_pkg::SPM_WADDR_W-1] &&
        (!port_scale_en[p] || port_scale_req[p].addr[czn_pkg::SPM_WADDR_W-1]) &&
        ((port_elem_banks[p] & port_scale_banks[p]) == '0))
    else $error("czn_spm: port %0d mixes its element and scale sides", p);

    a_direction :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_valid[p] |-> port_req[p].write == WRITE_PORTS[p])
    else $error("czn_spm: port %0d request direction does not match the port", p);

    // Grant pulse, one per grant in the next cycle
    a_grant_pulse :
    assert property (@(posedge clk) disable iff (checks_off) port_grant[p] |=> grant_pulse[p])
    else $error("czn_spm: port %0d grant without its pulse", p);

    a_pulse_needs_grant :
    assert property (@(posedge clk) disable iff (checks_off) grant_pulse[p] |-> $past(
        port_grant[p]
    ))
    else $error("czn_spm: port %0d grant pulse without a grant", p);

    // Urgency reaches the arbiter one cycle after the client raises it
    if (URGENT_PORTS[p]) begin : g_urgent
      // Written as two implications, because a gated clock can have no edge in reset
      // and $past would then reach back before it
      a_urgency_rises :
      assert property (@(posedge clk) disable iff (checks_off) port_urgent[p] |=> arb_urgent[p])
      else $error("czn_spm: port %0d urgency not registered once on entry", p);

      a_urgency_falls :
      assert property (@(posedge clk) disable iff (checks_off) !port_urgent[p] |=> !arb_urgent[p])
      else $error("czn_spm: port %0d urgency not registered once on entry", p);

      // Review R15: a head that turns urgent while it waits
      c_head_turns_urgent :
      cover property (@(posedge clk) disable iff (checks_off)
          head_valid[p] && !port_grant[p] && !arb_urgent[p] ##1 head_valid[p] && arb_urgent[p]);
    end else begin : g_calm
      a_never_urgent :
      assert property (@(posedge clk) disable iff (!rst_n) !arb_urgent[p])
      else $error("czn_spm: port %0d is urgent but not an operand port", p);
    end

    // One response per granted read
    if (WRITE_PORTS[p]) begin : g_write
      a_no_response :
      assert property (@(posedge clk) disable iff (!rst_n) !rsp_valid[p])
      else $error("czn_spm: response on write port %0d", p);
    end else begin : g_read
      a_response_after_grant :
      assert property (@(posedge clk) disable iff (checks_off)
          port_grant[p] |-> ##SPM_RD_LATENCY rsp_valid[p])
      else $error("czn_spm: port %0d read response missing", p);

      a_response_needs_grant :
      assert property (@(posedge clk) disable iff (!rst_n) rsp_valid[p] |-> $past(
          port_grant[p], SPM_RD_LATENCY
      ))
      else
        $error(
            "czn_spm: port %0d response without a read granted %0d cycles before", p, SPM_RD_LATENCY
        );
    end
  end

endmodule
