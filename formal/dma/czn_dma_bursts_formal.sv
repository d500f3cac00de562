// Formal harness of the DMA against an AXI4 subordinate, a queued scratchpad port model and small jobs
module czn_dma_bursts_formal
  import czn_pkg::*;
#(
    parameter czn_build_e  BUILD     = CZN_BUILD_SMALL,
    parameter int unsigned COUNT_MAX = 2,
    parameter int unsigned ROW_MAX   = 96,
    parameter bit          READS     = 1'b1,
    parameter bit          WRITES    = 1'b1,
    parameter bit          FETCHES   = 1'b1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              m_axi_awready,
    input logic              m_axi_wready,
    input logic        [1:0] m_axi_bresp,
    input logic              b_offer,
    input logic              m_axi_arready,
    input logic              r_offer,
    input logic              r_id_cmd,
    input logic        [1:0] m_axi_rresp,
    input logic              cmd_dma_rd_req_valid,
    input cmd_rd_req_t       cmd_dma_rd_req,
    input logic              cmd_dma_rd_rsp_ready,
    input logic              cmd_dma_wr_req_valid,
    input cmd_wr_req_t       cmd_dma_wr_req,
    input logic              cmd_dma_wr_rsp_ready,
    input logic              cmd_load_job_valid,
    input job_t              cmd_load_job,
    input logic              cmd_load_done_ready,
    input logic              cmd_store_job_valid,
    input job_t              cmd_store_job,
    input logic              cmd_store_done_ready,
    input logic              spm_wr_ready_offer,
    input logic              spm_wr_grant_offer,
    input logic              spm_rd_ready_offer,
    input logic              spm_rd_grant_offer
);

  localparam int unsigned OUT_W = 5;
  localparam int unsigned DEPTH = 2 * AXI_MAX_OUTSTANDING;

  // DMA ports
  logic [AXI_ID_W-1:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [AXI_LEN_W-1:0] m_axi_awlen;
  logic m_axi_awvalid;
  logic [build_axi_data_w(BUILD)-1:0] m_axi_wdata;
  logic [build_axi_data_w(BUILD)/8-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic [AXI_ID_W-1:0] m_axi_bid;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [AXI_ID_W-1:0] m_axi_arid;
  logic [AXI_ADDR_W-1:0] m_axi_araddr;
  logic [AXI_LEN_W-1:0] m_axi_arlen;
  logic m_axi_arvalid;
  logic [AXI_ID_W-1:0] m_axi_rid;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic load_cmd_job_ready;
  logic load_cmd_done_valid;
  job_done_t load_cmd_done;
  logic store_cmd_job_ready;
  logic store_cmd_done_valid;
  job_done_t store_cmd_done;
  logic dma_rd_spm_req_valid;
  logic spm_dma_rd_rsp_valid;
  logic [1:0] dma_busy;
  logic dma_pwr_outstanding;

  // Data never steers a burst, so every data input is held at zero to keep the model small
  logic [build_axi_data_w(BUILD)-1:0] m_axi_rdata;
  spm_word_t [build_wide_port_words(BUILD)-1:0] spm_dma_rd_rsp_rdata;

  assign m_axi_rdata = '0;
  assign spm_dma_rd_rsp_rdata = '0;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic [3:0] m_axi_awqos;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arlock;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic [3:0] m_axi_arqos;
  logic cmd_dma_rd_req_ready;
  logic dma_cmd_rd_rsp_valid;
  cmd_rd_rsp_t dma_cmd_rd_rsp;
  logic cmd_dma_wr_req_ready;
  logic dma_cmd_wr_rsp_valid;
  cmd_wr_rsp_t dma_cmd_wr_rsp;
  logic dma_wr_spm_req_valid;
  spm_cmd_t dma_wr_spm_req;
  logic [build_wide_port_words(BUILD)-1:0] dma_wr_spm_req_word_en;
  spm_word_t [build_wide_port_words(BUILD)-1:0] dma_wr_spm_req_wdata;
  spm_mask_t [build_wide_port_words(BUILD)-1:0] dma_wr_spm_req_wmask;
  spm_cmd_t dma_rd_spm_req;
  logic [build_wide_port_words(BUILD)-1:0] dma_rd_spm_req_word_en;
  /* verilator lint_on UNUSEDSIGNAL */

  // Subordinate state
  logic started_q;
  logic [AXI_LEN_W-1:0] read_len_q[2][DEPTH];
  logic [OUT_W:0] reads_out_q[2];
  logic [AXI_LEN_W-1:0] read_beat_q[2];
  logic [AXI_ID_W-1:0] write_id_q[DEPTH];
  logic [AXI_LEN_W-1:0] write_len_q[DEPTH];
  logic [OUT_W:0] writes_out_q;
  logic [OUT_W:0] writes_data_done_q;
  logic [SPM_RD_LATENCY-1:0] spm_reads_q;
  logic spm_dma_wr_req_ready;
  logic spm_dma_rd_req_ready;
  logic spm_dma_wr_grant;
  logic [1:0] spm_wr_queued_q;
  logic [1:0] spm_rd_queued_q;
  logic [1:0] spm_wr_queued;
  logic [1:0] spm_rd_queued;
  logic spm_wr_grant;
  logic spm_rd_grant;
  logic load_busy_q;
  logic store_busy_q;
  logic load_burst_seen_q;
  logic store_burst_seen_q;
  logic r_side;
  logic ar_fire;
  logic r_fire;
  logic aw_fire;
  logic w_fire;
  logic b_fire;

  czn_dma #(
      .BUILD(BUILD)
  ) u_dma (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .cmd_dma_rd_req_valid(READS && FETCHES && cmd_dma_rd_req_valid),
      .cmd_dma_rd_req_ready(cmd_dma_rd_req_ready),
      .cmd_dma_rd_req(cmd_dma_rd_req),
      .dma_cmd_rd_rsp_valid(dma_cmd_rd_rsp_valid),
      .cmd_dma_rd_rsp_ready(cmd_dma_rd_rsp_ready),
      .dma_cmd_rd_rsp(dma_cmd_rd_rsp),
      .cmd_dma_wr_req_valid(WRITES && FETCHES && cmd_dma_wr_req_valid),
      .cmd_dma_wr_req_ready(cmd_dma_wr_req_ready),
      .cmd_dma_wr_req(cmd_dma_wr_req),
      .dma_cmd_wr_rsp_valid(dma_cmd_wr_rsp_valid),
      .cmd_dma_wr_rsp_ready(cmd_dma_wr_rsp_ready),
      .dma_cmd_wr_rsp(dma_cmd_wr_rsp),
      .cmd_load_job_valid(READS && cmd_load_job_valid),
      .load_cmd_job_ready(load_cmd_job_ready),
      .cmd_load_job(cmd_load_job),
      .load_cmd_done_valid(load_cmd_done_valid),
      .cmd_load_done_ready(cmd_load_done_ready),
      .load_cmd_done(load_cmd_done),
      .cmd_store_job_valid(WRITES && cmd_store_job_valid),
      .store_cmd_job_ready(store_cmd_job_ready),
      .cmd_store_job(cmd_store_job),
      .store_cmd_done_valid(store_cmd_done_valid),
      .cmd_store_done_ready(cmd_store_done_ready),
      .store_cmd_done(store_cmd_done),
      .dma_wr_spm_req_valid(dma_wr_spm_req_valid),
      .spm_dma_wr_req_ready(spm_dma_wr_req_ready),
      .spm_dma_wr_grant(spm_dma_wr_grant),
      .dma_wr_spm_req(dma_wr_spm_req),
      .dma_wr_spm_req_word_en(dma_wr_spm_req_word_en),
      .dma_wr_spm_req_wdata(dma_wr_spm_req_wdata),
      .dma_wr_spm_req_wmask(dma_wr_spm_req_wmask),
      .dma_rd_spm_req_valid(dma_rd_spm_req_valid),
      .spm_dma_rd_req_ready(spm_dma_rd_req_ready),
      .dma_rd_spm_req(dma_rd_spm_req),
      .dma_rd_spm_req_word_en(dma_rd_spm_req_word_en),
      .spm_dma_rd_rsp_valid(spm_dma_rd_rsp_valid),
      .spm_dma_rd_rsp_rdata(spm_dma_rd_rsp_rdata),
      .dma_busy(dma_busy),
      .dma_pwr_outstanding(dma_pwr_outstanding)
  );

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire = m_axi_rvalid && m_axi_rready;
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign b_fire = m_axi_bvalid && m_axi_bready;

  // Read data
  // Each ID answers its bursts in order with exactly len + 1 beats. The two IDs may interleave
  // beat by beat, which AXI allows.
  assign r_side = r_id_cmd;
  assign m_axi_rvalid = r_offer && (reads_out_q[r_side] != '0);
  assign m_axi_rid = r_side ? AXI_ID_CMD : AXI_ID_JOB;
  assign m_axi_rlast = (read_beat_q[r_side] == read_len_q[r_side][0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < 2; id++) begin
        reads_out_q[id] <= '0;
        read_beat_q[id] <= '0;
        for (int i = 0; i < DEPTH; i++) begin
          read_len_q[id][i] <= '0;
        end
      end
    end else begin
      for (int id = 0; id < 2; id++) begin
        logic push;
        logic pop;
        push = ar_fire && (m_axi_arid == (id == 1 ? AXI_ID_CMD : AXI_ID_JOB));
        pop  = r_fire && m_axi_rlast && (r_side == 1'(id));
        reads_out_q[id] <= reads_out_q[id] + push - pop;
        if (r_fire && (r_side == 1'(id))) begin
          read_beat_q[id] <= m_axi_rlast ? '0 : read_beat_q[id] + 1'b1;
        end
        for (int i = 0; i < DEPTH; i++) begin
          if (pop) begin
            if (push && (i == int'(reads_out_q[id]) - 1)) begin
              read_len_q[id][i] <= m_axi_arlen;
            end else if (i < DEPTH - 1) begin
              read_len_q[id][i] <= read_len_q[id][i+1];
            end
          end else if (push && (i == int'(reads_out_q[id]))) begin
            read_len_q[id][i] <= m_axi_arlen;
          end
        end
      end
    end
  end

  // Writes
  // A B response goes back in address order, and only once the burst's last W beat is in.
  assign m_axi_bvalid = b_offer && (writes_data_done_q != '0);
  assign m_axi_bid = write_id_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_out_q <= '0;
      writes_data_done_q <= '0;
      for (int i = 0; i < DEPTH; i++) begin
        write_id_q[i]  <= '0;
        write_len_q[i] <= '0;
      end
    end else begin
      writes_out_q <= writes_out_q + aw_fire - b_fire;
      writes_data_done_q <= writes_data_done_q + (w_fire && m_axi_wlast) - b_fire;
      for (int i = 0; i < DEPTH; i++) begin
        if (b_fire) begin
          if (aw_fire && (i == int'(writes_out_q) - 1)) begin
            write_id_q[i]  <= m_axi_awid;
            write_len_q[i] <= m_axi_awlen;
          end else if (i < DEPTH - 1) begin
            write_id_q[i]  <= write_id_q[i+1];
            write_len_q[i] <= write_len_q[i+1];
          end
        end else if (aw_fire && (i == int'(writes_out_q))) begin
          write_id_q[i]  <= m_axi_awid;
          write_len_q[i] <= m_axi_awlen;
        end
      end
    end
  end

  // Scratchpad ports: a two-entry queue each, with a registered ready that may also stay low.
  // A head is granted at will from the cycle after its push, the grant pulse follows a cycle
  // later and read data SPM_RD_LATENCY cycles after the grant.
  assign spm_wr_grant = (spm_wr_queued_q != '0) && spm_wr_grant_offer;
  assign spm_rd_grant = (spm_rd_queued_q != '0) && spm_rd_grant_offer;
  assign spm_wr_queued = spm_wr_queued_q - 2'(spm_wr_grant) +
      2'(dma_wr_spm_req_valid && spm_dma_wr_req_ready);
  assign spm_rd_queued = spm_rd_queued_q - 2'(spm_rd_grant) +
      2'(dma_rd_spm_req_valid && spm_dma_rd_req_ready);
  assign spm_dma_rd_rsp_valid = spm_reads_q[SPM_RD_LATENCY-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spm_wr_queued_q <= '0;
      spm_rd_queued_q <= '0;
      spm_dma_wr_req_ready <= 1'b0;
      spm_dma_rd_req_ready <= 1'b0;
      spm_dma_wr_grant <= 1'b0;
      spm_reads_q <= '0;
    end else begin
      spm_wr_queued_q <= spm_wr_queued;
      spm_rd_queued_q <= spm_rd_queued;
      spm_dma_wr_req_ready <= (spm_wr_queued < 2'd2) && spm_wr_ready_offer;
      spm_dma_rd_req_ready <= (spm_rd_queued < 2'd2) && spm_rd_ready_offer;
      spm_dma_wr_grant <= spm_wr_grant;
      spm_reads_q <= {spm_reads_q[SPM_RD_LATENCY-2:0], spm_rd_grant};
    end
  end

  // One job per engine at a time, so a done belongs to every burst issued since the job began
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_busy_q <= 1'b0;
      store_busy_q <= 1'b0;
      load_burst_seen_q <= 1'b0;
      store_burst_seen_q <= 1'b0;
    end else begin
      if (ar_fire && (m_axi_arid == AXI_ID_JOB)) begin
        load_burst_seen_q <= 1'b1;
      end
      if (aw_fire && (m_axi_awid == AXI_ID_JOB)) begin
        store_burst_seen_q <= 1'b1;
      end
      if (cmd_load_job_valid && load_cmd_job_ready) begin
        load_busy_q <= 1'b1;
        load_burst_seen_q <= 1'b0;
      end else if (load_cmd_done_valid && cmd_load_done_ready) begin
        load_busy_q <= 1'b0;
      end
      if (cmd_store_job_valid && store_cmd_job_ready) begin
        store_busy_q <= 1'b1;
        store_burst_seen_q <= 1'b0;
      end else if (store_cmd_done_valid && cmd_store_done_ready) begin
        store_busy_q <= 1'b0;
      end
    end
  end

  // Assumptions
  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  function automatic logic small_job(job_t job);
    dma_body_t body;
    body = dma_body_t'(job.desc.body);
    return (body.count1 <= COUNT_MAX) && (body.count2 <= COUNT_MAX) &&
        (body.count3 <= COUNT_MAX) && (body.row_len <= ROW_MAX) && !body.transpose &&
        (body.pack == PACK_NONE);
  endfunction

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (!READS) begin
      assume (!cmd_load_job_valid && !cmd_dma_rd_req_valid);
    end
    if (!WRITES) begin
      assume (!cmd_store_job_valid && !cmd_dma_wr_req_valid);
    end
    if (!FETCHES) begin
      assume (!cmd_dma_rd_req_valid && !cmd_dma_wr_req_valid);
    end
    if (cmd_load_job_valid) begin
      assume (!load_busy_q && small_job(cmd_load_job));
    end
    if (cmd_store_job_valid) begin
      assume (!store_busy_q && small_job(cmd_store_job));
    end
    if (m_axi_bvalid) begin
      assume (m_axi_bresp == AXI_RESP_OKAY || m_axi_bresp == AXI_RESP_SLVERR ||
              m_axi_bresp == AXI_RESP_DECERR);
    end
  end

  // Reachability of a finished job with bursts
  always_ff @(posedge clk) begin
    if (rst_n) begin
      load_done_with_bursts : cover (load_cmd_done_valid && load_burst_seen_q);
      store_done_with_bursts : cover (store_cmd_done_valid && store_burst_seen_q);
    end
  end

endmodule
