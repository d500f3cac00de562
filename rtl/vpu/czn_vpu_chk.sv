// Assertions for czn_vpu: handshakes, scratchpad requests, ordering, the scoreboard and the
// function and reduction units
module czn_vpu_chk
  import czn_vpu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cmd_vector_job_valid,
    input logic vector_cmd_job_ready,
    input czn_pkg::job_t cmd_vector_job,
    input logic vector_cmd_done_valid,
    input logic cmd_vector_done_ready,
    input czn_pkg::job_done_t vector_cmd_done,
    input logic vpu_rd_spm_req_valid,
    input logic spm_vpu_rd_req_ready,
    input czn_pkg::spm_cmd_t vpu_rd_spm_req,
    input logic [czn_pkg::VPU_PORT_WORDS-1:0] vpu_rd_spm_req_word_en,
    input logic spm_vpu_rd_grant,
    input logic spm_vpu_rd_rsp_valid,
    input logic vpu_wr_spm_req_valid,
    input logic spm_vpu_wr_req_ready,
    input czn_pkg::spm_cmd_t vpu_wr_spm_req,
    input logic [czn_pkg::VPU_PORT_WORDS-1:0] vpu_wr_spm_req_word_en,
    input czn_pkg::spm_word_t [czn_pkg::VPU_PORT_WORDS-1:0] vpu_wr_spm_req_wdata,
    input czn_pkg::spm_mask_t [czn_pkg::VPU_PORT_WORDS-1:0] vpu_wr_spm_req_wmask,
    input logic spm_vpu_wr_grant,
    input logic vpu_busy,
    // Internal state
    input logic response_expected,
    input logic read_load,
    input logic write_load,
    input logic [READ_TAG_COUNT_W-1:0] read_tags,
    input logic [WRITE_COUNT_W-1:0] writes_ungranted,
    input logic loads_waiting,
    input logic stores_waiting,
    input logic load_queued,
    input logic store_queued,
    input logic [VREGS-1:0] pending_q,
    input logic [VREGS-1:0] pending_set,
    input logic [VREGS-1:0] pending_clear,
    input logic lane_write_valid,
    input reg_idx_t lane_write_rd,
    input logic load_write_valid,
    input reg_idx_t load_write_rd,
    input logic func_write_valid,
    input reg_idx_t func_write_rd,
    input logic reduce_write_valid,
    input reg_idx_t reduce_write_rd,
    input logic issue_fire,
    input logic issue_register_hazard,
    input logic issue_scalar_hazard,
    input logic issue_fault_q,
    input logic issue_func_valid,
    input logic func_issue_ready,
    input logic func_busy,
    input logic issue_reduce_valid,
    input logic reduce_issue_ready,
    input logic reduce_busy,
    input logic pipe_empty,
    input logic lsu_idle,
    input logic scalar_busy,
    input logic pm_write_valid,
    input logic program_active,
    input logic [czn_vpu_pkg::SREGS-1:0][31:0] sreg_q,
    input logic [czn_vpu_pkg::SREGS-1:0] sreg_zero_q
);

  localparam int unsigned WORDS = czn_pkg::VPU_PORT_WORDS;
  localparam int unsigned COUNT_W = 4;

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

  // Write ports, the lane pipe in bit 0
  logic [3:0] write_valid;
  reg_idx_t [3:0] write_rd;

  assign write_valid = {reduce_write_valid, func_write_valid, load_write_valid, lane_write_valid};
  assign write_rd = {reduce_write_rd, func_write_rd, load_write_rd, lane_write_rd};

