// Command unit: descriptor rings, semaphores, dispatch to the five engines, completion records
// and the AXI4-Lite registers. Descriptors are prefetched through the DMA command port, taken
// one per cycle by ring priority, and every taken descriptor produces exactly one record in
// its ring's completion queue.
module czn_cmd
  import czn_pkg::*;
  import czn_cmd_pkg::*;
#(
    parameter czn_build_e BUILD = CZN_BUILD_SMALL
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic        [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic        [              2:0] s_axil_awprot,
    input  logic                            s_axil_awvalid,
    output logic                            s_axil_awready,
    input  logic        [  AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic        [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input  logic                            s_axil_wvalid,
    output logic                            s_axil_wready,
    output logic        [              1:0] s_axil_bresp,
    output logic                            s_axil_bvalid,
    input  logic                            s_axil_bready,
    input  logic        [  AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic        [              2:0] s_axil_arprot,
    input  logic                            s_axil_arvalid,
    output logic                            s_axil_arready,
    output logic        [  AXIL_DATA_W-1:0] s_axil_rdata,
    output logic        [              1:0] s_axil_rresp,
    output logic                            s_axil_rvalid,
    input  logic                            s_axil_rready,
    output logic                            cmd_dma_rd_req_valid,
    input  logic                            cmd_dma_rd_req_ready,
    output cmd_rd_req_t                     cmd_dma_rd_req,
    input  logic                            dma_cmd_rd_rsp_valid,
    output logic                            dma_cmd_rd_rsp_ready,
    input  cmd_rd_rsp_t                     dma_cmd_rd_rsp,
    output logic                            cmd_dma_wr_req_valid,
    input  logic                            cmd_dma_wr_req_ready,
    output cmd_wr_req_t                     cmd_dma_wr_req,
    input  logic                            dma_cmd_wr_rsp_valid,
    output logic                            dma_cmd_wr_rsp_ready,
    input  cmd_wr_rsp_t                     dma_cmd_wr_rsp,
    output logic                            cmd_load_job_valid,
    input  logic                            load_cmd_job_ready,
    output job_t                            cmd_load_job,
    output logic                            cmd_store_job_valid,
    input  logic                            store_cmd_job_ready,
    output job_t                            cmd_store_job,
    output logic                            cmd_gemm_job_valid,
    input  logic                            gemm_cmd_job_ready,
    output job_t                            cmd_gemm_job,
    output logic                            cmd_quant_job_valid,
    input  logic                            quant_cmd_job_ready,
    output job_t                            cmd_quant_job,
    output logic                            cmd_vector_job_valid,
    input  logic                            vector_cmd_job_ready,
    output job_t                            cmd_vector_job,
    input  logic                            load_cmd_done_valid,
    output logic                            cmd_load_done_ready,
    input  job_done_t                       load_cmd_done,
    input  logic                            store_cmd_done_valid,
    output logic                            cmd_store_done_ready,
    input  job_done_t                       store_cmd_done,
    input  logic                            gemm_cmd_done_valid,
    output logic                            cmd_gemm_done_ready,
    input  job_done_t                       gemm_cmd_done,
    input  logic                            quant_cmd_done_valid,
    output logic                            cmd_quant_done_ready,
    input  job_done_t                       quant_cmd_done,
    input  logic                            vector_cmd_done_valid,
    output logic                            cmd_vector_done_ready,
    input  job_done_t                       vector_cmd_done,
    output logic                            irq_done,
    output logic                            irq_error,
    input  logic                            pwr_cmd_stop,
    input  logic                            pwr_cmd_axil_close,
    output logic                            cmd_pwr_axil_busy,
    output logic                            cmd_pwr_idle,
    output logic                            cmd_pwr_active,
    input  logic        [      ENGINES-1:0] engine_cmd_busy,
    input  logic                            opf_cmd_busy,
    input  logic        [             15:0] opf_cmd_macs,
    input  logic        [             15:0] pwr_cmd_status
);

  logic cmd_live_q;
  logic idle_q;
  logic idle_now;

  // Register file
  logic [RINGS-1:0][AXI_ADDR_W-1:0] regs_ring_base;
  ring_size_t [RINGS-1:0] regs_ring_size;
  ring_ptr_t [RINGS-1:0] regs_ring_tail;
  logic [RINGS-1:0][AXI_ADDR_W-1:0] regs_ring_cq_base;
  ring_ptr_t [RINGS-1:0] regs_ring_cq_head;
  logic [RINGS-1:0] regs_ring_halted;
  logic [RINGS-1:0] regs_ring_aborting;
  ring_ptr_t [RINGS-1:0] regs_ring_abort_end;
  logic regs_sem_write_valid;
  logic [SEM_IDX_W-1:0] regs_sem_write_index;
  logic [SEMS-1:0] regs_sem_write_select;
  logic [AXIL_DATA_W-1:0] regs_sem_write_delta;
  logic regs_perf_clear;
  logic [2:0] regs_perf_latch;
  logic [RINGS-1:0] regs_ring_flush;

  // Fetch
  logic [RINGS-1:0] fetch_dispatch_valid;
  logic [RINGS-1:0] fetch_dispatch_read_ok;
  logic [RINGS-1:0] fetch_ring_caught_up;
  logic [RINGS-1:0] fetch_ring_idle;
  ring_ptr_t [RINGS-1:0] fetch_ring_count;
  logic [RINGS-1:0] regs_ring_tail_hold;
  desc_t [RINGS-1:0] fetch_dispatch_desc;
  desc_info_t [RINGS-1:0] fetch_dispatch_info;
  sem_op_t [RINGS-1:0] fetch_ring_wait0;
  sem_op_t [RINGS-1:0] fetch_ring_wait1;
  sem_select_t [RINGS-1:0] fetch_ring_wait0_select;
  sem_select_t [RINGS-1:0] fetch_ring_wait1_select;
  logic fetch_cmd_idle;

  // Dispatch
  logic dispatch_cpl_alloc_valid;
  job_entry_t dispatch_cpl_alloc_entry;
  logic dispatch_cpl_imm_valid;
  cpl_entry_t dispatch_cpl_imm_entry;
  logic [RINGS-1:0] dispatch_sem_take;
  logic dispatch_fetch_take_valid;
  ring_idx_t dispatch_fetch_take_ring;
  ring_ptr_t [RINGS-1:0] dispatch_ring_head;
  logic [RINGS-1:0] dispatch_regs_fail;
  status_e [RINGS-1:0] dispatch_regs_fail_status;
  logic dispatch_cmd_queues_empty;
  logic [ENGINES-1:0] cmd_engine_job_valid;
  logic [ENGINES-1:0] engine_cmd_job_ready;
  job_t [ENGINES-1:0] cmd_engine_job;

  // Completion
  logic cpl_dispatch_tag_valid;
  job_tag_t cpl_dispatch_tag;
  logic cpl_dispatch_imm_ready;
  logic [ENGINES-1:0] engine_cmd_done_valid;
  logic [ENGINES-1:0] cmd_engine_done_ready;
  job_done_t [ENGINES-1:0] engine_cmd_done;
  logic cpl_sem_load;
  sem_op_t cpl_sem_next_signal0;
  sem_op_t cpl_sem_next_signal1;
  logic cpl_sem_valid;
  sem_op_t cpl_sem_signal0;
  sem_op_t cpl_sem_signal1;
  ring_ptr_t [RINGS-1:0] cpl_ring_issued;
  ring_ptr_t [RINGS-1:0] cpl_ring_cq_tail;
  logic cpl_regs_error_valid;
  ring_idx_t cpl_regs_error_ring;
  ring_ptr_t cpl_regs_error_index;
  status_e cpl_regs_error_status;
  logic cpl_regs_cq_error_valid;
  ring_idx_t cpl_regs_cq_error_ring;
  ring_ptr_t cpl_regs_cq_error_index;
  status_e cpl_regs_cq_error_status;
  logic cpl_regs_done_valid;
  ring_idx_t cpl_regs_done_ring;

  // Semaphores and counters
  logic sem_cpl_overflow;
  logic sem_regs_answer_ok;
  logic [SEMS-1:0][SEM_W-1:0] sem_ring_count;
  logic [2:0][AXIL_DATA_W-1:0] perf_regs_low;
  logic [2:0][AXIL_DATA_W-1:0] perf_regs_high;

  // Ready outputs stay low while in reset and in the cycle it is released
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_live_q <= 1'b0;
    end else begin
      cmd_live_q <= 1'b1;
    end
  end

  // Engine buses
  assign cmd_load_job_valid = cmd_engine_job_valid[ENGINE_LOAD];
  assign cmd_store_job_valid = cmd_engine_job_valid[ENGINE_STORE];
  assign cmd_gemm_job_valid = cmd_engine_job_valid[ENGINE_GEMM];
  assign cmd_quant_job_valid = cmd_engine_job_valid[ENGINE_QUANT];
  assign cmd_vector_job_valid = cmd_engine_job_valid[ENGINE_VECTOR];
  assign cmd_load_job = cmd_engine_job[ENGINE_LOAD];
  assign cmd_store_job = cmd_engine_job[ENGINE_STORE];
  assign cmd_gemm_job = cmd_engine_job[ENGINE_GEMM];
  assign cmd_quant_job = cmd_engine_job[ENGINE_QUANT];
  assign cmd_vector_job = cmd_engine_job[ENGINE_VECTOR];
  assign engine_cmd_job_ready = {
    vector_cmd_job_ready,
    quant_cmd_job_ready,
    gemm_cmd_job_ready,
    store_cmd_job_ready,
    load_cmd_job_ready
  };

  assign engine_cmd_done_valid = {
    vector_cmd_done_valid,
    quant_cmd_done_valid,
    gemm_cmd_done_valid,
    store_cmd_done_valid,
    load_cmd_done_valid
  };
  assign engine_cmd_done = {
    vector_cmd_done, quant_cmd_done, gemm_cmd_done, store_cmd_done, load_cmd_done
  };
  assign cmd_load_done_ready = cmd_engine_done_ready[ENGINE_LOAD];
  assign cmd_store_done_ready = cmd_engine_done_ready[ENGINE_STORE];
  assign cmd_gemm_done_ready = cmd_engine_done_ready[ENGINE_GEMM];
  assign cmd_quant_done_ready = cmd_engine_done_ready[ENGINE_QUANT];
  assign cmd_vector_done_ready = cmd_engine_done_ready[ENGINE_VECTOR];

  // Idle for the power controller
  // Every taken descriptor is idle only once its record is answered, so head == CQ_TAIL on
  // every ring covers jobs, completions, signals and interrupt status together.
  always_comb begin
    idle_now = fetch_cmd_idle && dispatch_cmd_queues_empty;
    for (int r = 0; r < RINGS; r++) begin
      idle_now = idle_now && (regs_ring_tail[r] == dispatch_ring_head[r]) &&
          (cpl_ring_cq_tail[r] == dispatch_ring_head[r]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= idle_now;
    end
  end

  assign cmd_pwr_idle   = idle_q;
  assign cmd_pwr_active = cmd_live_q && !idle_q;

  czn_cmd_regs #(
      .BUILD(BUILD)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_live(cmd_live_q),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .pwr_cmd_stop(pwr_cmd_stop),
      .pwr_cmd_axil_close(pwr_cmd_axil_close),
      .cmd_pwr_axil_busy(cmd_pwr_axil_busy),
      .pwr_cmd_status(pwr_cmd_status),
      .engine_cmd_busy(engine_cmd_busy),
      .cmd_idle(idle_q),
      .regs_ring_base(regs_ring_base),
      .regs_ring_size(regs_ring_size),
      .regs_ring_tail(regs_ring_tail),
      .regs_ring_cq_base(regs_ring_cq_base),
      .regs_ring_cq_head(regs_ring_cq_head),
      .regs_ring_halted(regs_ring_halted),
      .regs_ring_aborting(regs_ring_aborting),
      .regs_ring_abort_end(regs_ring_abort_end),
      .dispatch_ring_head(dispatch_ring_head),
      .cpl_ring_cq_tail(cpl_ring_cq_tail),
      .fetch_ring_idle(fetch_ring_idle),
      .fetch_ring_count(fetch_ring_count),
      .regs_ring_flush(regs_ring_flush),
      .regs_ring_tail_hold(regs_ring_tail_hold),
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
      .regs_sem_write_valid(regs_sem_write_valid),
      .regs_sem_write_index(regs_sem_write_index),
      .regs_sem_write_select(regs_sem_write_select),
      .regs_sem_write_delta(regs_sem_write_delta),
      .sem_regs_answer_ok(sem_regs_answer_ok),
      .sem_ring_count(sem_ring_count),
      .regs_perf_clear(regs_perf_clear),
      .regs_perf_latch(regs_perf_latch),
      .perf_regs_low(perf_regs_low),
      .perf_regs_high(perf_regs_high),
      .irq_done(irq_done),
      .irq_error(irq_error)
  );

  czn_cmd_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_live(cmd_live_q),
      .pwr_cmd_stop(pwr_cmd_stop),
      .regs_ring_base(regs_ring_base),
      .regs_ring_size(regs_ring_size),
      .regs_ring_tail(regs_ring_tail),
      .regs_ring_tail_hold(regs_ring_tail_hold),
      .regs_ring_aborting(regs_ring_aborting),
      .dispatch_ring_head(dispatch_ring_head),
      .regs_ring_flush(regs_ring_flush),
      .dispatch_fetch_take_valid(dispatch_fetch_take_valid),
      .dispatch_fetch_take_ring(dispatch_fetch_take_ring),
      .cmd_dma_rd_req_valid(cmd_dma_rd_req_valid),
      .cmd_dma_rd_req_ready(cmd_dma_rd_req_ready),
      .cmd_dma_rd_req(cmd_dma_rd_req),
      .dma_cmd_rd_rsp_valid(dma_cmd_rd_rsp_valid),
      .dma_cmd_rd_rsp_ready(dma_cmd_rd_rsp_ready),
      .dma_cmd_rd_rsp(dma_cmd_rd_rsp),
      .fetch_dispatch_valid(fetch_dispatch_valid),
      .fetch_dispatch_read_ok(fetch_dispatch_read_ok),
      .fetch_ring_caught_up(fetch_ring_caught_up),
      .fetch_ring_idle(fetch_ring_idle),
      .fetch_ring_count(fetch_ring_count),
      .fetch_dispatch_desc(fetch_dispatch_desc),
      .fetch_dispatch_info(fetch_dispatch_info),
      .fetch_ring_wait0(fetch_ring_wait0),
      .fetch_ring_wait1(fetch_ring_wait1),
      .fetch_ring_wait0_select(fetch_ring_wait0_select),
      .fetch_ring_wait1_select(fetch_ring_wait1_select),
      .fetch_cmd_idle(fetch_cmd_idle)
  );

  czn_cmd_dispatch u_dispatch (
      .clk(clk),
      .rst_n(rst_n),
      .fetch_dispatch_valid(fetch_dispatch_valid),
      .fetch_dispatch_read_ok(fetch_dispatch_read_ok),
      .fetch_ring_caught_up(fetch_ring_caught_up),
      .fetch_dispatch_desc(fetch_dispatch_desc),
      .fetch_dispatch_info(fetch_dispatch_info),
      .fetch_ring_wait0(fetch_ring_wait0),
      .fetch_ring_wait1(fetch_ring_wait1),
      .fetch_ring_wait0_select(fetch_ring_wait0_select),
      .fetch_ring_wait1_select(fetch_ring_wait1_select),
      .regs_ring_halted(regs_ring_halted),
      .regs_ring_aborting(regs_ring_aborting),
      .regs_ring_abort_end(regs_ring_abort_end),
      .regs_ring_tail(regs_ring_tail),
      .regs_ring_cq_head(regs_ring_cq_head),
      .regs_ring_size(regs_ring_size),
      .cpl_ring_issued(cpl_ring_issued),
      .cpl_dispatch_tag_valid(cpl_dispatch_tag_valid),
      .cpl_dispatch_tag(cpl_dispatch_tag),
      .dispatch_cpl_alloc_valid(dispatch_cpl_alloc_valid),
      .dispatch_cpl_alloc_entry(dispatch_cpl_alloc_entry),
      .cpl_dispatch_imm_ready(cpl_dispatch_imm_ready),
      .dispatch_cpl_imm_valid(dispatch_cpl_imm_valid),
      .dispatch_cpl_imm_entry(dispatch_cpl_imm_entry),
      .sem_ring_count(sem_ring_count),
      .dispatch_sem_take(dispatch_sem_take),
      .dispatch_fetch_take_valid(dispatch_fetch_take_valid),
      .dispatch_fetch_take_ring(dispatch_fetch_take_ring),
      .dispatch_ring_head(dispatch_ring_head),
      .dispatch_regs_fail(dispatch_regs_fail),
      .dispatch_regs_fail_status(dispatch_regs_fail_status),
      .cmd_engine_job_valid(cmd_engine_job_valid),
      .engine_cmd_job_ready(engine_cmd_job_ready),
      .cmd_engine_job(cmd_engine_job),
      .dispatch_cmd_queues_empty(dispatch_cmd_queues_empty)
  );

  czn_cmd_sem u_sem (
      .clk(clk),
      .rst_n(rst_n),
      .dispatch_sem_take(dispatch_sem_take),
      .fetch_ring_wait0(fetch_ring_wait0),
      .fetch_ring_wait1(fetch_ring_wait1),
      .fetch_ring_wait0_select(fetch_ring_wait0_select),
      .fetch_ring_wait1_select(fetch_ring_wait1_select),
      .cpl_sem_load(cpl_sem_load),
      .cpl_sem_next_signal0(cpl_sem_next_signal0),
      .cpl_sem_next_signal1(cpl_sem_next_signal1),
      .cpl_sem_valid(cpl_sem_valid),
      .cpl_sem_signal0(cpl_sem_signal0),
      .cpl_sem_signal1(cpl_sem_signal1),
      .sem_cpl_overflow(sem_cpl_overflow),
      .regs_sem_write_valid(regs_sem_write_valid),
      .regs_sem_write_index(regs_sem_write_index),
      .regs_sem_write_select(regs_sem_write_select),
      .regs_sem_write_delta(regs_sem_write_delta),
      .sem_regs_answer_ok(sem_regs_answer_ok),
      .sem_ring_count(sem_ring_count)
  );

  czn_cmd_cpl u_cpl (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_live(cmd_live_q),
      .dispatch_cpl_alloc_valid(dispatch_cpl_alloc_valid),
      .dispatch_cpl_alloc_entry(dispatch_cpl_alloc_entry),
      .cpl_dispatch_tag_valid(cpl_dispatch_tag_valid),
      .cpl_dispatch_tag(cpl_dispatch_tag),
      .dispatch_cpl_imm_valid(dispatch_cpl_imm_valid),
      .dispatch_cpl_imm_entry(dispatch_cpl_imm_entry),
      .cpl_dispatch_imm_ready(cpl_dispatch_imm_ready),
      .engine_cmd_done_valid(engine_cmd_done_valid),
      .cmd_engine_done_ready(cmd_engine_done_ready),
      .engine_cmd_done(engine_cmd_done),
      .cpl_sem_load(cpl_sem_load),
      .cpl_sem_next_signal0(cpl_sem_next_signal0),
      .cpl_sem_next_signal1(cpl_sem_next_signal1),
      .cpl_sem_valid(cpl_sem_valid),
      .cpl_sem_signal0(cpl_sem_signal0),
      .cpl_sem_signal1(cpl_sem_signal1),
      .sem_cpl_overflow(sem_cpl_overflow),
      .regs_ring_cq_base(regs_ring_cq_base),
      .regs_ring_size(regs_ring_size),
      .cpl_ring_issued(cpl_ring_issued),
      .cpl_ring_cq_tail(cpl_ring_cq_tail),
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
      .cmd_dma_wr_req_valid(cmd_dma_wr_req_valid),
      .cmd_dma_wr_req_ready(cmd_dma_wr_req_ready),
      .cmd_dma_wr_req(cmd_dma_wr_req),
      .dma_cmd_wr_rsp_valid(dma_cmd_wr_rsp_valid),
      .dma_cmd_wr_rsp_ready(dma_cmd_wr_rsp_ready),
      .dma_cmd_wr_rsp(dma_cmd_wr_rsp)
  );

  czn_cmd_perf u_perf (
      .clk(clk),
      .rst_n(rst_n),
      .regs_perf_clear(regs_perf_clear),
      .regs_perf_latch(regs_perf_latch),
      .opf_cmd_busy(opf_cmd_busy),
      .opf_cmd_macs(opf_cmd_macs),
      .perf_regs_low(perf_regs_low),
      .perf_regs_high(perf_regs_high)
  );

endmodule
