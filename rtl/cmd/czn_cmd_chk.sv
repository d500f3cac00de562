// Completion fields taken from the prefetch slots, against a shadow of the read responses
module czn_cmd_chk
  import czn_pkg::*;
  import czn_cmd_pkg::*;
#(
    parameter int unsigned OWED_W = RING_PTR_W + 2
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   dma_cmd_rd_rsp_valid,
    input logic                   dma_cmd_rd_rsp_ready,
    input ring_idx_t              rd_rsp_ring,
    input logic                   rd_rsp_slot,
    input axi_resp_e              rd_rsp_resp,
    input logic                   rd_rsp_irq,
    // Only enable, sem and count of a signal reach the completion
    /* verilator lint_off UNUSEDSIGNAL */
    input sem_ref_t               rd_rsp_signal0,
    input sem_ref_t               rd_rsp_signal1,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [RINGS-1:0] regs_ring_flush,
    input logic                   dispatch_fetch_take_valid,
    input ring_idx_t              dispatch_fetch_take_ring,
    input ring_ptr_t  [RINGS-1:0] dispatch_ring_head,
    input logic                   dispatch_cpl_alloc_valid,
    input job_entry_t             dispatch_cpl_alloc_entry,
    input logic                   dispatch_cpl_imm_valid,
    input job_entry_t             dispatch_cpl_imm_job,
    input logic                   cpl_regs_done_valid,
    input ring_idx_t              cpl_regs_done_ring
);

  // Shadow of each slot, written by the read response that fills it. A slot is emptied by
  // the take of its ring's head, a flush of its ring, or a reset.
  logic [RINGS-1:0][SLOTS-1:0] read_ok_q;
  logic [RINGS-1:0][SLOTS-1:0] irq_q;
  sem_op_t [RINGS-1:0][SLOTS-1:0] signal0_q;
  sem_op_t [RINGS-1:0][SLOTS-1:0] signal1_q;
  logic [RINGS-1:0][OWED_W-1:0] done_owed_q;
  logic response_fire;
  logic response_ok;
  logic head_slot;
  logic head_read_ok;
  logic expected_irq;
  sem_op_t expected_signal0;
  sem_op_t expected_signal1;
  // The sequence number is left to the dispatch checker
  /* verilator lint_off UNUSEDSIGNAL */
  job_entry_t entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic one_entry;
  logic entry_matches;
  logic done_owed;

  assign response_fire = dma_cmd_rd_rsp_valid && dma_cmd_rd_rsp_ready;
  assign response_ok   = (rd_rsp_resp != AXI_RESP_SLVERR) && (rd_rsp_resp != AXI_RESP_DECERR);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ok_q <= '0;
      irq_q <= '0;
      signal0_q <= '0;
      signal1_q <= '0;
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        if (regs_ring_flush[r]) begin
          read_ok_q[r] <= '0;
        end
      end
      if (dispatch_fetch_take_valid) begin
        read_ok_q[dispatch_fetch_take_ring][head_slot] <= 1'b0;
      end
      if (response_fire) begin
        read_ok_q[rd_rsp_ring][rd_rsp_slot] <= response_ok;
        irq_q[rd_rsp_ring][rd_rsp_slot] <= rd_rsp_irq;
        signal0_q[rd_rsp_ring][rd_rsp_slot] <= sem_op(rd_rsp_signal0);
        signal1_q[rd_rsp_ring][rd_rsp_slot] <= sem_op(rd_rsp_signal1);
      end
    end
  end

  // Expected entry of this cycle's take
  // Only a descriptor read without error lends the completion its irq bit and signals.
  assign head_slot = dispatch_ring_head[dispatch_fetch_take_ring][0];
  assign head_read_ok = read_ok_q[dispatch_fetch_take_ring][head_slot];
  assign expected_irq = head_read_ok && irq_q[dispatch_fetch_take_ring][head_slot];
  assign expected_signal0 = head_read_ok ? signal0_q[dispatch_fetch_take_ring][head_slot] : '0;
  assign expected_signal1 = head_read_ok ? signal1_q[dispatch_fetch_take_ring][head_slot] : '0;
  assign entry = dispatch_cpl_alloc_valid ? dispatch_cpl_alloc_entry : dispatch_cpl_imm_job;

  assign one_entry = (dispatch_fetch_take_valid == (dispatch_cpl_alloc_valid ||
                                                    dispatch_cpl_imm_valid)) &&
      !(dispatch_cpl_alloc_valid && dispatch_cpl_imm_valid);
  assign entry_matches = !dispatch_fetch_take_valid ||
      ((entry.ring == dispatch_fetch_take_ring) && (entry.irq == expected_irq) &&
       (entry.signal0 == expected_signal0) && (entry.signal1 == expected_signal1));

  // Done interrupts owed per ring
  // Each take of a descriptor read without error and with irq set may raise done once, when
  // its record is answered OKAY. A record lost to a write error raises none.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_owed_q <= '0;
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        logic owe;
        logic pay;
        owe = dispatch_fetch_take_valid && (dispatch_fetch_take_ring == RING_W'(r)) && expected_irq;
        pay = cpl_regs_done_valid && (cpl_regs_done_ring == RING_W'(r));
        if (owe != pay) begin
          done_owed_q[r] <= owe ? done_owed_q[r] + 1'b1 : done_owed_q[r] - 1'b1;
        end
      end
    end
  end

  assign done_owed = !cpl_regs_done_valid || (done_owed_q[cpl_regs_done_ring] != '0);

  one_entry_per_take :
  assert property (@(posedge clk) disable iff (!rst_n) one_entry)
  else $error("a take did not produce exactly one completion entry");

  entry_from_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n) entry_matches)
  else
    $error(
        "ring %0d entry irq %0b signals %0b%0b, from its read (ok %0b) irq %0b signals %0b%0b",
        $sampled(dispatch_fetch_take_ring),
        $sampled(entry.irq),
        $sampled(entry.signal0.enable),
        $sampled(entry.signal1.enable),
        $sampled(head_read_ok),
        $sampled(expected_irq),
        $sampled(expected_signal0.enable),
        $sampled(expected_signal1.enable)
    );

  done_only_when_owed :
  assert property (@(posedge clk) disable iff (!rst_n) done_owed)
  else
    $error(
        "ring %0d done raised without a record of a descriptor read without error with irq set",
        $sampled(cpl_regs_done_ring)
    );

endmodule