`ifdef FORMAL
  // Scoreboard
  for (genvar p = 0; p < 4; p++) begin : g_formal_port
    formal_write_pending :
    assert property (@(posedge clk) !rst_n || !write_valid[p] || pending_q[write_rd[p]]);

    for (genvar q = p + 1; q < 4; q++) begin : g_other
      formal_one_writer :
      assert property (@(posedge clk) !rst_n || !(write_valid[p] && write_valid[q]) ||
          (write_rd[p] != write_rd[q]));
    end
  end

  formal_set_apart_from_clear :
  assert property (@(posedge clk) !rst_n || ((pending_set & pending_clear) == '0));

  formal_set_only_when_clear :
  assert property (@(posedge clk) !rst_n || ((pending_set & pending_q) == '0));
`else

  // Reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !settled_q |-> !vector_cmd_job_ready && !vector_cmd_done_valid
      && !vpu_rd_spm_req_valid && !vpu_wr_spm_req_valid)
  else $error("czn_vpu: handshake active in reset or in the cycle it is released");

  // Job handshakes
  a_job_held :
  assert property (@(posedge clk) disable iff (checks_off)
      cmd_vector_job_valid && !vector_cmd_job_ready |=> cmd_vector_job_valid &&
      $stable(
      cmd_vector_job
  ))
  else $error("czn_vpu: job withdrawn or changed before it was taken");

  a_done_held :
  assert property (@(posedge clk) disable iff (checks_off)
      vector_cmd_done_valid && !cmd_vector_done_ready |=> vector_cmd_done_valid &&
      $stable(
      vector_cmd_done
  ))
  else $error("czn_vpu: completion withdrawn or changed before it was taken");

  a_done_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      vector_cmd_done_valid |-> vector_cmd_done.status inside {czn_pkg::STATUS_OK,
      czn_pkg::STATUS_INVALID, czn_pkg::STATUS_VPU_FAULT})
  else $error("czn_vpu: completion with status %0h", vector_cmd_done.status);

  a_busy_with_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      vector_cmd_done_valid || vpu_rd_spm_req_valid || vpu_wr_spm_req_valid |-> vpu_busy)
  else $error("czn_vpu: activity while vpu_busy is low");

  a_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) vector_cmd_job_ready |-> !vpu_busy)
  else $error("czn_vpu: job ready while a job is running");

  // Accesses pushed and not yet granted, counted from the ports alone
  logic read_push;
  logic write_push;
  logic [COUNT_W-1:0] reads_ungranted_q;
  logic [COUNT_W-1:0] writes_ungranted_q;

  assign read_push  = vpu_rd_spm_req_valid && spm_vpu_rd_req_ready;
  assign write_push = vpu_wr_spm_req_valid && spm_vpu_wr_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_ungranted_q  <= '0;
      writes_ungranted_q <= '0;
    end else begin
      reads_ungranted_q  <= reads_ungranted_q + COUNT_W'(read_push) - COUNT_W'(spm_vpu_rd_grant);
      writes_ungranted_q <= writes_ungranted_q + COUNT_W'(write_push) - COUNT_W'(spm_vpu_wr_grant);
    end
  end

  // Scratchpad requests
  a_read_held :
  assert property (@(posedge clk) disable iff (checks_off)
      vpu_rd_spm_req_valid && !spm_vpu_rd_req_ready |=> vpu_rd_spm_req_valid &&
      $stable(
      vpu_rd_spm_req
  ) && $stable(
      vpu_rd_spm_req_word_en
  ))
  else $error("czn_vpu: read request changed before its grant");

  a_write_held :
  assert property (@(posedge clk) disable iff (checks_off)
      vpu_wr_spm_req_valid && !spm_vpu_wr_req_ready |=> vpu_wr_spm_req_valid &&
      $stable(
      vpu_wr_spm_req
  ) && $stable(
      vpu_wr_spm_req_word_en
  ) && $stable(
      vpu_wr_spm_req_wdata
  ) && $stable(
      vpu_wr_spm_req_wmask
  ))
  else $error("czn_vpu: write request changed before its grant");

  // A request register is replaced only in the cycle its request is pushed
  a_read_no_push_unready :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_load && vpu_rd_spm_req_valid |-> spm_vpu_rd_req_ready)
  else $error("czn_vpu: read request register reloaded while the port was not ready");

  a_write_no_push_unready :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_load && vpu_wr_spm_req_valid |-> spm_vpu_wr_req_ready)
  else $error("czn_vpu: write request register reloaded while the port was not ready");

  // The unit's own counts agree with the ports: a tag for every read in the register or not
  // yet granted, and the count of ungranted writes
  a_read_tags :
  assert property (@(posedge clk) disable iff (!rst_n)
      COUNT_W'(read_tags) == COUNT_W'(vpu_rd_spm_req_valid) + reads_ungranted_q)
  else
    $error(
        "czn_vpu: %0d read tags queued for %0d reads not yet granted",
        read_tags,
        COUNT_W'(vpu_rd_spm_req_valid) + reads_ungranted_q
    );

  a_write_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      COUNT_W'(writes_ungranted) == writes_ungranted_q)
  else
    $error(
        "czn_vpu: %0d writes counted as ungranted, %0d pushed and not granted",
        writes_ungranted,
        writes_ungranted_q
    );

  a_read_grant_owed :
  assert property (@(posedge clk) disable iff (!rst_n) spm_vpu_rd_grant |-> reads_ungranted_q != '0)
  else $error("czn_vpu: read grant pulse with no read pushed and not granted");

  a_write_grant_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      spm_vpu_wr_grant |-> writes_ungranted_q != '0)
  else $error("czn_vpu: write grant pulse with no write pushed and not granted");

  a_read_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      vpu_rd_spm_req_valid |-> (vpu_rd_spm_req.addr[1:0] == 2'b00) && !vpu_rd_spm_req.write &&
      (vpu_rd_spm_req_word_en != '0))
  else $error("czn_vpu: read request unaligned, marked as a write or empty");

  a_write_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      vpu_wr_spm_req_valid |-> (vpu_wr_spm_req.addr[1:0] == 2'b00) && vpu_wr_spm_req.write &&
      (vpu_wr_spm_req_word_en != '0))
  else $error("czn_vpu: write request unaligned, not marked as a write or empty");

  for (genvar i = 0; i < WORDS; i++) begin : g_word
    a_write_mask_off :
    assert property (@(posedge clk) disable iff (!rst_n)
        vpu_wr_spm_req_valid && !vpu_wr_spm_req_word_en[i] |-> vpu_wr_spm_req_wmask[i] == '0)
    else $error("czn_vpu: byte mask on disabled word %0d", i);
  end

  // Every response arrives exactly when the tag line expects it
  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) spm_vpu_rd_rsp_valid == response_expected)
  else $error("czn_vpu: read response out of step with the granted requests");

  // A load and a store never wait together, which keeps the unit's accesses in program order
  a_memory_order :
  assert property (@(posedge clk) disable iff (!rst_n) !(loads_waiting && stores_waiting))
  else $error("czn_vpu: a load and a store wait for grants at the same time");

  // Order at the ports, read from the port valids, the queues and the counts of the grant
  // pulses rather than from the waiting flags that issue holds on. A request at a port is
  // always the younger access, so neither may wait while the other kind is ungranted.
  a_read_after_stores :
  assert property (@(posedge clk) disable iff (!rst_n)
      vpu_rd_spm_req_valid |-> !vpu_wr_spm_req_valid && !store_queued &&
      (writes_ungranted_q == '0))
  else $error("czn_vpu: load request at the port while a store awaits its grant");

  a_write_after_loads :
  assert property (@(posedge clk) disable iff (!rst_n)
      vpu_wr_spm_req_valid |-> !vpu_rd_spm_req_valid && !load_queued &&
      (reads_ungranted_q == '0))
  else $error("czn_vpu: store request at the port while a load awaits its grant");

  a_read_seen_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      vpu_rd_spm_req_valid || (reads_ungranted_q != '0) |-> loads_waiting)
  else $error("czn_vpu: read at the port or ungranted that issue does not see as waiting");

  a_write_seen_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      vpu_wr_spm_req_valid || (writes_ungranted_q != '0) |-> stores_waiting)
  else $error("czn_vpu: write at the port or ungranted that issue does not see as waiting");

  a_idle_ports :
  assert property (@(posedge clk) disable iff (!rst_n)
      lsu_idle |-> !vpu_rd_spm_req_valid && !vpu_wr_spm_req_valid &&
      (reads_ungranted_q == '0) && (writes_ungranted_q == '0))
  else $error("czn_vpu: memory side idle with a request at a port or not yet granted");

  // A job ends only after the grant pulse of its last access
  a_done_after_grants :
  assert property (@(posedge clk) disable iff (!rst_n)
      vector_cmd_done_valid |-> !vpu_rd_spm_req_valid && !vpu_wr_spm_req_valid &&
      (reads_ungranted_q == '0) && (writes_ungranted_q == '0))
  else $error("czn_vpu: job completed before the grant of its last access");

  // Scoreboard
  for (genvar p = 0; p < 4; p++) begin : g_port
    a_write_pending :
    assert property (@(posedge clk) disable iff (!rst_n) write_valid[p] |-> pending_q[write_rd[p]])
    else $error("czn_vpu: write port %0d writes v%0d, which has no pending write", p, write_rd[p]);

    for (genvar q = p + 1; q < 4; q++) begin : g_other
      a_one_writer :
      assert property (@(posedge clk) disable iff (!rst_n)
          write_valid[p] && write_valid[q] |-> write_rd[p] != write_rd[q])
      else $error("czn_vpu: write ports %0d and %0d both write v%0d", p, q, write_rd[p]);
    end
  end

  a_no_pending_reader :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_fire |-> !issue_register_hazard && !issue_scalar_hazard)
  else $error("czn_vpu: issue of an instruction that touches a register with a pending write");

  a_set_apart_from_clear :
  assert property (@(posedge clk) disable iff (!rst_n) (pending_set & pending_clear) == '0)
  else $error("czn_vpu: pending bit set and cleared for one register in the same cycle");

  a_set_only_when_clear :
  assert property (@(posedge clk) disable iff (!rst_n) (pending_set & pending_q) == '0)
  else $error("czn_vpu: a second write issued to a register with a pending write");

  // Function and reduction units
  a_func_taken :
  assert property (@(posedge clk) disable iff (!rst_n) issue_func_valid |-> func_issue_ready)
  else $error("czn_vpu: function instruction issued while the function unit was not ready");

  a_reduce_taken :
  assert property (@(posedge clk) disable iff (!rst_n) issue_reduce_valid |-> reduce_issue_ready)
  else $error("czn_vpu: reduction issued while the reduction unit was not ready");

  a_func_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(issue_func_valid && issue_reduce_valid))
  else $error("czn_vpu: function and reduction instructions issued in one cycle");

  a_quiet_units_in_reset :
  assert property (@(posedge clk) !settled_q |-> !func_write_valid && !reduce_write_valid &&
      !func_busy && !reduce_busy)
  else $error("czn_vpu: function or reduction unit active in reset or in its release cycle");

  // A job ends only when every unit has drained
  a_done_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      vector_cmd_done_valid |-> pipe_empty && lsu_idle && !scalar_busy && !func_busy &&
      !reduce_busy && (pending_q == '0))
  else $error("czn_vpu: job completed with work in flight");

  // Issue
  a_nothing_after_fault :
  assert property (@(posedge clk) disable iff (!rst_n) issue_fault_q |-> !issue_fire)
  else $error("czn_vpu: instruction issued after a fault");

  // Scalar zero flags
  logic [czn_vpu_pkg::SREGS-1:0] sreg_zero;

  always_comb begin
    for (int r = 0; r < czn_vpu_pkg::SREGS; r++) begin
      sreg_zero[r] = (sreg_q[r] == '0);
    end
  end

  a_scalar_zero_flags :
  assert property (@(posedge clk) disable iff (!rst_n) sreg_zero_q == sreg_zero)
  else $error("czn_vpu: scalar zero flag disagrees with its register");

  a_program_writes :
  assert property (@(posedge clk) disable iff (!rst_n) pm_write_valid |-> program_active)
  else $error("czn_vpu: program memory written outside a program load");
`endif

endmodule
