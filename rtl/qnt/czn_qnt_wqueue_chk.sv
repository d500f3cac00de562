// Assertions for czn_qnt_wqueue: slots, age order, picks and the scale queue
module czn_qnt_wqueue_chk
  import czn_pkg::*;
  import czn_qnt_pkg::*;
#(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned BANKS = 20,
    parameter bit LEAD = 1'b0,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      push_valid,
    input logic       [        DEPTH-1:0]            fill,
    input logic       [        DEPTH-1:0]            slot_valid,
    input logic       [        DEPTH-1:0][DEPTH-1:0] older,
    input qnt_block_t [        DEPTH-1:0]            slots,
    input logic       [        DEPTH-1:0][BANKS-1:0] slot_banks,
    input logic       [        DEPTH-1:0]            pick,
    input logic                                      pick_valid,
    input logic                                      pick_fire,
    input logic                                      pick_ready,
    // The offer side is checked in full only in a queue with a stage
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                      offer_valid,
    input logic                                      offer_ready,
    input qnt_block_t                                offer_block,
    input logic                                      offer_scale_en,
    input spm_waddr_t                                offer_scale_waddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [        BANKS-1:0]            stage_banks,
    input logic       [        BANKS-1:0]            read_banks,
    input logic                                      read_job,
    input logic       [        BANKS-1:0]            other_banks,
    input logic       [      LEVEL_W-1:0]            level,
    input logic                                      push_has_scale,
    input logic                                      scale_push_ready,
    input logic                                      scale_valid,
    input logic                                      scale_pop,
    input logic       [SCALE_LEVEL_W-1:0]            scale_level,
    input logic                                      request_valid,
    input logic                                      request_has_scale,
    input logic                                      request_job_end,
    input logic                                      wr_spm_req_scale_en,
    input spm_waddr_t                                wr_spm_req_scale_addr,
    input spm_word_t                                 wr_spm_req_scale_wdata,
    input logic                                      spm_wr_req_ready,
    input logic                                      spm_wr_grant,
    input logic                                      request_push,
    input logic                                      job_end
);

  logic settled_q;
  logic checks_off;
  logic age_total;
  logic [DEPTH-1:0] picked_elders;
  logic [BANKS-1:0] picked_banks;
  logic picked_job_end;
  logic picked_has_scale;
  logic picked_job;
  logic [DEPTH-1:0] slot_job_end;
  logic [DEPTH-1:0] slot_has_scale;
  logic [DEPTH-1:0] slot_job;
  logic [DEPTH-1:0] oldest;
  logic [BANKS-1:0] oldest_banks;
  logic oldest_job;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BANKS-1:0] offer_banks;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

  assign checks_off = !rst_n || !settled_q;

  // Banks of the block offered to the request register, its element word and any scale word
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      if (bank < (BANKS - SCALE_BANKS)) begin
        offer_banks[bank] = offer_valid &&
            (int'(offer_block.waddr) % (BANKS - SCALE_BANKS) == bank);
      end else begin
        offer_banks[bank] = offer_valid && offer_block.has_scale &&
            (int'(offer_scale_waddr) % SCALE_BANKS == bank - (BANKS - SCALE_BANKS));
      end
    end
  end

  // Fields of the valid slots, and the oldest of them
  always_comb begin
    oldest_banks = '0;
    oldest_job   = 1'b0;
    for (int slot = 0; slot < DEPTH; slot++) begin
      slot_job_end[slot] = slot_valid[slot] && slots[slot].job_end;
      slot_has_scale[slot] = slot_valid[slot] && slots[slot].has_scale;
      slot_job[slot] = slots[slot].job;
      oldest[slot] = slot_valid[slot] && ((older[slot] & slot_valid) == '0);
      if (oldest[slot]) begin
        oldest_banks = oldest_banks | slot_banks[slot];
        oldest_job   = oldest_job | slots[slot].job;
      end
    end
  end

  // Of two valid slots, exactly one is the older
  always_comb begin
    age_total = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      for (int j = 0; j < DEPTH; j++) begin
        if ((i != j) && slot_valid[i] && slot_valid[j] && (older[i][j] == older[j][i])) begin
          age_total = 1'b0;
        end
      end
    end
  end

  // The picked slot and what it knows
  always_comb begin
    picked_elders = '0;
    picked_banks = '0;
    picked_job_end = 1'b0;
    picked_has_scale = 1'b0;
    picked_job = 1'b0;
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (pick[slot]) begin
        picked_elders = picked_elders | (older[slot] & slot_valid);
        picked_banks = picked_banks | slot_banks[slot];
        picked_job_end = picked_job_end | slot_job_end[slot];
        picked_has_scale = picked_has_scale | slot_has_scale[slot];
        picked_job = picked_job | slot_job[slot];
      end
    end
  end

  // Slots
  assert_level :
  assert property (@(posedge clk) disable iff (!rst_n) level == LEVEL_W'($countones(slot_valid)));
  assert_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> $onehot(
      fill
  ) && ((fill & slot_valid) == '0));
  assert_age_total :
  assert property (@(posedge clk) disable iff (!rst_n) age_total);

  // Picks
  assert_pick_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      pick
  ) && ((pick & ~slot_valid) == '0));
  // The order rules are a cycle old, so a slot that has just become the oldest may wait a cycle
  assert_pick_oldest :
  assert property (@(posedge clk) disable iff (checks_off) (oldest != '0) && (oldest == $past(
      oldest
  )) && ((oldest_banks & other_banks) == '0) &&
      ((oldest_job != read_job) || ((oldest_banks & read_banks) == '0)) |-> (pick == oldest));
  assert_pick_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pick != '0) |-> ((picked_banks & other_banks) == '0) &&
      ((picked_job != read_job) || ((picked_banks & read_banks) == '0)));
  assert_end_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pick != '0) && picked_job_end |-> (picked_elders == '0));
  assert_end_barrier :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pick != '0) |-> ((picked_elders & slot_job_end) == '0));
  assert_scale_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pick != '0) && picked_has_scale |-> ((picked_elders & slot_has_scale) == '0));
  // The queue's valid comes from the eligible slots, not from the pick
  assert_pick_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid == (pick != '0));
  assert_pick_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pick_fire |-> pick_ready && (pick != '0));

  // Stage. The other queue keeps off the banks it reports, which must be those of the staged
  // block. A pick enters only a stage that is empty or moves on, and a staged block waits
  // unchanged for the request register.
  if (LEAD) begin : g_stage
    // Picks not yet taken by the request register, counted from the handshakes alone
    logic [1:0] staged_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        staged_q <= '0;
      end else begin
        staged_q <= staged_q + 2'(pick_fire) - 2'(offer_valid && offer_ready);
      end
    end

    assert_stage_banks :
    assert property (@(posedge clk) disable iff (!rst_n) stage_banks == offer_banks);
    assert_stage_room :
    assert property (@(posedge clk) disable iff (!rst_n) staged_q == 2'(offer_valid));
    assert_stage_hold :
    assert property (@(posedge clk) disable iff (checks_off)
        offer_valid && !offer_ready |=> offer_valid && $stable(
        offer_block
    ) && $stable(
        offer_scale_waddr
    ));
  end else begin : g_direct
    assert_no_stage :
    assert property (@(posedge clk) disable iff (!rst_n) stage_banks == '0);
  end

  // Scale queue
  assert_scale_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid && push_has_scale |-> scale_push_ready);
  assert_scale_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_fire && picked_has_scale |-> scale_valid);
  // The scale word at the head leaves a cycle after its block is picked, so the next block
  // with a scale word must not be picked in that cycle
  assert_scale_apart :
  assert property (@(posedge clk) disable iff (!rst_n) pick_fire && picked_has_scale |-> !scale_pop);
  // The stage keeps its own flag for the scale word, which must match the staged block
  assert_offer_scale :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer_valid |-> (offer_scale_en == offer_block.has_scale));
  assert_scale_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(scale_level) == ($countones(
      slot_has_scale
  ) + 32'(scale_pop)));

  // Port
  assert_scale_beside :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_valid |-> (wr_spm_req_scale_en == request_has_scale));
  assert_scale_hold :
  assert property (@(posedge clk) disable iff (checks_off)
      request_valid && !spm_wr_req_ready |=> request_valid &&
      $stable(
      wr_spm_req_scale_en
  ) && $stable(
      wr_spm_req_scale_addr
  ) && $stable(
      wr_spm_req_scale_wdata
  ) && $stable(
      request_job_end
  ));

  // Pushes and grant pulses. Pulse k answers push k, so the job's end is reported on the pulse
  // whose number is that of the push of its last block.
  localparam int unsigned ENDS = 4;

  logic push;
  logic [7:0] pushes_q;
  logic [7:0] pulses_q;
  logic [ENDS-1:0][7:0] end_number_q;
  logic [1:0] end_head_q;
  logic [1:0] end_tail_q;
  logic [2:0] ends_q;
  logic [7:0] ungranted;
  logic end_due;

  assign push = request_valid && spm_wr_req_ready;
  assign ungranted = pushes_q - pulses_q;
  assign end_due = spm_wr_grant && (ends_q != '0) && (end_number_q[end_head_q] == pulses_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushes_q <= '0;
      pulses_q <= '0;
      end_head_q <= '0;
      end_tail_q <= '0;
      ends_q <= '0;
    end else begin
      pushes_q <= pushes_q + 8'(push);
      pulses_q <= pulses_q + 8'(spm_wr_grant);
      if (push && request_job_end) begin
        end_tail_q <= end_tail_q + 1'b1;
      end
      if (end_due) begin
        end_head_q <= end_head_q + 1'b1;
      end
      ends_q <= ends_q + 3'(push && request_job_end) - 3'(end_due);
    end
  end

  always_ff @(posedge clk) begin
    if (push && request_job_end) begin
      end_number_q[end_tail_q] <= pushes_q;
    end
  end

  assert_push_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) request_push == push);
  assert_load_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer_valid && offer_ready |-> !request_valid || spm_wr_req_ready);
  assert_grant_has_push :
  assert property (@(posedge clk) disable iff (!rst_n) spm_wr_grant |-> (ungranted != '0));
  assert_ungranted_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ungranted <= 8'd3);
  assert_end_on_last_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) job_end == end_due);

endmodule
