// Descriptor prefetch for the four rings.
// Each ring keeps up to two descriptors ahead of its head, in slots picked by bit 0 of the
// descriptor count, so the dispatcher always finds the head in slot head[0]. We grant read
// requests round-robin across rings, one per cycle, and decode each response (or its AXI error)
// as it is written into the slot, so dispatch only reads flops.
module czn_cmd_fetch
  import czn_pkg::*;
  import czn_cmd_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    cmd_live,
    input  logic                                    pwr_cmd_stop,
    input  logic        [RINGS-1:0][AXI_ADDR_W-1:0] regs_ring_base,
    input  ring_size_t  [RINGS-1:0]                 regs_ring_size,
    input  ring_ptr_t   [RINGS-1:0]                 regs_ring_tail,
    input  logic        [RINGS-1:0]                 regs_ring_tail_hold,
    input  logic        [RINGS-1:0]                 regs_ring_aborting,
    input  ring_ptr_t   [RINGS-1:0]                 dispatch_ring_head,
    input  logic        [RINGS-1:0]                 regs_ring_flush,
    input  logic                                    dispatch_fetch_take_valid,
    input  ring_idx_t                               dispatch_fetch_take_ring,
    output logic                                    cmd_dma_rd_req_valid,
    input  logic                                    cmd_dma_rd_req_ready,
    output cmd_rd_req_t                             cmd_dma_rd_req,
    input  logic                                    dma_cmd_rd_rsp_valid,
    output logic                                    dma_cmd_rd_rsp_ready,
    input  cmd_rd_rsp_t                             dma_cmd_rd_rsp,
    output logic        [RINGS-1:0]                 fetch_dispatch_valid,
    output logic        [RINGS-1:0]                 fetch_dispatch_read_ok,
    output logic        [RINGS-1:0]                 fetch_ring_caught_up,
    output logic        [RINGS-1:0]                 fetch_ring_idle,
    output ring_ptr_t   [RINGS-1:0]                 fetch_ring_count,
    output desc_t       [RINGS-1:0]                 fetch_dispatch_desc,
    output desc_info_t  [RINGS-1:0]                 fetch_dispatch_info,
    output sem_op_t     [RINGS-1:0]                 fetch_ring_wait0,
    output sem_op_t     [RINGS-1:0]                 fetch_ring_wait1,
    output sem_select_t [RINGS-1:0]                 fetch_ring_wait0_select,
    output sem_select_t [RINGS-1:0]                 fetch_ring_wait1_select,
    output logic                                    fetch_cmd_idle
);

  localparam int unsigned AHEAD_W = $clog2(SLOTS + 1);
  // Descriptor address, with the slot offset in bits OFFSET_TOP-1 to DESC_LSB
  localparam int unsigned DESC_LSB = 6;
  localparam int unsigned OFFSET_TOP = DESC_LSB + RING_PTR_W;

  ring_ptr_t [RINGS-1:0] fetch_count_q;
  logic [RINGS-1:0][AHEAD_W-1:0] ahead_q;
  logic [RINGS-1:0][AHEAD_W-1:0] pending_q;
  logic [RINGS-1:0][AXI_ADDR_W-1:OFFSET_TOP] base_upper;
  logic [RINGS-1:0][AXI_ADDR_W-1:OFFSET_TOP] base_upper_next;
  logic [RINGS-1:0][RING_PTR_W:0] offset_sum;
  logic [RINGS-1:0][AXI_ADDR_W-1:0] ring_addr;
  logic [RINGS-1:0] pick_onehot;
  logic [RINGS-1:0] take;
  logic [RINGS-1:0] load;
  logic [RINGS-1:0] answer;
  logic [RINGS-1:0] want;
  logic [RINGS-1:0] head_slot_q;
  logic [RINGS-1:0] head_slot_d;
  logic [RINGS-1:0] head_valid_q;
  logic [RINGS-1:0] head_read_ok_q;
  desc_info_t [RINGS-1:0] head_info_q;
  sem_op_t [RINGS-1:0] head_wait0_q;
  sem_op_t [RINGS-1:0] head_wait1_q;
  sem_select_t [RINGS-1:0] head_wait0_select_q;
  sem_select_t [RINGS-1:0] head_wait1_select_q;
  desc_info_t response_info;
  sem_op_t response_wait0;
  sem_op_t response_wait1;
  logic [RINGS-1:0][SLOTS-1:0] slot_fill;
  logic [RINGS-1:0][SLOTS-1:0] slot_clk;
  logic [RINGS-1:0][SLOTS-1:0] slot_valid_d;
  logic [RINGS-1:0][SLOTS-1:0] slot_read_ok_d;
  desc_info_t [RINGS-1:0][SLOTS-1:0] slot_info_d;
  sem_op_t [RINGS-1:0][SLOTS-1:0] slot_wait0_q;
  sem_op_t [RINGS-1:0][SLOTS-1:0] slot_wait1_q;
  sem_op_t [RINGS-1:0][SLOTS-1:0] slot_wait0_d;
  sem_op_t [RINGS-1:0][SLOTS-1:0] slot_wait1_d;
  logic [RINGS-1:0] caught_up;
  ring_idx_t last_ring_q;
  ring_idx_t pick;
  logic load_request;
  logic request_valid_q;
  cmd_rd_req_t request_q;
  logic [AXI_ADDR_W-1:0] request_addr;
  logic request_fire;
  logic response_fire;

  logic [RINGS-1:0][SLOTS-1:0] slot_valid_q;
  logic [RINGS-1:0][SLOTS-1:0] slot_read_ok_q;
  desc_t [RINGS-1:0][SLOTS-1:0] slot_desc;
  desc_info_t [RINGS-1:0][SLOTS-1:0] slot_info_q;

  function automatic desc_info_t decode(logic [3:0] opcode, desc_sync_t sync, axi_resp_e resp);
    desc_info_t info;
    logic invalid;
    info.kind = KIND_ENGINE;
    info.engine = ENGINE_LOAD;
    info.status = STATUS_OK;
    invalid = 1'b0;
    case (opcode)
      OP_LOAD:   info.engine = ENGINE_LOAD;
      OP_STORE:  info.engine = ENGINE_STORE;
      OP_GEMM:   info.engine = ENGINE_GEMM;
      OP_QUANT:  info.engine = ENGINE_QUANT;
      OP_VECTOR: info.engine = ENGINE_VECTOR;
      OP_SYNC:   info.kind = KIND_SYNC;
      OP_FENCE:  info.kind = KIND_FENCE;
      default:   invalid = 1'b1;
    endcase
    if (sync.wait0.enable && sync.wait1.enable && (sync.wait0.sem == sync.wait1.sem)) begin
      invalid = 1'b1;
    end
    if (sync.signal0.enable && sync.signal1.enable && (sync.signal0.sem == sync.signal1.sem)) begin
      invalid = 1'b1;
    end
    if (invalid) begin
      info.kind   = KIND_FAIL;
      info.status = STATUS_INVALID;
    end
    if (resp == AXI_RESP_SLVERR) begin
      info.kind   = KIND_FAIL;
      info.status = STATUS_FETCH_SLVERR;
    end else if (resp == AXI_RESP_DECERR) begin
      info.kind   = KIND_FAIL;
      info.status = STATUS_FETCH_DECERR;
    end
    return info;
  endfunction

  // Ring eligibility
  // A ring makes no request while a write of its tail is being judged, because the write is
  // checked against the fetch count and must not race a request that moves it.
  // The counts ahead of the head are kept in flops so that the pick does not wait for a 16-bit
  // subtract from the head. The unit's live flag and the power stop gate the load of the
  // request register and the picked ring's counts, but not the pick itself, so the address
  // select does not wait for their fan-out.
  // Each ring's whole next address is formed before the pick, and the pick selects it with a
  // one-hot AND-OR, so that synthesis finds no select in front of an add to share: the slot
  // offset is added to the low base bits, and its carry picks the upper base bits or their
  // increment, so no 40-bit carry chain is formed either.
  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      caught_up[r] = (ahead_q[r] == '0);
      want[r] = !regs_ring_aborting[r] && !regs_ring_tail_hold[r] &&
          (ahead_q[r] < AHEAD_W'(SLOTS)) && (fetch_count_q[r] != regs_ring_tail[r]);
      base_upper[r] = regs_ring_base[r][AXI_ADDR_W-1:OFFSET_TOP];
      base_upper_next[r] = base_upper[r] + 1'b1;
      offset_sum[r] = {1'b0, regs_ring_base[r][OFFSET_TOP-1:DESC_LSB]} +
          {1'b0, fetch_count_q[r] & ring_mask(regs_ring_size[r])};
      ring_addr[r] = {
        offset_sum[r][RING_PTR_W] ? base_upper_next[r] : base_upper[r],
        offset_sum[r][RING_PTR_W-1:0],
        regs_ring_base[r][DESC_LSB-1:0]
      };
    end
  end

  // Round-robin pick, nearest ring after the last one served
  always_comb begin
    pick = last_ring_q;
    for (int step = RINGS; step >= 1; step--) begin
      ring_idx_t candidate;
      candidate = last_ring_q + RING_W'(step);
      if (want[candidate]) begin
        pick = candidate;
      end
    end
  end

  // Request register
  always_comb begin
    request_addr = '0;
    for (int r = 0; r < RINGS; r++) begin
      pick_onehot[r] = (pick == RING_W'(r));
      request_addr |= ring_addr[r] & {AXI_ADDR_W{pick_onehot[r]}};
    end
  end

  assign load_request = cmd_live && !pwr_cmd_stop && (|want) &&
      (!request_valid_q || cmd_dma_rd_req_ready);
  assign request_fire = request_valid_q && cmd_dma_rd_req_ready;
  assign response_fire = dma_cmd_rd_rsp_valid && dma_cmd_rd_rsp_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
      request_q <= '0;
      last_ring_q <= '0;
    end else begin
      if (load_request || request_fire) begin
        request_valid_q <= load_request;
      end
      if (load_request) begin
        request_q.ring <= pick;
        request_q.slot <= fetch_count_q[pick][0];
        request_q.addr <= request_addr;
        last_ring_q <= pick;
      end
    end
  end

  assign fetch_ring_count = fetch_count_q;
  assign cmd_dma_rd_req_valid = request_valid_q;
  assign cmd_dma_rd_req = request_q;
  assign dma_cmd_rd_rsp_ready = cmd_live;

  // Per-ring counts
  // An abort may take a descriptor that was never requested, and the count then moves with it.
  // A change of base or size, allowed only with nothing pending, drops what was prefetched.
  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      take[r]   = dispatch_fetch_take_valid && (dispatch_fetch_take_ring == RING_W'(r));
      load[r]   = load_request && (pick == RING_W'(r));
      answer[r] = response_fire && (dma_cmd_rd_rsp.ring == RING_W'(r));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_count_q <= '0;
      ahead_q <= '0;
      pending_q <= '0;
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        if (regs_ring_flush[r]) begin
          fetch_count_q[r] <= dispatch_ring_head[r];
          ahead_q[r] <= '0;
        end else begin
          if (load[r] || (take[r] && caught_up[r])) begin
            fetch_count_q[r] <= fetch_count_q[r] + 1'b1;
          end
          if (load[r] != (take[r] && !caught_up[r])) begin
            ahead_q[r] <= load[r] ? ahead_q[r] + 1'b1 : ahead_q[r] - 1'b1;
          end
        end
        if (load[r] != answer[r]) begin
          pending_q[r] <= load[r] ? pending_q[r] + 1'b1 : pending_q[r] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      fetch_ring_idle[r] = (pending_q[r] == '0);
    end
  end

  assign fetch_cmd_idle = (pending_q == '0);

  // Slots
  always_comb begin
    response_info =
        decode(dma_cmd_rd_rsp.desc.ctrl.opcode, dma_cmd_rd_rsp.desc.sync, dma_cmd_rd_rsp.resp);
    response_wait0 = sem_op(dma_cmd_rd_rsp.desc.sync.wait0);
    response_wait1 = sem_op(dma_cmd_rd_rsp.desc.sync.wait1);
    for (int r = 0; r < RINGS; r++) begin
      for (int s = 0; s < SLOTS; s++) begin
        slot_fill[r][s] = answer[r] && (dma_cmd_rd_rsp.slot == 1'(s));
        slot_valid_d[r][s] = slot_fill[r][s] || (slot_valid_q[r][s] && !regs_ring_flush[r] &&
                                                 !(take[r] && (head_slot_q[r] == 1'(s))));
        slot_read_ok_d[r][s] = slot_fill[r][s] ? !dma_cmd_rd_rsp.resp[1] : slot_read_ok_q[r][s];
        slot_info_d[r][s] = slot_fill[r][s] ? response_info : slot_info_q[r][s];
        slot_wait0_d[r][s] = slot_fill[r][s] ? response_wait0 : slot_wait0_q[r][s];
        slot_wait1_d[r][s] = slot_fill[r][s] ? response_wait1 : slot_wait1_q[r][s];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      slot_read_ok_q <= '0;
      slot_info_q <= '0;
      slot_wait0_q <= '0;
      slot_wait1_q <= '0;
    end else begin
      slot_valid_q <= slot_valid_d;
      slot_read_ok_q <= slot_read_ok_d;
      slot_info_q <= slot_info_d;
      slot_wait0_q <= slot_wait0_d;
      slot_wait1_q <= slot_wait1_d;
    end
  end

  // Each slot's descriptor is clocked only when a response fills it, so its 512 flops draw no
  // clock power while the rings are quiet. The fill also stays the flops' own enable.
  for (genvar r = 0; r < RINGS; r++) begin : g_ring
    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      czn_clock_gate u_slot_clock_gate (
          .clk        (clk),
          .enable     (slot_fill[r][s]),
          .test_enable(1'b0),
          .gated_clk  (slot_clk[r][s])
      );

      desc_t desc_q;

      always_ff @(posedge slot_clk[r][s]) begin
        if (slot_fill[r][s]) begin
          desc_q <= dma_cmd_rd_rsp.desc;
        end
      end

      assign slot_desc[r][s] = desc_q;
    end
  end

  // Head of each ring
  // What the dispatch decision needs of the head is copied into its own flops, one cycle
  // ahead from the slots' next state, so that no slot mux sits in front of the decision.
  // The descriptor flops have no reset and keep an older descriptor once their slot empties,
  // so a completion may take fields from them only while the head's read OK flag is set.
  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      if (regs_ring_flush[r]) begin
        head_slot_d[r] = dispatch_ring_head[r][0];
      end else begin
        head_slot_d[r] = head_slot_q[r] ^ take[r];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_slot_q <= '0;
      head_valid_q <= '0;
      head_read_ok_q <= '0;
      head_info_q <= '0;
      head_wait0_q <= '0;
      head_wait1_q <= '0;
      head_wait0_select_q <= '0;
      head_wait1_select_q <= '0;
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        head_slot_q[r] <= head_slot_d[r];
        head_valid_q[r] <= slot_valid_d[r][head_slot_d[r]];
        head_read_ok_q[r] <= slot_valid_d[r][head_slot_d[r]] && slot_read_ok_d[r][head_slot_d[r]];
        head_info_q[r] <= slot_info_d[r][head_slot_d[r]];
        head_wait0_q[r] <= slot_wait0_d[r][head_slot_d[r]];
        head_wait1_q[r] <= slot_wait1_d[r][head_slot_d[r]];
        head_wait0_select_q[r] <= sem_select(
            slot_wait0_d[r][head_slot_d[r]].enable, slot_wait0_d[r][head_slot_d[r]].sem
        );
        head_wait1_select_q[r] <= sem_select(
            slot_wait1_d[r][head_slot_d[r]].enable, slot_wait1_d[r][head_slot_d[r]].sem
        );
      end
    end
  end

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      fetch_dispatch_desc[r] = slot_desc[r][dispatch_ring_head[r][0]];
    end
  end

  assign fetch_dispatch_valid = head_valid_q;
  assign fetch_dispatch_read_ok = head_read_ok_q;
  assign fetch_dispatch_info = head_info_q;
  assign fetch_ring_wait0 = head_wait0_q;
  assign fetch_ring_wait1 = head_wait1_q;
  assign fetch_ring_wait0_select = head_wait0_select_q;
  assign fetch_ring_wait1_select = head_wait1_select_q;

  assign fetch_ring_caught_up = caught_up;

endmodule
