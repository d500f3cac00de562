// AXI4-Lite register file and the per-ring control state (halt, abort, errors).
// AW and W are captured independently, and a write is performed once both are held and the B
// slot is free. Reads take one cycle. Closing the port for the power controller only stops new
// addresses, so a transfer that has its address or its data accepted still completes.
// A semaphore write is staged for a cycle and judged by the semaphore unit in the next one,
// which also loads its response.
module czn_cmd_regs
  import czn_pkg::*;
  import czn_cmd_pkg::*;
#(
    parameter czn_build_e BUILD = CZN_BUILD_SMALL
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            cmd_live,
    input  logic       [  AXIL_ADDR_W-1:0]                  s_axil_awaddr,
    /* verilator lint_off UNUSEDSIGNAL */
    // Protection bits are accepted and ignored
    input  logic       [              2:0]                  s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                            s_axil_awvalid,
    output logic                                            s_axil_awready,
    input  logic       [  AXIL_DATA_W-1:0]                  s_axil_wdata,
    input  logic       [AXIL_DATA_W/8-1:0]                  s_axil_wstrb,
    input  logic                                            s_axil_wvalid,
    output logic                                            s_axil_wready,
    output logic       [              1:0]                  s_axil_bresp,
    output logic                                            s_axil_bvalid,
    input  logic                                            s_axil_bready,
    input  logic       [  AXIL_ADDR_W-1:0]                  s_axil_araddr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [              2:0]                  s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                            s_axil_arvalid,
    output logic                                            s_axil_arready,
    output logic       [  AXIL_DATA_W-1:0]                  s_axil_rdata,
    output logic       [              1:0]                  s_axil_rresp,
    output logic                                            s_axil_rvalid,
    input  logic                                            s_axil_rready,
    input  logic                                            pwr_cmd_stop,
    input  logic                                            pwr_cmd_axil_close,
    output logic                                            cmd_pwr_axil_busy,
    input  logic       [             15:0]                  pwr_cmd_status,
    input  logic       [      ENGINES-1:0]                  engine_cmd_busy,
    input  logic                                            cmd_idle,
    output logic       [        RINGS-1:0][ AXI_ADDR_W-1:0] regs_ring_base,
    output ring_size_t [        RINGS-1:0]                  regs_ring_size,
    output ring_ptr_t  [        RINGS-1:0]                  regs_ring_tail,
    output logic       [        RINGS-1:0][ AXI_ADDR_W-1:0] regs_ring_cq_base,
    output ring_ptr_t  [        RINGS-1:0]                  regs_ring_cq_head,
    output logic       [        RINGS-1:0]                  regs_ring_halted,
    output logic       [        RINGS-1:0]                  regs_ring_aborting,
    output ring_ptr_t  [        RINGS-1:0]                  regs_ring_abort_end,
    input  ring_ptr_t  [        RINGS-1:0]                  dispatch_ring_head,
    input  ring_ptr_t  [        RINGS-1:0]                  cpl_ring_cq_tail,
    input  logic       [        RINGS-1:0]                  fetch_ring_idle,
    input  ring_ptr_t  [        RINGS-1:0]                  fetch_ring_count,
    output logic       [        RINGS-1:0]                  regs_ring_flush,
    output logic       [        RINGS-1:0]                  regs_ring_tail_hold,
    input  logic       [        RINGS-1:0]                  dispatch_regs_fail,
    input  status_e    [        RINGS-1:0]                  dispatch_regs_fail_status,
    input  logic                                            cpl_regs_error_valid,
    input  ring_idx_t                                       cpl_regs_error_ring,
    input  ring_ptr_t                                       cpl_regs_error_index,
    input  status_e                                         cpl_regs_error_status,
    input  logic                                            cpl_regs_cq_error_valid,
    input  ring_idx_t                                       cpl_regs_cq_error_ring,
    input  ring_ptr_t                                       cpl_regs_cq_error_index,
    input  status_e                                         cpl_regs_cq_error_status,
    input  logic                                            cpl_regs_done_valid,
    input  ring_idx_t                                       cpl_regs_done_ring,
    output logic                                            regs_sem_write_valid,
    output logic       [    SEM_IDX_W-1:0]                  regs_sem_write_index,
    output logic       [         SEMS-1:0]                  regs_sem_write_select,
    output logic       [  AXIL_DATA_W-1:0]                  regs_sem_write_delta,
    input  logic                                            sem_regs_answer_ok,
    input  logic       [         SEMS-1:0][      SEM_W-1:0] sem_ring_count,
    output logic                                            regs_perf_clear,
    output logic       [              2:0]                  regs_perf_latch,
    input  logic       [              2:0][AXIL_DATA_W-1:0] perf_regs_low,
    input  logic       [              2:0][AXIL_DATA_W-1:0] perf_regs_high,
    output logic                                            irq_done,
    output logic                                            irq_error
);

  // Register offsets
  localparam logic [AXIL_ADDR_W-1:0] ADDR_ID = 16'h0000;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_VERSION = 16'h0004;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_BUILD = 16'h0008;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_STATUS = 16'h0010;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_IRQ_STATUS = 16'h0020;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_IRQ_ENABLE = 16'h0024;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_PERF_CYCLES_LO = 16'h0030;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_PERF_CYCLES_HI = 16'h0034;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_PERF_BUSY_LO = 16'h0038;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_PERF_BUSY_HI = 16'h003C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_PERF_MACS_LO = 16'h0040;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_PERF_MACS_HI = 16'h0044;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_PERF_CTRL = 16'h0048;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_PWR_STATUS = 16'h0050;
  localparam logic [AXIL_ADDR_W-7:0] SEM_PAGE = 10'h002;
  localparam logic [AXIL_ADDR_W-9:0] RING_PAGE = 8'h01;

  localparam logic [5:0] RING_BASE_LO = 6'h00;
  localparam logic [5:0] RING_BASE_HI = 6'h04;
  localparam logic [5:0] RING_SIZE = 6'h08;
  localparam logic [5:0] RING_HEAD = 6'h0C;
  localparam logic [5:0] RING_TAIL = 6'h10;
  localparam logic [5:0] RING_CQ_BASE_LO = 6'h14;
  localparam logic [5:0] RING_CQ_BASE_HI = 6'h18;
  localparam logic [5:0] RING_CQ_HEAD = 6'h1C;
  localparam logic [5:0] RING_CQ_TAIL = 6'h20;
  localparam logic [5:0] RING_CTRL = 6'h24;
  localparam logic [5:0] RING_STATUS = 6'h28;
  localparam logic [5:0] RING_ERROR = 6'h2C;

  localparam logic [AXIL_DATA_W-1:0] ID_VALUE = 32'h435A_4E31;
  localparam logic [AXIL_DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;
  localparam int unsigned ELEM_KIB = build_elem_banks(
      BUILD
  ) * build_elem_bank_words(
      BUILD
  ) * SPM_WORD_BYTES / 1024;
  // Element store size in units of 16 KiB
  localparam logic [AXIL_DATA_W-1:0] BUILD_VALUE = {
    8'(ELEM_KIB / 16),
    8'(build_axi_data_w(BUILD) / 64),
    8'(build_elem_banks(BUILD)),
    8'(build_grid(BUILD))
  };

  localparam int unsigned BASE_LSB = 6;
  localparam int unsigned CQ_BASE_LSB = 3;

  // AXI4-Lite channel state
  logic aw_held_q;
  logic [AXIL_ADDR_W-1:0] aw_addr_q;
  logic [RINGS-1:0] aw_tail_ring_q;
  logic [RINGS-1:0] aw_ring_q;
  logic aw_sem_q;
  logic [SEMS-1:0] aw_sem_select_q;
  logic w_held_q;
  logic [AXIL_DATA_W-1:0] w_data_q;
  logic [AXIL_DATA_W/8-1:0] w_strb_q;
  logic b_valid_q;
  logic [1:0] b_resp_q;
  logic b_sem_q;
  logic ar_held_q;
  logic [AXIL_ADDR_W-1:0] ar_addr_q;
  logic r_valid_q;
  logic [1:0] r_resp_q;
  logic [AXIL_DATA_W-1:0] r_data_q;
  logic port_open;
  logic aw_fire;
  logic w_fire;
  logic ar_fire;
  logic write_fire;
  logic read_fire;
  logic sem_stage;
  logic response_load;

  // Staged semaphore write
  logic sem_staged_q;
  logic [SEM_IDX_W-1:0] sem_index_q;
  logic [SEMS-1:0] sem_select_q;
  logic [AXIL_DATA_W-1:0] sem_delta_q;

  // Host-written ring state
  logic [RINGS-1:0][AXI_ADDR_W-1:BASE_LSB] base_q;
  ring_size_t [RINGS-1:0] size_q;
  ring_ptr_t [RINGS-1:0] tail_q;
  logic [RINGS-1:0][AXI_ADDR_W-1:CQ_BASE_LSB] cq_base_q;
  ring_ptr_t [RINGS-1:0] cq_head_q;
  logic [2*RINGS-1:0] irq_status_q;
  logic [2*RINGS-1:0] irq_enable_q;

  // Ring control state
  logic [RINGS-1:0] halted_q;
  logic [RINGS-1:0] aborting_q;
  ring_ptr_t [RINGS-1:0] abort_end_q;
  logic [RINGS-1:0][ERR_COUNT_W-1:0] error_count_q;
  logic [RINGS-1:0][ERR_COUNT_W-1:0] count_other;
  logic [RINGS-1:0][ERR_COUNT_W-1:0] count_failed;
  ring_ptr_t [RINGS-1:0] error_index_q;
  status_e [RINGS-1:0] error_status_q;

  // Write decode
  logic [AXIL_DATA_W-1:0] wdata;
  ring_ptr_t new_ptr;
  logic [RINGS-1:0] tail_ok;
  logic [RINGS-1:0] cq_head_ok;
  logic [RINGS-1:0] resume_ok;
  logic [5:0] woffset;
  logic write_ok;
  logic [RINGS-1:0] ring_quiet;
  logic [RINGS-1:0] ring_empty;
  logic write_base_lo;
  logic write_base_hi;
  logic write_size;
  logic write_tail;
  logic write_cq_base_lo;
  logic write_cq_base_hi;
  logic write_cq_head;
  logic write_halt;
  logic write_resume;
  logic write_abort;
  logic write_irq_status;
  logic write_irq_enable;
  logic [RINGS-1:0] error_now;
  logic [RINGS-1:0] mine;
  logic [RINGS-1:0] fail_here;
  logic [RINGS-1:0] cpl_here;
  logic [RINGS-1:0] cq_here;
  logic [RINGS-1:0] done_set;

  // Read decode
  logic [AXIL_DATA_W-1:0] rdata_next;
  logic [1:0] rresp_next;

  // Channels
  assign port_open = cmd_live && !pwr_cmd_stop && !pwr_cmd_axil_close;
  assign s_axil_awready = cmd_live && !pwr_cmd_stop && !aw_held_q && (port_open || w_held_q);
  assign s_axil_wready = cmd_live && !pwr_cmd_stop && !w_held_q && (port_open || aw_held_q);
  assign s_axil_arready = port_open && !ar_held_q;
  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire = s_axil_wvalid && s_axil_wready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign write_fire = aw_held_q && w_held_q && !sem_staged_q && (!b_valid_q || s_axil_bready);
  assign read_fire = ar_held_q && (!r_valid_q || s_axil_rready);
  assign sem_stage = write_fire && (w_strb_q == '1) && aw_sem_q;
  assign response_load = (write_fire && !sem_stage) || sem_staged_q;
  assign cmd_pwr_axil_busy = aw_held_q || w_held_q || sem_staged_q || b_valid_q || ar_held_q ||
      r_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      w_held_q <= 1'b0;
      sem_staged_q <= 1'b0;
      b_valid_q <= 1'b0;
      ar_held_q <= 1'b0;
      r_valid_q <= 1'b0;
      b_resp_q <= '0;
      b_sem_q <= 1'b0;
    end else begin
      if (aw_fire || write_fire) begin
        aw_held_q <= aw_fire;
      end
      if (w_fire || write_fire) begin
        w_held_q <= w_fire;
      end
      if (write_fire || sem_staged_q) begin
        sem_staged_q <= sem_stage;
      end
      if (response_load || (b_valid_q && s_axil_bready)) begin
        b_valid_q <= response_load;
      end
      if (response_load) begin
        b_sem_q  <= sem_staged_q;
        b_resp_q <= write_ok ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
      end
      if (ar_fire || read_fire) begin
        ar_held_q <= ar_fire;
      end
      if (read_fire || (r_valid_q && s_axil_rready)) begin
        r_valid_q <= read_fire;
      end
    end
  end

  // The ring, tail and semaphore decodes are taken with the address, because the fetch
  // arbitration, the ring checks and the semaphore update wait on them.
  always_ff @(posedge clk) begin
    if (aw_fire) begin
      aw_addr_q <= s_axil_awaddr;
      for (int r = 0; r < RINGS; r++) begin
        aw_ring_q[r] <= (s_axil_awaddr[AXIL_ADDR_W-1:8] == RING_PAGE) &&
            (s_axil_awaddr[7:6] == RING_W'(r));
        aw_tail_ring_q[r] <= (s_axil_awaddr[AXIL_ADDR_W-1:8] == RING_PAGE) &&
            (s_axil_awaddr[7:6] == RING_W'(r)) && (s_axil_awaddr[5:0] == RING_TAIL);
      end
      aw_sem_q <= (s_axil_awaddr[AXIL_ADDR_W-1:6] == SEM_PAGE) && (s_axil_awaddr[1:0] == 2'b00);
      for (int s = 0; s < SEMS; s++) begin
        aw_sem_select_q[s] <= (s_axil_awaddr[5:2] == SEM_IDX_W'(s));
      end
    end
    if (w_fire) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
    if (ar_fire) begin
      ar_addr_q <= s_axil_araddr;
    end
    if (sem_stage) begin
      sem_index_q  <= aw_addr_q[5:2];
      sem_select_q <= aw_sem_select_q;
      sem_delta_q  <= w_data_q;
    end
  end

  assign s_axil_bvalid = b_valid_q;
  // The answer of a semaphore write comes from the semaphore unit's answer registers, which
  // were loaded in the cycle of the check and hold until the response is taken.
  assign s_axil_bresp = b_sem_q ? (sem_regs_answer_ok ? AXI_RESP_OKAY : AXI_RESP_SLVERR) :
      b_resp_q;
  assign s_axil_rvalid = r_valid_q;
  assign s_axil_rresp  = r_resp_q;
  assign s_axil_rdata  = r_data_q;

  // Ring occupancy
  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      ring_empty[r] = (tail_q[r] == dispatch_ring_head[r]) &&
          (cpl_ring_cq_tail[r] == dispatch_ring_head[r]);
      ring_quiet[r] = ring_empty[r] && fetch_ring_idle[r];
      regs_ring_flush[r] = (write_base_lo || write_base_hi || write_size) && aw_ring_q[r];
      regs_ring_tail_hold[r] = aw_held_q && w_held_q && aw_tail_ring_q[r];
    end
  end

  // Events this cycle
  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      mine[r] = aw_ring_q[r];
      fail_here[r] = dispatch_regs_fail[r];
      cpl_here[r] = cpl_regs_error_valid && (cpl_regs_error_ring == RING_W'(r));
      cq_here[r] = cpl_regs_cq_error_valid && (cpl_regs_cq_error_ring == RING_W'(r));
      done_set[r] = cpl_regs_done_valid && (cpl_regs_done_ring == RING_W'(r));
      error_now[r] = fail_here[r] || cpl_here[r] || cq_here[r];
    end
  end

  // Write decode
  assign wdata = w_data_q;
  assign new_ptr = wdata[RING_PTR_W-1:0];
  assign woffset = aw_addr_q[5:0];
  assign regs_sem_write_valid = sem_staged_q;
  assign regs_sem_write_index = sem_index_q;
  assign regs_sem_write_select = sem_select_q;
  assign regs_sem_write_delta = sem_delta_q;

  // Ring checks, worked out for every ring and picked by the ring decode
  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      // A moved tail never cuts the abort, which runs to the tail it recorded
      tail_ok[r] = !aborting_q[r] &&
          ({1'b0, new_ptr - dispatch_ring_head[r]} <= ring_entries(size_q[r])) &&
          ((new_ptr - dispatch_ring_head[r]) >= (fetch_ring_count[r] - dispatch_ring_head[r]));
      cq_head_ok[r] = ((new_ptr - cq_head_q[r]) <= (cpl_ring_cq_tail[r] - cq_head_q[r]));
      // An error landing in the same cycle changes the count, so we refuse
      resume_ok[r] = halted_q[r] && !aborting_q[r] && !error_now[r] &&
          (wdata[15:8] == error_count_q[r]);
    end
  end

  always_comb begin
    logic legal;
    logic [2:0] action;
    write_ok = 1'b0;
    write_base_lo = 1'b0;
    write_base_hi = 1'b0;
    write_size = 1'b0;
    write_tail = 1'b0;
    write_cq_base_lo = 1'b0;
    write_cq_base_hi = 1'b0;
    write_cq_head = 1'b0;
    write_halt = 1'b0;
    write_resume = 1'b0;
    write_abort = 1'b0;
    write_irq_status = 1'b0;
    write_irq_enable = 1'b0;
    regs_perf_clear = 1'b0;
    legal = write_fire && (w_strb_q == '1) && (aw_addr_q[1:0] == 2'b00);
    action = wdata[2:0];

    if (legal) begin
      if (aw_addr_q[AXIL_ADDR_W-1:8] == RING_PAGE) begin
        case (woffset)
          RING_BASE_LO: begin
            write_ok = |(ring_quiet & aw_ring_q);
            write_base_lo = write_ok;
          end
          RING_BASE_HI: begin
            write_ok = |(ring_quiet & aw_ring_q);
            write_base_hi = write_ok;
          end
          RING_SIZE: begin
            write_ok   = (|(ring_quiet & aw_ring_q)) && (wdata[AXIL_DATA_W-1:SIZE_W] == '0);
            write_size = write_ok;
          end
          RING_TAIL: begin
            write_ok   = |(tail_ok & aw_ring_q);
            write_tail = write_ok;
          end
          RING_CQ_BASE_LO: begin
            write_ok = |(ring_quiet & aw_ring_q);
            write_cq_base_lo = write_ok;
          end
          RING_CQ_BASE_HI: begin
            write_ok = |(ring_quiet & aw_ring_q);
            write_cq_base_hi = write_ok;
          end
          RING_CQ_HEAD: begin
            write_ok = |(cq_head_ok & aw_ring_q);
            write_cq_head = write_ok;
          end
          RING_CTRL: begin
            case (action)
              3'b000:  write_ok = 1'b1;
              3'b001: begin
                write_ok   = 1'b1;
                write_halt = 1'b1;
              end
              3'b010: begin
                write_ok = |(resume_ok & aw_ring_q);
                write_resume = write_ok;
              end
              3'b100: begin
                write_ok = |(halted_q & aw_ring_q);
                write_abort = write_ok;
              end
              default: write_ok = 1'b0;
            endcase
          end
          default: write_ok = 1'b0;
        endcase
      end else if (!aw_sem_q) begin
        // A whole semaphore write is staged instead, and answered from the semaphore unit
        case (aw_addr_q)
          ADDR_IRQ_STATUS: begin
            write_ok = 1'b1;
            write_irq_status = 1'b1;
          end
          ADDR_IRQ_ENABLE: begin
            write_ok = 1'b1;
            write_irq_enable = 1'b1;
          end
          ADDR_PERF_CTRL: begin
            write_ok = 1'b1;
            regs_perf_clear = wdata[0];
          end
          default: write_ok = 1'b0;
        endcase
      end
    end
  end

  // Host-written ring registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q <= '0;
      size_q <= '0;
      tail_q <= '0;
      cq_base_q <= '0;
      cq_head_q <= '0;
      irq_enable_q <= '0;
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        if (write_base_lo && aw_ring_q[r]) begin
          base_q[r][AXIL_DATA_W-1:BASE_LSB] <= wdata[AXIL_DATA_W-1:BASE_LSB];
        end
        if (write_base_hi && aw_ring_q[r]) begin
          base_q[r][AXI_ADDR_W-1:AXIL_DATA_W] <= wdata[AXI_ADDR_W-AXIL_DATA_W-1:0];
        end
        if (write_size && aw_ring_q[r]) begin
          size_q[r] <= wdata[SIZE_W-1:0];
        end
        if (write_tail && aw_ring_q[r]) begin
          tail_q[r] <= wdata[RING_PTR_W-1:0];
        end
        if (write_cq_base_lo && aw_ring_q[r]) begin
          cq_base_q[r][AXIL_DATA_W-1:CQ_BASE_LSB] <= wdata[AXIL_DATA_W-1:CQ_BASE_LSB];
        end
        if (write_cq_base_hi && aw_ring_q[r]) begin
          cq_base_q[r][AXI_ADDR_W-1:AXIL_DATA_W] <= wdata[AXI_ADDR_W-AXIL_DATA_W-1:0];
        end
        if (write_cq_head && aw_ring_q[r]) begin
          cq_head_q[r] <= wdata[RING_PTR_W-1:0];
        end
      end
      if (write_irq_enable) begin
        irq_enable_q <= wdata[2*RINGS-1:0];
      end
    end
  end

  // Error counts
  // The head failure comes last in the cycle, behind the dispatch decision, so it picks between
  // two counts worked out beside it instead of entering the sum.
  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      count_other[r] = error_count_q[r] + ERR_COUNT_W'(cpl_here[r]) + ERR_COUNT_W'(cq_here[r]);
      count_failed[r] = count_other[r] + 1'b1;
    end
  end

  // Halt, resume, abort and errors
  // Several errors on one ring in one cycle all count. RING_ERROR then shows the completion-write
  // error first, the job completion next and the head failure last.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted_q <= '0;
      aborting_q <= '0;
      abort_end_q <= '0;
      error_count_q <= '0;
      error_index_q <= '0;
      error_status_q <= {RINGS{STATUS_OK}};
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        if (error_now[r] || (mine[r] && (write_halt || write_resume))) begin
          halted_q[r] <= error_now[r] || (mine[r] && write_halt);
        end

        if (mine[r] && write_abort) begin
          aborting_q[r]  <= 1'b1;
          abort_end_q[r] <= tail_q[r];
        end else if (aborting_q[r] && (dispatch_ring_head[r] == abort_end_q[r])) begin
          aborting_q[r] <= 1'b0;
        end

        error_count_q[r] <= fail_here[r] ? count_failed[r] : count_other[r];
        if (cq_here[r]) begin
          error_index_q[r]  <= cpl_regs_cq_error_index;
          error_status_q[r] <= cpl_regs_cq_error_status;
        end else if (cpl_here[r]) begin
          error_index_q[r]  <= cpl_regs_error_index;
          error_status_q[r] <= cpl_regs_error_status;
        end else if (fail_here[r]) begin
          error_index_q[r]  <= dispatch_ring_head[r];
          error_status_q[r] <= dispatch_regs_fail_status[r];
        end
      end
    end
  end

  // Interrupt status, where a new event wins over a clear in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        if (done_set[r]) begin
          irq_status_q[r] <= 1'b1;
        end else if (write_irq_status && wdata[r]) begin
          irq_status_q[r] <= 1'b0;
        end
        if (error_now[r]) begin
          irq_status_q[RINGS+r] <= 1'b1;
        end else if (write_irq_status && wdata[RINGS+r]) begin
          irq_status_q[RINGS+r] <= 1'b0;
        end
      end
    end
  end

  assign irq_done  = |(irq_status_q[RINGS-1:0] & irq_enable_q[RINGS-1:0]);
  assign irq_error = |(irq_status_q[2*RINGS-1:RINGS] & irq_enable_q[2*RINGS-1:RINGS]);

  // Read mux
  always_comb begin
    ring_idx_t rring;
    rring = ar_addr_q[7:6];
    regs_perf_latch = '0;
    if (ar_addr_q[1:0] != 2'b00) begin
      rdata_next = '0;
      rresp_next = AXI_RESP_SLVERR;
    end else if (ar_addr_q[AXIL_ADDR_W-1:8] == RING_PAGE) begin
      rresp_next = AXI_RESP_OKAY;
      case (ar_addr_q[5:0])
        RING_BASE_LO: rdata_next = {base_q[rring][AXIL_DATA_W-1:BASE_LSB], 6'b0};
        RING_BASE_HI: rdata_next = 32'(base_q[rring][AXI_ADDR_W-1:AXIL_DATA_W]);
        RING_SIZE: rdata_next = 32'(size_q[rring]);
        RING_HEAD: rdata_next = 32'(dispatch_ring_head[rring]);
        RING_TAIL: rdata_next = 32'(tail_q[rring]);
        RING_CQ_BASE_LO: rdata_next = {cq_base_q[rring][AXIL_DATA_W-1:CQ_BASE_LSB], 3'b0};
        RING_CQ_BASE_HI: rdata_next = 32'(cq_base_q[rring][AXI_ADDR_W-1:AXIL_DATA_W]);
        RING_CQ_HEAD: rdata_next = 32'(cq_head_q[rring]);
        RING_CQ_TAIL: rdata_next = 32'(cpl_ring_cq_tail[rring]);
        RING_CTRL: rdata_next = '0;
        RING_STATUS:
        rdata_next = {
          16'b0, error_count_q[rring], 5'b0, ring_empty[rring], aborting_q[rring], halted_q[rring]
        };
        RING_ERROR: rdata_next = {8'b0, error_status_q[rring], error_index_q[rring]};
        default: begin
          rdata_next = '0;
          rresp_next = AXI_RESP_SLVERR;
        end
      endcase
    end else if (ar_addr_q[AXIL_ADDR_W-1:6] == SEM_PAGE) begin
      rresp_next = AXI_RESP_OKAY;
      rdata_next = 32'(sem_ring_count[ar_addr_q[5:2]]);
    end else begin
      rresp_next = AXI_RESP_OKAY;
      case (ar_addr_q)
        ADDR_ID: rdata_next = ID_VALUE;
        ADDR_VERSION: rdata_next = VERSION_VALUE;
        ADDR_BUILD: rdata_next = BUILD_VALUE;
        ADDR_STATUS:
        rdata_next = {
          15'b0, cmd_idle && (engine_cmd_busy == '0), 3'b0, engine_cmd_busy, ~ring_empty, halted_q
        };
        ADDR_IRQ_STATUS: rdata_next = 32'(irq_status_q);
        ADDR_IRQ_ENABLE: rdata_next = 32'(irq_enable_q);
        ADDR_PERF_CYCLES_LO: begin
          rdata_next = perf_regs_low[0];
          regs_perf_latch[0] = read_fire;
        end
        ADDR_PERF_CYCLES_HI: rdata_next = perf_regs_high[0];
        ADDR_PERF_BUSY_LO: begin
          rdata_next = perf_regs_low[1];
          regs_perf_latch[1] = read_fire;
        end
        ADDR_PERF_BUSY_HI: rdata_next = perf_regs_high[1];
        ADDR_PERF_MACS_LO: begin
          rdata_next = perf_regs_low[2];
          regs_perf_latch[2] = read_fire;
        end
        ADDR_PERF_MACS_HI: rdata_next = perf_regs_high[2];
        ADDR_PERF_CTRL: rdata_next = '0;
        ADDR_PWR_STATUS: rdata_next = 32'(pwr_cmd_status);
        default: begin
          rdata_next = '0;
          rresp_next = AXI_RESP_SLVERR;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (read_fire) begin
      r_data_q <= rdata_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_resp_q <= '0;
    end else if (read_fire) begin
      r_resp_q <= rresp_next;
    end
  end

  // Outputs
  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      regs_ring_base[r] = {base_q[r], 6'b0};
      regs_ring_cq_base[r] = {cq_base_q[r], 3'b0};
    end
  end

  assign regs_ring_size = size_q;
  assign regs_ring_tail = tail_q;
  assign regs_ring_cq_head = cq_head_q;
  assign regs_ring_halted = halted_q;
  assign regs_ring_aborting = aborting_q;
  assign regs_ring_abort_end = abort_end_q;

endmodule
