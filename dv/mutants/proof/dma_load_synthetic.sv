// Load engine against its row 11 mutant, which lets read data into synthetic beats
module dma_load_synthetic_env
  import czn_pkg::*;
#(
    parameter czn_build_e  BUILD      = CZN_BUILD_SMALL,
    parameter bit          SMALL_JOBS = 1'b0,
    parameter int unsigned REACH      = 0
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    job_valid,
    input job_t                                    job,
    input logic                                    done_ready,
    input logic                                    ar_ready,
    input logic                                    r_valid,
    input logic      [build_axi_data_w(BUILD)-1:0] r_data,
    input axi_resp_e                               r_resp,
    input logic                                    spm_dma_wr_req_ready,
    input logic                                    spm_dma_wr_grant
);

  localparam int unsigned WORDS = build_wide_port_words(BUILD);
  localparam int unsigned ADDR_W = AXI_ADDR_W;

  typedef struct packed {
    logic job_ready;
    logic done_valid;
    logic ar_valid;
    logic r_ready;
    logic req_valid;
    logic busy;
  } control_t;

  typedef struct packed {
    spm_cmd_t              cmd;
    logic [WORDS-1:0]      word_en;
    spm_word_t [WORDS-1:0] wdata;
    spm_mask_t [WORDS-1:0] wmask;
  } request_t;

  typedef struct packed {
    logic [ADDR_W-1:0]    addr;
    logic [AXI_LEN_W-1:0] len;
  } read_t;

  control_t original_control;
  control_t mutant_control;
  read_t original_read;
  read_t mutant_read;
  request_t original_request;
  request_t mutant_request;
  job_done_t original_done;
  job_done_t mutant_done;
  logic started;
  logic dropped_q;
  logic poisoned_offer;
  logic words_differ;
  dma_body_t body;

  czn_dma_load #(
      .BUILD(BUILD)
  ) u_original (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .job_valid             (job_valid),
      .job_ready             (original_control.job_ready),
      .job                   (job),
      .done_valid            (original_control.done_valid),
      .done_ready            (done_ready),
      .done                  (original_done),
      .ar_valid              (original_control.ar_valid),
      .ar_ready              (ar_ready),
      .ar_addr               (original_read.addr),
      .ar_len                (original_read.len),
      .r_valid               (r_valid),
      .r_ready               (original_control.r_ready),
      .r_data                (r_data),
      .r_resp                (r_resp),
      .dma_wr_spm_req_valid  (original_control.req_valid),
      .spm_dma_wr_req_ready  (spm_dma_wr_req_ready),
      .spm_dma_wr_grant      (spm_dma_wr_grant),
      .dma_wr_spm_req        (original_request.cmd),
      .dma_wr_spm_req_word_en(original_request.word_en),
      .dma_wr_spm_req_wdata  (original_request.wdata),
      .dma_wr_spm_req_wmask  (original_request.wmask),
      .busy                  (original_control.busy)
  );

  czn_dma_load_row11 #(
      .BUILD(BUILD)
  ) u_mutant (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .job_valid             (job_valid),
      .job_ready             (mutant_control.job_ready),
      .job                   (job),
      .done_valid            (mutant_control.done_valid),
      .done_ready            (done_ready),
      .done                  (mutant_done),
      .ar_valid              (mutant_control.ar_valid),
      .ar_ready              (ar_ready),
      .ar_addr               (mutant_read.addr),
      .ar_len                (mutant_read.len),
      .r_valid               (r_valid),
      .r_ready               (mutant_control.r_ready),
      .r_data                (r_data),
      .r_resp                (r_resp),
      .dma_wr_spm_req_valid  (mutant_control.req_valid),
      .spm_dma_wr_req_ready  (spm_dma_wr_req_ready),
      .spm_dma_wr_grant      (spm_dma_wr_grant),
      .dma_wr_spm_req        (mutant_request.cmd),
      .dma_wr_spm_req_word_en(mutant_request.word_en),
      .dma_wr_spm_req_wdata  (mutant_request.wdata),
      .dma_wr_spm_req_wmask  (mutant_request.wmask),
      .busy                  (mutant_control.busy)
  );

  // A poisoned word whose data differs between the two, at the write port's input
  assign poisoned_offer = u_original.word_valid && u_original.word_poison;
  assign words_differ   = u_original.word_data != u_mutant.word_data;

  always_ff @(posedge clk) begin
    if (!started) begin
      dropped_q <= 1'b0;
    end else if (poisoned_offer && words_differ && u_original.word_ready) begin
      dropped_q <= 1'b1;
    end
  end

  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  assign body = dma_body_t'(job.desc.body);

  always_comb begin
    if (!started) assume (!rst_n);

    // Short jobs in the first two DRAM pages, so that a row may cross a 4 KiB boundary
    if (SMALL_JOBS) begin
      assume (body.count1 <= 16'd4 && body.count2 <= 16'd2 && body.count3 == 16'd1);
      assume (body.row_len <= 24'd64);
      assume (body.dram_addr < 40'h2000 && body.dram_stride1 < 32'h1000);
      assume (body.dram_stride2 < 32'h1000);
      assume (body.spm_addr < 24'h2000 && body.spm_stride1 < 24'h1000);
      assume (body.spm_stride2 < 24'h1000);
    end

    // Same ports, cycle by cycle
    if (started && (REACH == 0)) begin
      assert (original_control == mutant_control);
      assert (!original_control.ar_valid || (original_read == mutant_read));
      assert (!original_control.req_valid || (original_request == mutant_request));
      assert (!original_control.done_valid || (original_done == mutant_done));
    end

    // A reachability run asserts that its event never happens and expects that to fail
    if (REACH == 1) assert (!(poisoned_offer && words_differ));
    if (REACH == 2)
      assert (!(dropped_q && original_control.done_valid && (original_done.status == STATUS_OK)));
  end

endmodule
