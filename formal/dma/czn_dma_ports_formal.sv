// Formal harness of the DMA read and write muxes with free engines and an AXI4 subordinate
module czn_dma_ports_formal
  import czn_pkg::*;
#(
    parameter czn_build_e BUILD = CZN_BUILD_SMALL
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        m_axi_awready,
    input logic                                        m_axi_wready,
    input logic        [                          1:0] m_axi_bresp,
    input logic                                        b_offer,
    input logic                                        m_axi_arready,
    input logic                                        r_offer,
    input logic                                        r_id_cmd,
    input logic        [                          1:0] m_axi_rresp,
    input logic                                        load_ar_valid,
    input logic        [               AXI_ADDR_W-1:0] load_ar_addr,
    input logic        [                AXI_LEN_W-1:0] load_ar_len,
    input logic                                        load_r_ready,
    input logic                                        store_aw_valid,
    input logic        [               AXI_ADDR_W-1:0] store_aw_addr,
    input logic        [                AXI_LEN_W-1:0] store_aw_len,
    input logic                                        store_w_valid,
    input logic        [  build_axi_data_w(BUILD)-1:0] store_w_data,
    input logic        [build_axi_data_w(BUILD)/8-1:0] store_w_strb,
    input logic                                        store_w_last,
    input logic                                        store_b_ready,
    input logic                                        cmd_dma_rd_req_valid,
    input cmd_rd_req_t                                 cmd_dma_rd_req,
    input logic                                        cmd_dma_rd_rsp_ready,
    input logic                                        cmd_dma_wr_req_valid,
    input cmd_wr_req_t                                 cmd_dma_wr_req,
    input logic                                        cmd_dma_wr_rsp_ready,
    input logic        [  build_axi_data_w(BUILD)-1:0] m_axi_rdata
);

  localparam int unsigned OUT_W = 5;
  localparam int unsigned DEPTH = 2 * AXI_MAX_OUTSTANDING;
  localparam int unsigned AR_ID_TOP = AXI_ID_W + AXI_ADDR_W + AXI_LEN_W - 1;

  // Mux ports
  logic [AXI_ID_W-1:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [AXI_LEN_W-1:0] m_axi_awlen;
  logic m_axi_awvalid;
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
  logic cmd_dma_rd_req_ready;
  logic dma_cmd_rd_rsp_valid;
  cmd_rd_rsp_t dma_cmd_rd_rsp;
  logic cmd_dma_wr_req_ready;
  logic dma_cmd_wr_rsp_valid;
  cmd_wr_rsp_t dma_cmd_wr_rsp;
  logic rd_outstanding;
  logic wr_outstanding;

  /* verilator lint_off UNUSEDSIGNAL */
  logic load_ar_ready;
  logic load_r_valid;
  logic [build_axi_data_w(BUILD)-1:0] load_r_data;
  axi_resp_e load_r_resp;
  logic store_aw_ready;
  logic store_w_ready;
  logic store_b_valid;
  axi_resp_e store_b_resp;
  logic [build_axi_data_w(BUILD)-1:0] m_axi_wdata;
  logic [build_axi_data_w(BUILD)/8-1:0] m_axi_wstrb;
  /* verilator lint_on UNUSEDSIGNAL */

  // Subordinate state
  logic started_q;
  logic [AXI_LEN_W-1:0] read_len_q[2][DEPTH];
  logic [OUT_W:0] reads_out_q[2];
  logic [AXI_LEN_W-1:0] read_beat_q[2];
  logic [AXI_ID_W-1:0] write_id_q[DEPTH];
  logic [OUT_W:0] writes_out_q;
  logic [OUT_W:0] writes_data_done_q;
  logic r_side;
  logic ar_fire;
  logic r_fire;
  logic aw_fire;
  logic w_fire;
  logic b_fire;

  czn_dma_rd_mux #(
      .BUILD(BUILD)
  ) u_rd_mux (
      .clk                 (clk),
      .rst_n               (rst_n),
      .load_ar_valid       (load_ar_valid),
      .load_ar_ready       (load_ar_ready),
      .load_ar_addr        (load_ar_addr),
      .load_ar_len         (load_ar_len),
      .load_r_valid        (load_r_valid),
      .load_r_ready        (load_r_ready),
      .load_r_data         (load_r_data),
      .load_r_resp         (load_r_resp),
      .cmd_dma_rd_req_valid(cmd_dma_rd_req_valid),
      .cmd_dma_rd_req_ready(cmd_dma_rd_req_ready),
      .cmd_dma_rd_req      (cmd_dma_rd_req),
      .dma_cmd_rd_rsp_valid(dma_cmd_rd_rsp_valid),
      .cmd_dma_rd_rsp_ready(cmd_dma_rd_rsp_ready),
      .dma_cmd_rd_rsp      (dma_cmd_rd_rsp),
      .m_axi_arid          (m_axi_arid),
      .m_axi_araddr        (m_axi_araddr),
      .m_axi_arlen         (m_axi_arlen),
      .m_axi_arvalid       (m_axi_arvalid),
      .m_axi_arready       (m_axi_arready),
      .m_axi_rid           (m_axi_rid),
      .m_axi_rdata         (m_axi_rdata),
      .m_axi_rresp         (m_axi_rresp),
      .m_axi_rlast         (m_axi_rlast),
      .m_axi_rvalid        (m_axi_rvalid),
      .m_axi_rready        (m_axi_rready),
      .outstanding         (rd_outstanding)
  );

  czn_dma_wr_mux #(
      .BUILD(BUILD)
  ) u_wr_mux (
      .clk                 (clk),
      .rst_n               (rst_n),
      .store_aw_valid      (store_aw_valid),
      .store_aw_ready      (store_aw_ready),
      .store_aw_addr       (store_aw_addr),
      .store_aw_len        (store_aw_len),
      .store_w_valid       (store_w_valid),
      .store_w_ready       (store_w_ready),
      .store_w_data        (store_w_data),
      .store_w_strb        (store_w_strb),
      .store_w_last        (store_w_last),
      .store_b_valid       (store_b_valid),
      .store_b_ready       (store_b_ready),
      .store_b_resp        (store_b_resp),
      .cmd_dma_wr_req_valid(cmd_dma_wr_req_valid),
      .cmd_dma_wr_req_ready(cmd_dma_wr_req_ready),
      .cmd_dma_wr_req      (cmd_dma_wr_req),
      .dma_cmd_wr_rsp_valid(dma_cmd_wr_rsp_valid),
      .cmd_dma_wr_rsp_ready(cmd_dma_wr_rsp_ready),
      .dma_cmd_wr_rsp      (dma_cmd_wr_rsp),
      .m_axi_awid          (m_axi_awid),
      .m_axi_awaddr        (m_axi_awaddr),
      .m_axi_awlen         (m_axi_awlen),
      .m_axi_awvalid       (m_axi_awvalid),
      .m_axi_awready       (m_axi_awready),
      .m_axi_wdata         (m_axi_wdata),
      .m_axi_wstrb         (m_axi_wstrb),
      .m_axi_wlast         (m_axi_wlast),
      .m_axi_wvalid        (m_axi_wvalid),
      .m_axi_wready        (m_axi_wready),
      .m_axi_bid           (m_axi_bid),
      .m_axi_bresp         (m_axi_bresp),
      .m_axi_bvalid        (m_axi_bvalid),
      .m_axi_bready        (m_axi_bready),
      .outstanding         (wr_outstanding)
  );

  // Port checks of the whole DMA, with the engine sides of the muxes free and no jobs
  czn_dma_chk #(
      .BUILD(BUILD)
  ) u_dma_chk (
      .clk                 (clk),
      .rst_n               (rst_n),
      .m_axi_awid          (m_axi_awid),
      .m_axi_awaddr        (m_axi_awaddr),
      .m_axi_awlen         (m_axi_awlen),
      .m_axi_awvalid       (m_axi_awvalid),
      .m_axi_awready       (m_axi_awready),
      .m_axi_wlast         (m_axi_wlast),
      .m_axi_wvalid        (m_axi_wvalid),
      .m_axi_wready        (m_axi_wready),
      .m_axi_bid           (m_axi_bid),
      .m_axi_bvalid        (m_axi_bvalid),
      .m_axi_bready        (m_axi_bready),
      .m_axi_arid          (m_axi_arid),
      .m_axi_araddr        (m_axi_araddr),
      .m_axi_arlen         (m_axi_arlen),
      .m_axi_arvalid       (m_axi_arvalid),
      .m_axi_arready       (m_axi_arready),
      .m_axi_rid           (m_axi_rid),
      .m_axi_rlast         (m_axi_rlast),
      .m_axi_rvalid        (m_axi_rvalid),
      .m_axi_rready        (m_axi_rready),
      .cmd_dma_rd_req_ready(cmd_dma_rd_req_ready),
      .dma_cmd_rd_rsp_valid(dma_cmd_rd_rsp_valid),
      .cmd_dma_rd_rsp_ready(cmd_dma_rd_rsp_ready),
      .dma_cmd_rd_rsp      (dma_cmd_rd_rsp),
      .cmd_dma_wr_req_ready(cmd_dma_wr_req_ready),
      .dma_cmd_wr_rsp_valid(dma_cmd_wr_rsp_valid),
      .cmd_dma_wr_rsp_ready(cmd_dma_wr_rsp_ready),
      .dma_cmd_wr_rsp      (dma_cmd_wr_rsp),
      .cmd_load_job_valid  (1'b0),
      .load_cmd_job_ready  (1'b0),
      .load_cmd_done_valid (1'b0),
      .cmd_load_done_ready (1'b0),
      .load_cmd_done       ('0),
      .cmd_store_job_valid (1'b0),
      .store_cmd_job_ready (1'b0),
      .store_cmd_done_valid(1'b0),
      .cmd_store_done_ready(1'b0),
      .store_cmd_done      ('0),
      .dma_wr_spm_req_valid(1'b0),
      .spm_dma_wr_req_ready(1'b0),
      .dma_wr_spm_req      ('0),
      .dma_rd_spm_req_valid(1'b0),
      .spm_dma_rd_req_ready(1'b0),
      .dma_rd_spm_req      ('0),
      .dma_busy            (2'b00),
      .dma_pwr_outstanding (rd_outstanding || wr_outstanding)
  );

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire = m_axi_rvalid && m_axi_rready;
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign b_fire = m_axi_bvalid && m_axi_bready;

  // Read data
  // Each ID answers its bursts in order with exactly len + 1 beats, and the IDs may interleave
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
        write_id_q[i] <= '0;
      end
    end else begin
      writes_out_q <= writes_out_q + aw_fire - b_fire;
      writes_data_done_q <= writes_data_done_q + (w_fire && m_axi_wlast) - b_fire;
      for (int i = 0; i < DEPTH; i++) begin
        if (b_fire) begin
          if (aw_fire && (i == int'(writes_out_q) - 1)) begin
            write_id_q[i] <= m_axi_awid;
          end else if (i < DEPTH - 1) begin
            write_id_q[i] <= write_id_q[i+1];
          end
        end else if (aw_fire && (i == int'(writes_out_q))) begin
          write_id_q[i] <= m_axi_awid;
        end
      end
    end
  end

  // Assumptions
  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (m_axi_bvalid) begin
      assume (m_axi_bresp == AXI_RESP_OKAY || m_axi_bresp == AXI_RESP_SLVERR ||
              m_axi_bresp == AXI_RESP_DECERR);
    end
  end

  // Induction lemmas
  // Every burst counted by a mux is in its AW or AR register or outstanding on the bus, the
  // subordinate owes exactly what the checker counts, and every W burst begun on the bus but not
  // ended is either still ordered or has its last beat in the W register.
  logic [OUT_W+1:0] write_job_ids;
  logic [OUT_W+1:0] write_cmd_ids;
  logic [OUT_W+1:0] ar_held;
  logic [OUT_W+1:0] aw_held;
  logic [OUT_W+1:0] w_last_held;
  logic ids_known;

  always_comb begin
    write_job_ids = '0;
    write_cmd_ids = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (i < int'(writes_out_q)) begin
        write_job_ids = write_job_ids + (OUT_W + 2)'(write_id_q[i] == AXI_ID_JOB);
        write_cmd_ids = write_cmd_ids + (OUT_W + 2)'(write_id_q[i] == AXI_ID_CMD);
      end
    end
  end

  assign ar_held = (OUT_W + 2)'(u_rd_mux.u_ar_skid.out_valid_q) +
      (OUT_W + 2)'(u_rd_mux.u_ar_skid.skid_valid_q);
  assign aw_held = (OUT_W + 2)'(u_wr_mux.u_aw_skid.out_valid_q) +
      (OUT_W + 2)'(u_wr_mux.u_aw_skid.skid_valid_q);
  assign w_last_held = (OUT_W + 2)'(u_wr_mux.u_w_skid.out_valid_q && u_wr_mux.u_w_skid.out_data_q[0]) +
      (OUT_W + 2)'(u_wr_mux.u_w_skid.skid_valid_q && u_wr_mux.u_w_skid.skid_data_q[0]);

  // Only the two IDs of the block wait in the AR and AW registers
  function automatic logic known_id(logic [AXI_ID_W-1:0] id);
    return (id == AXI_ID_JOB) || (id == AXI_ID_CMD);
  endfunction

  assign ids_known = (!m_axi_arvalid || known_id(
      m_axi_arid
  )) && (!u_rd_mux.u_ar_skid.skid_valid_q || known_id(
      u_rd_mux.u_ar_skid.skid_data_q[AR_ID_TOP-:AXI_ID_W]
  )) && (!m_axi_awvalid || known_id(
      m_axi_awid
  )) && (!u_wr_mux.u_aw_skid.skid_valid_q || known_id(
      u_wr_mux.u_aw_skid.skid_data_q[AR_ID_TOP-:AXI_ID_W]
  ));

  always_comb begin
    if (started_q && rst_n) begin
      lemma_ids_known : assert (ids_known);
      lemma_reads_owed :
      assert ((reads_out_q[0] == u_dma_chk.reads_job_q) &&
              (reads_out_q[1] == u_dma_chk.reads_cmd_q));
      lemma_reads_counted :
      assert ((OUT_W + 2)'(u_rd_mux.count_q) ==
              (OUT_W + 2)'(u_dma_chk.reads_job_q) + (OUT_W + 2)'(u_dma_chk.reads_cmd_q) + ar_held);
      lemma_reads_room :
      assert ((u_rd_mux.count_q <= AXI_MAX_OUTSTANDING) &&
              (!u_rd_mux.u_ar_skid.skid_valid_q || u_rd_mux.u_ar_skid.out_valid_q) &&
              (!u_rd_mux.u_ar_skid.skid_valid_q || !u_rd_mux.u_ar_skid.in_ready_q));
      lemma_writes_owed :
      assert ((write_job_ids == (OUT_W + 2)'(u_dma_chk.writes_job_q)) &&
              (write_cmd_ids == (OUT_W + 2)'(u_dma_chk.writes_cmd_q)) &&
              ((OUT_W + 2)'(writes_out_q) == write_job_ids + write_cmd_ids) &&
              ((OUT_W + 2)'(writes_out_q) == (OUT_W + 2)'(u_dma_chk.w_bursts_ahead_q) +
               (OUT_W + 2)'(writes_data_done_q)));
      lemma_writes_counted :
      assert ((OUT_W + 2)'(u_wr_mux.count_q) ==
              (OUT_W + 2)'(u_dma_chk.writes_job_q) + (OUT_W + 2)'(u_dma_chk.writes_cmd_q) + aw_held);
      lemma_writes_room :
      assert ((u_wr_mux.count_q <= AXI_MAX_OUTSTANDING) &&
              (!u_wr_mux.u_aw_skid.skid_valid_q || u_wr_mux.u_aw_skid.out_valid_q) &&
              (!u_wr_mux.u_aw_skid.skid_valid_q || !u_wr_mux.u_aw_skid.in_ready_q) &&
              (!u_wr_mux.u_w_skid.skid_valid_q || u_wr_mux.u_w_skid.out_valid_q) &&
              (!u_wr_mux.u_w_skid.skid_valid_q || !u_wr_mux.u_w_skid.in_ready_q));
      lemma_w_ordered :
      assert ((OUT_W + 2)'(u_dma_chk.w_bursts_ahead_q) ==
              (OUT_W + 2)'(u_wr_mux.order_level_q) + w_last_held);
    end
  end

  // Reachability of the outstanding limit in each direction
  always_ff @(posedge clk) begin
    if (rst_n) begin
      reads_at_limit :
      cover ((reads_out_q[0] + reads_out_q[1]) == (OUT_W + 1)'(AXI_MAX_OUTSTANDING));
      writes_at_limit : cover (writes_out_q == (OUT_W + 1)'(AXI_MAX_OUTSTANDING));
    end
  end

endmodule
