// Response handshake of czn_cmd_cpl under a legal memory side
module cmd_cpl_response_env
  import czn_pkg::*;
  import czn_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cmd_live,
    input logic dispatch_cpl_alloc_valid,
    input job_entry_t dispatch_cpl_alloc_entry,
    input logic dispatch_cpl_imm_valid,
    input cpl_entry_t dispatch_cpl_imm_entry,
    input logic [ENGINES-1:0] engine_cmd_done_valid,
    input job_done_t [ENGINES-1:0] engine_cmd_done,
    input logic sem_cpl_overflow,
    input logic [RINGS-1:0][AXI_ADDR_W-1:0] regs_ring_cq_base,
    input ring_size_t [RINGS-1:0] regs_ring_size,
    input logic cmd_dma_wr_req_ready,
    input logic dma_cmd_wr_rsp_valid,
    input cmd_wr_rsp_t dma_cmd_wr_rsp
);
  logic cmd_dma_wr_req_valid;
  logic dma_cmd_wr_rsp_ready;
  logic [7:0] outstanding;
  logic started;

  czn_cmd_cpl dut (
      .clk, .rst_n, .cmd_live,
      .dispatch_cpl_alloc_valid, .dispatch_cpl_alloc_entry,
      .cpl_dispatch_tag_valid(), .cpl_dispatch_tag(),
      .dispatch_cpl_imm_valid, .dispatch_cpl_imm_entry, .cpl_dispatch_imm_ready(),
      .engine_cmd_done_valid, .cmd_engine_done_ready(), .engine_cmd_done,
      .cpl_sem_load(), .cpl_sem_next_signal0(), .cpl_sem_next_signal1(),
      .cpl_sem_valid(), .cpl_sem_signal0(), .cpl_sem_signal1(), .sem_cpl_overflow,
      .regs_ring_cq_base, .regs_ring_size,
      .cpl_ring_issued(), .cpl_ring_cq_tail(),
      .cpl_regs_error_valid(), .cpl_regs_error_ring(), .cpl_regs_error_index(),
      .cpl_regs_error_status(),
      .cpl_regs_cq_error_valid(), .cpl_regs_cq_error_ring(), .cpl_regs_cq_error_index(),
      .cpl_regs_cq_error_status(),
      .cpl_regs_done_valid(), .cpl_regs_done_ring(),
      .cmd_dma_wr_req_valid, .cmd_dma_wr_req_ready, .cmd_dma_wr_req(),
      .dma_cmd_wr_rsp_valid, .dma_cmd_wr_rsp_ready, .dma_cmd_wr_rsp
  );

  // Writes outstanding, as the memory side counts them
  always_ff @(posedge clk) begin
    if (!rst_n) outstanding <= '0;
    else outstanding <= outstanding + 8'(cmd_dma_wr_req_valid && cmd_dma_wr_req_ready)
                                    - 8'(dma_cmd_wr_rsp_valid && dma_cmd_wr_rsp_ready);
  end

  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  // Start in reset. The memory side answers only a write it has accepted, and
  // only once the unit has left reset, which is all the interface allows.
  always_comb begin
    if (!started) assume (!rst_n);
    if (rst_n) assume (!dma_cmd_wr_rsp_valid || (cmd_live && outstanding != 0));

    // Every response is then taken when offered
    if (rst_n && started) assert (!dma_cmd_wr_rsp_valid || dma_cmd_wr_rsp_ready);
  end
endmodule
