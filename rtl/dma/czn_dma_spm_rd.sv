// Store data from the scratchpad read port
//
// We read every aligned word of each source row. The read port never
// refuses data, so a request goes out only against a free slot in the
// response FIFO. On the wide port a word of the scale store is read as two
// one-word requests and the halves are joined again on return. The time from
// push to data varies, so each pushed read leaves its tag in a small queue that
// the data pops in push order. Rows of a failed job are not read at all: once
// every earlier read has returned, their words go into the response FIFO as
// zeros, so the data path still sees every word it expects.
module czn_dma_spm_rd
  import czn_pkg::*;
  import czn_dma_pkg::*;
#(
    parameter int unsigned WORDS = 1,
    parameter int unsigned RSP_DEPTH = 8
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic      [ (1<<DMA_SLOT_W)-1:0] slot_failed,
    input  logic                             row_in_valid,
    output logic                             row_in_ready,
    input  dma_row_t                         row_in,
    output logic                             row_out_valid,
    input  logic                             row_out_ready,
    output dma_row_t                         row_out,
    output logic                             dma_rd_spm_req_valid,
    input  logic                             spm_dma_rd_req_ready,
    output spm_cmd_t                         dma_rd_spm_req,
    output logic      [           WORDS-1:0] dma_rd_spm_req_word_en,
    input  logic                             spm_dma_rd_rsp_valid,
    input  spm_word_t [           WORDS-1:0] spm_dma_rd_rsp_rdata,
    output logic                             word_valid,
    input  logic                             word_ready,
    output logic      [WORDS*SPM_WORD_W-1:0] word_data
);

  localparam int unsigned WORD_SHIFT = $clog2(SPM_WORD_BYTES);
  localparam int unsigned DATA_W = WORDS * SPM_WORD_W;
  localparam int unsigned CREDIT_W = $clog2(RSP_DEPTH + 1);

  // Two reads in the scratchpad's queue and four between grant and data
  localparam int unsigned TAG_DEPTH = 8;

  typedef struct packed {
    logic split;
    logic upper;
  } read_tag_t;

  typedef struct packed {
    spm_cmd_t         cmd;
    logic [WORDS-1:0] word_en;
    logic             split;
    logic             upper;
  } request_t;

  logic row_valid_q;
  spm_waddr_t addr_q;
  logic [DMA_BYTES_W-1:0] words_left_q;
  logic [DMA_SLOT_W-1:0] slot_q;
  logic skip;
  logic skip_issue;
  logic part_q;
  logic split;
  logic issue;
  logic word_final;
  logic row_final;
  logic row_take;
  logic [CREDIT_W-1:0] credits_q;
  logic credit_take;
  logic credit_return;
  logic push;
  logic tag_push_ready;
  logic tag_valid;
  read_tag_t rsp_tag;
  logic [SPM_WORD_W-1:0] lower_q;
  logic fifo_push;
  logic [DATA_W-1:0] fifo_data;
  logic fifo_push_ready;
  logic next_valid;
  logic next_ready;
  request_t next_request;
  logic request_valid;
  request_t request;
  logic reads_returned;

  // Read issue
  // A split read that has sent its lower half finishes before skipping starts
  assign skip = slot_failed[slot_q] && !part_q;
  assign split = (WORDS > 1) && addr_q[SPM_WADDR_W-1] && !skip;
  assign word_final = !split || part_q;
  assign credit_take = issue && (!split || !part_q);
  assign next_valid = row_valid_q && !skip && ((credits_q != '0) || (split && part_q));

  // A skipped word waits until every earlier read has returned, so its zeros
  // enter the response FIFO behind their data
  assign reads_returned = next_ready && !request_valid && !tag_valid;
  assign skip_issue = row_valid_q && skip && (credits_q != '0) && reads_returned;
  assign issue = (next_valid && next_ready) || skip_issue;
  assign row_final = issue && word_final && (words_left_q == DMA_BYTES_W'(1));
  assign row_in_ready = row_out_ready && (!row_valid_q || row_final);
  assign row_out_valid = row_in_valid && (!row_valid_q || row_final);
  assign row_out = row_in;
  assign row_take = row_in_valid && row_in_ready;

  always_comb begin
    next_request.cmd.write = 1'b0;
    next_request.cmd.addr = split ? (addr_q | spm_waddr_t'(part_q)) : addr_q;
    next_request.word_en = split ? WORDS'(1) : '1;
    next_request.split = split;
    next_request.upper = part_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_q <= 1'b0;
      part_q <= 1'b0;
      credits_q <= CREDIT_W'(RSP_DEPTH);
    end else begin
      if (row_take) begin
        row_valid_q <= 1'b1;
      end else if (row_final) begin
        row_valid_q <= 1'b0;
      end
      if (issue) begin
        part_q <= split && !part_q;
      end
      credits_q <= credits_q - CREDIT_W'(credit_take) + CREDIT_W'(credit_return);
    end
  end

  always_ff @(posedge clk) begin
    if (row_take) begin
      addr_q <= spm_waddr_t'(row_in.addr >> WORD_SHIFT) & ~spm_waddr_t'(WORDS - 1);
      words_left_q <= row_in.words;
      slot_q <= row_in.slot;
    end else if (issue && word_final) begin
      addr_q <= addr_q + spm_waddr_t'(WORDS);
      words_left_q <= words_left_q - 1'b1;
    end
  end

  // Request slice
  czn_skid #(
      .WIDTH($bits(request_t))
  ) u_request (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (next_valid),
      .in_ready (next_ready),
      .in_data  (next_request),
      .out_valid(request_valid),
      .out_ready(spm_dma_rd_req_ready),
      .out_data (request)
  );

  assign dma_rd_spm_req_valid = request_valid;
  assign dma_rd_spm_req = request.cmd;
  assign dma_rd_spm_req_word_en = request.word_en;
  assign push = request_valid && spm_dma_rd_req_ready;

  // Tags of pushed reads, popped by their data
  // The queue holds every read the scratchpad can have, so it never refuses a push.
  czn_fifo #(
      .WIDTH($bits(read_tag_t)),
      .DEPTH(TAG_DEPTH)
  ) u_tag_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push),
      .push_ready(tag_push_ready),
      .push_data ({request.split, request.upper}),
      .pop_valid (tag_valid),
      .pop_ready (spm_dma_rd_rsp_valid),
      .pop_data  (rsp_tag),
      .level     ()
  );

  // Join halves
  always_ff @(posedge clk) begin
    if (spm_dma_rd_rsp_valid && rsp_tag.split && !rsp_tag.upper) begin
      lower_q <= spm_dma_rd_rsp_rdata[0];
    end
  end

  assign fifo_push = skip_issue || (spm_dma_rd_rsp_valid && (!rsp_tag.split || rsp_tag.upper));
  always_comb begin
    fifo_data = spm_dma_rd_rsp_rdata;
    if (skip_issue) begin
      fifo_data = '0;
    end else if (rsp_tag.split) begin
      fifo_data = DATA_W'({spm_dma_rd_rsp_rdata[0], lower_q});
    end
  end

  czn_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(RSP_DEPTH)
  ) u_rsp_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fifo_push),
      .push_ready(fifo_push_ready),
      .push_data (fifo_data),
      .pop_valid (word_valid),
      .pop_ready (word_ready),
      .pop_data  (word_data),
      .level     ()
  );

  assign credit_return = word_valid && word_ready;

endmodule
