// Assertions for czn_vpu: handshakes, scratchpad requests, ordering and the scoreboard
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
    input logic spm_vpu_rd_rsp_valid,
    input logic vpu_wr_spm_req_valid,
    input logic spm_vpu_wr_req_ready,
    input czn_pkg::spm_cmd_t vpu_wr_spm_req,
    input logic [czn_pkg::VPU_PORT_WORDS-1:0] vpu_wr_spm_req_word_en,
    input czn_pkg::spm_word_t [czn_pkg::VPU_PORT_WORDS-1:0] vpu_wr_spm_req_wdata,
    input czn_pkg::spm_mask_t [czn_pkg::VPU_PORT_WORDS-1:0] vpu_wr_spm_req_wmask,
    input logic vpu_busy,
    // Internal state
    input logic response_expected,
    input logic loads_waiting,
    input logic stores_waiting,
    input logic [VREGS-1:0] busy_q,
    input logic exec_release_valid,
    input reg_idx_t exec_release_rd,
    input logic load_write_valid,
    input reg_idx_t load_write_rd,
    input logic issue_fire,
    input logic issue_fault_q,
    input logic seq_busy,
    input logic pm_write_valid,
    input logic program_active,
    input logic lane_input_valid,
    input lanes_t lane_c,
    input scale_t [LANES-1:0] lane_scale
);

  localparam int unsigned WORDS = czn_pkg::VPU_PORT_WORDS;

  logic settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

  // Reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !settled_q |-> !vector_cmd_job_ready && !vector_cmd_done_valid
      && !vpu_rd_spm_req_valid && !vpu_wr_spm_req_valid)
  else $error("czn_vpu: handshake active in reset or in the cycle it is released");

  // Job handshakes
  a_job_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_vector_job_valid && !vector_cmd_job_ready |=> cmd_vector_job_valid &&
      $stable(
      cmd_vector_job
  ))
  else $error("czn_vpu: job withdrawn or changed before it was taken");

  a_done_held :
  assert property (@(posedge clk) disable iff (!rst_n)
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

  // Scratchpad requests
  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      vpu_rd_spm_req_valid && !spm_vpu_rd_req_ready |=> vpu_rd_spm_req_valid &&
      $stable(
      vpu_rd_spm_req
  ) && $stable(
      vpu_rd_spm_req_word_en
  ))
  else $error("czn_vpu: read request changed before its grant");

  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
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

  // Scoreboard
  a_pipe_write_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      exec_release_valid |-> busy_q[exec_release_rd])
  else $error("czn_vpu: lane result for v%0d, which has no pending write", exec_release_rd);

  a_load_write_pending :
  assert property (@(posedge clk) disable iff (!rst_n) load_write_valid |-> busy_q[load_write_rd])
  else $error("czn_vpu: load data for v%0d, which has no pending write", load_write_rd);

  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n)
      exec_release_valid && load_write_valid |-> exec_release_rd != load_write_rd)
  else $error("czn_vpu: lanes and load write v%0d in one cycle", load_write_rd);

  // Issue
  a_sequencer_alone :
  assert property (@(posedge clk) disable iff (!rst_n) seq_busy |-> !issue_fire)
  else $error("czn_vpu: instruction issued while the sequencer runs");

  a_nothing_after_fault :
  assert property (@(posedge clk) disable iff (!rst_n) issue_fault_q |-> !issue_fire)
  else $error("czn_vpu: instruction issued after a fault");

  a_program_writes :
  assert property (@(posedge clk) disable iff (!rst_n) pm_write_valid |-> program_active)
  else $error("czn_vpu: program memory written outside a program load");

  // A positive step scale needs a normal addend, which the sequencer's steps guarantee
  for (genvar i = 0; i < LANES; i++) begin : g_lane
    a_scaled_addend :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_input_valid && (lane_scale[i] > 0) |->
        (lane_c[i][30:23] != '0) || (lane_c[i][30:0] == '0))
    else $error("czn_vpu: lane %0d scaled by a positive step with a subnormal addend", i);
  end

endmodule
