// Write queue in front of one quantizer write port. Blocks wait in slots, and
// each cycle we pick the oldest block whose banks the quantizer's own reader
// (and, for the column queue, the row queue's staged block) will not use when
// the pick reaches the port, so a block on a busy bank waits while younger ones
// go. The pick loads the request register that drives the port. Scale words
// wait in order beside the slots and leave with the block that carries them, so
// blocks with a scale leave in age order, and a job's last block leaves only
// after every older block, ahead of any younger. The row queue picks a cycle
// ahead into a stage register, so the column queue steers around a registered
// block rather than a pick.
module czn_qnt_wqueue
  import czn_pkg::*;
  import czn_qnt_pkg::*;
#(
    parameter czn_pkg::czn_build_e BUILD = czn_pkg::CZN_BUILD_SMALL,
    parameter int unsigned DEPTH = 16,
    // Pick a cycle ahead of the port through a stage register
    parameter bit LEAD = 1'b0,
    // Keep off the banks of the other queue's staged block
    parameter bit OTHER = 1'b0,
    localparam int unsigned BANKS = czn_qnt_pkg::bank_count(BUILD),
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // Blocks from the output pipeline, never refused
    input  logic                           push_valid,
    input  qnt_block_t                     push_block,
    input  qnt_scale_t                     push_scale,
    output logic       [      LEVEL_W-1:0] level,
    output logic       [SCALE_LEVEL_W-1:0] scale_level,
    // Banks to keep off: the reader's for blocks of its own job, the other queue's stage for all
    input  logic       [        BANKS-1:0] read_banks,
    input  logic                           read_job,
    output logic       [        BANKS-1:0] stage_banks,
    input  logic       [        BANKS-1:0] other_banks,
    // Write port
    output logic                           wr_spm_req_valid,
    input  logic                           spm_wr_req_ready,
    input  logic                           spm_wr_grant,
    output spm_cmd_t                       wr_spm_req,
    output logic       [              0:0] wr_spm_req_word_en,
    output spm_word_t  [              0:0] wr_spm_req_wdata,
    output spm_mask_t  [              0:0] wr_spm_req_wmask,
    output logic                           wr_spm_req_scale_en,
    output spm_waddr_t                     wr_spm_req_scale_addr,
    output spm_word_t                      wr_spm_req_scale_wdata,
    // Grant pulse of the last block of a job
    output logic                           job_end
);

  localparam int unsigned ELEM_BANKS = build_elem_banks(BUILD);
  localparam int unsigned BANK_SEL_W = $clog2(ELEM_BANKS);
  localparam int unsigned SCALE_SEL_W = $clog2(SCALE_BANKS);

  typedef struct packed {
    qnt_block_t block;
    qnt_scale_t scale;
  } request_t;

  // Slots
  logic [DEPTH-1:0] slot_valid_q;
  qnt_block_t [DEPTH-1:0] slot_q;
  logic [DEPTH-1:0][BANKS-1:0] slot_banks_q;
  // Bit j of older_q[i] is set when slot j was filled before slot i
  logic [DEPTH-1:0][DEPTH-1:0] older_q;
  logic [LEVEL_W-1:0] level_q;

  logic [DEPTH-1:0] free;
  logic [DEPTH-1:0] fill;
  logic [BANKS-1:0] push_banks;
  logic [DEPTH-1:0] end_slots;
  logic [DEPTH-1:0] scale_slots;
  logic [DEPTH-1:0] clash;
  logic [DEPTH-1:0] order_ok;
  logic [DEPTH-1:0] order_ok_q;
  logic push_order_ok;
  logic [DEPTH-1:0] eligible;
  logic [DEPTH-1:0] pick;
  logic [DEPTH-1:0] taken;
  logic pick_valid;
  logic pick_ready;
  logic pick_fire;
  qnt_block_t pick_block;
  logic offer_valid;
  logic offer_ready;
  logic offer_scale_en;
  request_t offer_data;

  logic scale_valid;
  logic scale_pop_q;
  logic pick_scale;
  qnt_scale_t scale_head;
  // The scale queue never refuses a push, which the bound checker confirms
  /* verilator lint_off UNUSEDSIGNAL */
  logic scale_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  logic request_valid_q;
  request_t request_q;
  logic request_push;

  // Banks of an incoming block: its element word and, with a scale, its scale word
  always_comb begin
    for (int bank = 0; bank < ELEM_BANKS; bank++) begin
      push_banks[bank] = (push_block.waddr[BANK_SEL_W-1:0] == BANK_SEL_W'(bank));
    end
    for (int bank = 0; bank < SCALE_BANKS; bank++) begin
      push_banks[ELEM_BANKS+bank] = push_block.has_scale &&
          (push_scale.waddr[SCALE_SEL_W-1:0] == SCALE_SEL_W'(bank));
    end
  end

  // Lowest free slot
  always_comb begin
    free = ~slot_valid_q & (slot_valid_q + 1'b1);
    fill = push_valid ? free : '0;
  end

  // Slots that meet the other queue's staged block
  if (OTHER) begin : g_other
    always_comb begin
      for (int slot = 0; slot < DEPTH; slot++) begin
        clash[slot] = (slot_banks_q[slot] & other_banks) != '0;
      end
    end
  end else begin : g_alone
    // Only the column queue looks at the other queue
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_other;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_other = |other_banks;
    assign clash = '0;
  end

  // Order rules, worked out a cycle ahead. A slot's elders only leave, so a rule met in the
  // last cycle is met now, and a slot waits at most one cycle longer than it must.
  always_comb begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      end_slots[slot]   = slot_valid_q[slot] && slot_q[slot].job_end;
      scale_slots[slot] = slot_valid_q[slot] && slot_q[slot].has_scale;
    end
    for (int slot = 0; slot < DEPTH; slot++) begin
      logic [DEPTH-1:0] elders;
      elders = older_q[slot] & slot_valid_q;
      order_ok[slot] = ((elders & end_slots) == '0) &&
          (!slot_q[slot].job_end || (elders == '0)) &&
          (!slot_q[slot].has_scale || ((elders & scale_slots) == '0));
    end
    push_order_ok = (end_slots == '0) && (!push_block.job_end || (slot_valid_q == '0)) &&
        (!push_block.has_scale || (scale_slots == '0));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_ok_q <= '0;
    end else begin
      for (int slot = 0; slot < DEPTH; slot++) begin
        order_ok_q[slot] <= fill[slot] ? push_order_ok : order_ok[slot];
      end
    end
  end

  // Oldest eligible slot
  always_comb begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      logic read_free;
      read_free = (slot_q[slot].job != read_job) || ((slot_banks_q[slot] & read_banks) == '0);
      eligible[slot] = slot_valid_q[slot] && order_ok_q[slot] && !clash[slot] && read_free;
    end
    for (int slot = 0; slot < DEPTH; slot++) begin
      pick[slot] = eligible[slot] && ((older_q[slot] & eligible) == '0);
    end
  end

  always_comb begin
    pick_block = '0;
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (pick[slot]) begin
        pick_block = qnt_block_t'(pick_block | slot_q[slot]);
      end
    end
  end

  // The age order is total, so some slot is picked whenever one is eligible
  assign pick_valid = |eligible;
  assign pick_fire = pick_valid && pick_ready;
  assign taken = pick_fire ? pick : '0;

  // Slot state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      older_q <= '0;
      level_q <= '0;
    end else begin
      slot_valid_q <= (slot_valid_q & ~taken) | fill;
      if (push_valid != pick_fire) begin
        level_q <= push_valid ? level_q + 1'b1 : level_q - 1'b1;
      end
      for (int slot = 0; slot < DEPTH; slot++) begin
        // A slot taken in this cycle stays marked older until it is filled again
        if (fill[slot]) begin
          older_q[slot] <= slot_valid_q;
        end else if (push_valid) begin
          older_q[slot] <= older_q[slot] & ~free;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (fill[slot]) begin
        slot_q[slot] <= push_block;
        slot_banks_q[slot] <= push_banks;
      end
    end
  end

  assign level = level_q;

  // Scale words in order. A scale word leaves the queue a cycle after its block is picked, to
  // keep the pick out of the queue's pointers. The order rules are a cycle old, so the next
  // block with a scale word is picked two cycles later at the earliest and finds its own word.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_pop_q <= 1'b0;
    end else begin
      scale_pop_q <= pick_fire && ((pick & scale_slots) != '0);
    end
  end

  czn_fifo #(
      .WIDTH($bits(qnt_scale_t)),
      .DEPTH(SCALE_QUEUE_DEPTH)
  ) u_scales (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid && push_block.has_scale),
      .push_ready(scale_push_ready),
      .push_data (push_scale),
      .pop_valid (scale_valid),
      .pop_ready (scale_pop_q),
      .pop_data  (scale_head),
      .level     (scale_level)
  );

  // The scale side is zero without a scale word, so the port shows no stale word
  assign pick_scale = pick_block.has_scale && scale_valid;

  // Stage in front of the request register. Its data loads whenever it can move, so the load
  // enable does not wait for the pick, and a stage without a pick holds a zero block.
  // The stage takes the head scale word as it is and zeroes it on the way out, so the pick's
  // scale select does not drive every scale bit of the stage in the pick's own cycle.
  if (LEAD) begin : g_stage
    logic stage_valid_q;
    request_t stage_q;
    logic stage_scale_en_q;
    logic [BANKS-1:0] stage_banks_q;
    logic [BANKS-1:0] pick_banks;
    logic stage_ready;

    always_comb begin
      pick_banks = '0;
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (pick[slot]) begin
          pick_banks = pick_banks | slot_banks_q[slot];
        end
      end
    end

    assign stage_ready = !stage_valid_q || offer_ready;
    assign pick_ready  = stage_ready;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_valid_q <= 1'b0;
        stage_banks_q <= '0;
      end else if (stage_ready) begin
        stage_valid_q <= pick_valid;
        stage_banks_q <= pick_banks;
      end
    end

    always_ff @(posedge clk) begin
      if (stage_ready) begin
        stage_q.block <= pick_block;
        stage_q.scale <= scale_head;
        stage_scale_en_q <= pick_scale;
      end
    end

    assign offer_valid = stage_valid_q;
    assign offer_scale_en = stage_scale_en_q;
    assign offer_data.block = stage_q.block;
    assign offer_data.scale = stage_scale_en_q ? stage_q.scale : '0;
    assign stage_banks = stage_banks_q;
  end else begin : g_direct
    assign pick_ready = offer_ready;
    assign offer_valid = pick_valid;
    assign offer_scale_en = pick_scale;
    assign offer_data.block = pick_block;
    assign offer_data.scale = pick_scale ? scale_head : '0;
    assign stage_banks = '0;
  end

  // Request register. It drives the port, and ready only reloads it.
  assign offer_ready  = !request_valid_q || spm_wr_req_ready;
  assign request_push = request_valid_q && spm_wr_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
    end else if (offer_ready) begin
      request_valid_q <= offer_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (offer_ready && offer_valid) begin
      request_q <= offer_data;
    end
  end

  // The store bit is set here rather than carried from the address walk. A walk that runs past
  // the end of a store carries into bit 20, and the scratchpad refuses an element word with that
  // bit set on this port, while the addresses must alias within their own store.
  assign wr_spm_req_valid = request_valid_q;
  assign wr_spm_req.write = 1'b1;
  assign wr_spm_req.addr = {1'b0, request_q.block.waddr[SPM_WADDR_W-2:0]};
  assign wr_spm_req_word_en = 1'b1;
  assign wr_spm_req_wdata[0] = request_q.block.data;
  assign wr_spm_req_wmask[0] = request_q.block.mask;
  assign wr_spm_req_scale_en = request_q.block.has_scale;
  assign wr_spm_req_scale_addr = {1'b1, request_q.scale.waddr[SPM_WADDR_W-2:0]};
  assign wr_spm_req_scale_wdata = request_q.scale.data;

  // Pushed blocks waiting for their grant pulse, oldest at bit 0, each marked when it ends a
  // job. The request queue holds two and the pulse comes a cycle after the grant, so no more
  // than three wait.
  localparam int unsigned PENDING = 4;
  localparam int unsigned PENDING_W = $clog2(PENDING + 1);

  logic [  PENDING-1:0] pending_end_q;
  logic [PENDING_W-1:0] pending_q;
  logic [  PENDING-1:0] pending_end_next;
  logic [PENDING_W-1:0] pending_after_grant;

  always_comb begin
    pending_end_next = spm_wr_grant ? (pending_end_q >> 1) : pending_end_q;
    pending_after_grant = pending_q - PENDING_W'(spm_wr_grant);
    if (request_push) begin
      pending_end_next[pending_after_grant[$clog2(PENDING)-1:0]] = request_q.block.job_end;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_end_q <= '0;
      pending_q <= '0;
    end else if (request_push || spm_wr_grant) begin
      pending_end_q <= pending_end_next;
      pending_q <= pending_after_grant + PENDING_W'(request_push);
    end
  end

  assign job_end = spm_wr_grant && pending_end_q[0];

endmodule
