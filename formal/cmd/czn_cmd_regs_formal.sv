// Formal harness of the register port, every other input free
module czn_cmd_regs_formal
  import czn_pkg::*;
  import czn_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic [2:0] s_axil_awprot,
    input logic s_axil_awvalid,
    input logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input logic s_axil_wvalid,
    input logic s_axil_bready,
    input logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic [2:0] s_axil_arprot,
    input logic s_axil_arvalid,
    input logic s_axil_rready,
    input logic pwr_cmd_stop,
    input logic pwr_cmd_axil_close,
    input logic [15:0] pwr_cmd_status,
    input logic [ENGINES-1:0] engine_cmd_busy,
    input logic cmd_idle,
    input ring_ptr_t [RINGS-1:0] dispatch_ring_head,
    input ring_ptr_t [RINGS-1:0] cpl_ring_cq_tail,
    input logic [RINGS-1:0] fetch_ring_idle,
    input ring_ptr_t [RINGS-1:0] fetch_ring_count,
    input logic [RINGS-1:0] dispatch_regs_fail,
    input status_e [RINGS-1:0] dispatch_regs_fail_status,
    input logic cpl_regs_error_valid,
    input ring_idx_t cpl_regs_error_ring,
    input ring_ptr_t cpl_regs_error_index,
    input status_e cpl_regs_error_status,
    input logic cpl_regs_cq_error_valid,
    input ring_idx_t cpl_regs_cq_error_ring,
    input ring_ptr_t cpl_regs_cq_error_index,
    input status_e cpl_regs_cq_error_status,
    input logic cpl_regs_done_valid,
    input ring_idx_t cpl_regs_done_ring,
    input logic sem_write_accept,
    input logic [SEMS-1:0][SEM_W-1:0] sem_ring_count,
    input logic [2:0][AXIL_DATA_W-1:0] perf_regs_low,
    input logic [2:0][AXIL_DATA_W-1:0] perf_regs_high
);

  logic cmd_live_q;
  logic sem_regs_answer_ok;
  logic started_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic s_axil_awready;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_arready;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic cmd_pwr_axil_busy;
  logic [RINGS-1:0][AXI_ADDR_W-1:0] regs_ring_base;
  ring_size_t [RINGS-1:0] regs_ring_size;
  ring_ptr_t [RINGS-1:0] regs_ring_tail;
  logic [RINGS-1:0][AXI_ADDR_W-1:0] regs_ring_cq_base;
  ring_ptr_t [RINGS-1:0] regs_ring_cq_head;
  logic [RINGS-1:0] regs_ring_halted;
  logic [RINGS-1:0] regs_ring_aborting;
  ring_ptr_t [RINGS-1:0] regs_ring_abort_end;
  logic [RINGS-1:0] regs_ring_flush;
  logic [RINGS-1:0] regs_ring_tail_hold;
  logic regs_sem_write_valid;
  logic [SEM_IDX_W-1:0] regs_sem_write_index;
  logic [SEMS-1:0] regs_sem_write_select;
  logic [AXIL_DATA_W-1:0] regs_sem_write_delta;
  logic regs_perf_clear;
  logic [2:0] regs_perf_latch;
  logic irq_done;
  logic irq_error;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_live_q <= 1'b0;
    end else begin
      cmd_live_q <= 1'b1;
    end
  end

  // The semaphore unit's answer: the free decision of a check, held from the next cycle until
  // the next check, as the semaphore checker asserts of the unit itself.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sem_regs_answer_ok <= 1'b0;
    end else if (regs_sem_write_valid) begin
      sem_regs_answer_ok <= sem_write_accept;
    end
  end

  czn_cmd_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_live(cmd_live_q),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_rready(s_axil_rready),
      .pwr_cmd_stop(pwr_cmd_stop),
      .pwr_cmd_axil_close(pwr_cmd_axil_close),
      .pwr_cmd_status(pwr_cmd_status),
      .engine_cmd_busy(engine_cmd_busy),
      .cmd_idle(cmd_idle),
      .dispatch_ring_head(dispatch_ring_head),
      .cpl_ring_cq_tail(cpl_ring_cq_tail),
      .fetch_ring_idle(fetch_ring_idle),
      .fetch_ring_count(fetch_ring_count),
      .dispatch_regs_fail(dispatch_regs_fail),
      .dispatch_regs_fail_status(dispatch_regs_fail_status),
      .cpl_regs_error_valid(cpl_regs_error_valid),
      .cpl_regs_error_ring(cpl_regs_error_ring),
      .cpl_regs_error_index(cpl_regs_error_index),
      .cpl_regs_error_status(cpl_regs_error_status),
      .cpl_regs_cq_error_valid(cpl_regs_cq_error_valid),
      .cpl_regs_cq_error_ring(cpl_regs_cq_error_ring),
      .cpl_regs_cq_error_index(cpl_regs_cq_error_index),
      .cpl_regs_cq_error_status(cpl_regs_cq_error_status),
      .cpl_regs_done_valid(cpl_regs_done_valid),
      .cpl_regs_done_ring(cpl_regs_done_ring),
      .sem_regs_answer_ok(sem_regs_answer_ok),
      .sem_ring_count(sem_ring_count),
      .perf_regs_low(perf_regs_low),
      .perf_regs_high(perf_regs_high),
      .s_axil_awready(s_axil_awready),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .cmd_pwr_axil_busy(cmd_pwr_axil_busy),
      .regs_ring_base(regs_ring_base),
      .regs_ring_size(regs_ring_size),
      .regs_ring_tail(regs_ring_tail),
      .regs_ring_cq_base(regs_ring_cq_base),
      .regs_ring_cq_head(regs_ring_cq_head),
      .regs_ring_halted(regs_ring_halted),
      .regs_ring_aborting(regs_ring_aborting),
      .regs_ring_abort_end(regs_ring_abort_end),
      .regs_ring_flush(regs_ring_flush),
      .regs_ring_tail_hold(regs_ring_tail_hold),
      .regs_sem_write_valid(regs_sem_write_valid),
      .regs_sem_write_index(regs_sem_write_index),
      .regs_sem_write_select(regs_sem_write_select),
      .regs_sem_write_delta(regs_sem_write_delta),
      .regs_perf_clear(regs_perf_clear),
      .regs_perf_latch(regs_perf_latch),
      .irq_done(irq_done),
      .irq_error(irq_error)
  );

  // Assumptions
  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // Induction lemma
  // The channel flops are clear whenever the port is not live.
  always_comb begin
    lemma_quiet_flops :
    assert (cmd_live_q || !(u_regs.aw_held_q || u_regs.w_held_q || u_regs.ar_held_q ||
                            u_regs.b_valid_q || u_regs.r_valid_q));
  end

endmodule
