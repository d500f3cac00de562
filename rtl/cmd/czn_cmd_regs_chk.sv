// Register port checks: stable responses, nothing accepted out of reset, address decodes,
// staged semaphore writes
module czn_cmd_regs_chk
  import czn_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     cmd_live,
    input logic                     s_axil_awready,
    input logic                     s_axil_wready,
    input logic                     s_axil_arready,
    input logic                     s_axil_bvalid,
    input logic                     s_axil_bready,
    input logic [              1:0] s_axil_bresp,
    input logic                     s_axil_rvalid,
    input logic                     s_axil_rready,
    input logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [              1:0] s_axil_rresp,
    input logic                     aw_held_q,
    input logic [  AXIL_ADDR_W-1:0] aw_addr_q,
    input logic                     aw_sem_q,
    input logic [         SEMS-1:0] aw_sem_select_q,
    input logic [        RINGS-1:0] aw_ring_q,
    input logic                     write_fire,
    input logic [AXIL_DATA_W/8-1:0] w_strb_q,
    input logic [  AXIL_DATA_W-1:0] w_data_q,
    input logic                     regs_sem_write_valid,
    input logic [    SEM_IDX_W-1:0] regs_sem_write_index,
    input logic [         SEMS-1:0] regs_sem_write_select,
    input logic [  AXIL_DATA_W-1:0] regs_sem_write_delta,
    input logic                     sem_regs_answer_ok,
    input logic                     cmd_pwr_axil_busy
);

  // SEM[0] to SEM[15], then the ring pages of 64 bytes
  localparam logic [AXIL_ADDR_W-1:0] SEM_BASE = 16'h0080;
  localparam logic [AXIL_ADDR_W-1:0] SEM_END = 16'h00C0;
  localparam logic [AXIL_ADDR_W-1:0] RING_BASE = 16'h0100;
  localparam logic [AXIL_ADDR_W-1:0] RING_END = 16'h0200;

  logic quiet_when_dead;
  logic b_held_q;
  logic r_held_q;
  logic [1:0] bresp_q;
  logic [AXIL_DATA_W+1:0] r_q;
  // Read only by the formal properties, which have no $stable
  /* verilator lint_off UNUSEDSIGNAL */
  logic responses_stable;
  /* verilator lint_on UNUSEDSIGNAL */
  logic decode_ok;
  logic sem_accepted;
  logic sem_accepted_q;
  logic [SEM_IDX_W-1:0] sem_accepted_index_q;
  logic [AXIL_DATA_W-1:0] sem_accepted_delta_q;
  logic sem_answer_q;
  logic sem_once;

  assign quiet_when_dead = cmd_live || !(s_axil_awready || s_axil_wready || s_axil_arready ||
                                         s_axil_bvalid || s_axil_rvalid);

  // A response offered and not taken must be offered again unchanged
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_held_q <= 1'b0;
      r_held_q <= 1'b0;
    end else begin
      b_held_q <= s_axil_bvalid && !s_axil_bready;
      r_held_q <= s_axil_rvalid && !s_axil_rready;
    end
  end

  always_ff @(posedge clk) begin
    bresp_q <= s_axil_bresp;
    r_q <= {s_axil_rresp, s_axil_rdata};
  end

  assign responses_stable = (!b_held_q || (s_axil_bvalid && (s_axil_bresp == bresp_q))) &&
      (!r_held_q || (s_axil_rvalid && ({s_axil_rresp, s_axil_rdata} == r_q)));

  // The decodes taken with the write address match the address they are held with
  assign decode_ok = !aw_held_q || ((aw_sem_q == ((aw_addr_q >= SEM_BASE) &&
      (aw_addr_q < SEM_END) && (aw_addr_q[1:0] == 2'b00))) &&
      (aw_sem_select_q == (SEMS'(1) << aw_addr_q[5:2])) &&
      (aw_ring_q == (((aw_addr_q >= RING_BASE) && (aw_addr_q < RING_END)) ?
      RINGS'(1) << aw_addr_q[7:6] : '0)));

  // Staged semaphore write
  // A whole write to SEM[s] that the port performs is judged in the next cycle alone, with the
  // address and data it was taken with, and its response appears the cycle after with the
  // answer that the semaphore unit holds from the check (its own checker ties that answer to
  // the check). Until then it counts as a transfer part-way, and no earlier response is left in
  // the B slot.
  assign sem_accepted = write_fire && (w_strb_q == '1) && (aw_addr_q >= SEM_BASE) &&
      (aw_addr_q < SEM_END) && (aw_addr_q[1:0] == 2'b00);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sem_accepted_q <= 1'b0;
      sem_answer_q   <= 1'b0;
    end else begin
      sem_accepted_q <= sem_accepted;
      sem_answer_q   <= regs_sem_write_valid;
    end
  end

  always_ff @(posedge clk) begin
    sem_accepted_index_q <= aw_addr_q[5:2];
    sem_accepted_delta_q <= w_data_q;
  end

  assign sem_once = (regs_sem_write_valid == sem_accepted_q) &&
      (!regs_sem_write_valid || ((regs_sem_write_index == sem_accepted_index_q) &&
      (regs_sem_write_select == (SEMS'(1) << sem_accepted_index_q)) &&
      (regs_sem_write_delta == sem_accepted_delta_q) && cmd_pwr_axil_busy && !s_axil_bvalid)) &&
      (!sem_answer_q || (s_axil_bvalid &&
      (s_axil_bresp == (sem_regs_answer_ok ? AXI_RESP_OKAY : AXI_RESP_SLVERR))));

`ifndef FORMAL
  quiet_out_of_reset :
  assert property (@(posedge clk) quiet_when_dead)
  else $error("register port active in reset or in the cycle it is released");

  b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("write response changed before it was taken");

  r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ))
  else $error("read response changed before it was taken");

  address_decode :
  assert property (@(posedge clk) disable iff (!rst_n) decode_ok)
  else $error("ring or semaphore decode does not match the held write address");

  sem_write_once :
  assert property (@(posedge clk) disable iff (!rst_n) sem_once)
  else $error("semaphore write not judged once in the cycle after it was taken, or not answered");
`else
  formal_quiet_out_of_reset :
  assert property (@(posedge clk) quiet_when_dead);

  formal_responses_stable :
  assert property (@(posedge clk) !rst_n || responses_stable);

  formal_address_decode :
  assert property (@(posedge clk) !rst_n || decode_ok);

  formal_sem_write_once :
  assert property (@(posedge clk) !rst_n || sem_once);
`endif

endmodule
