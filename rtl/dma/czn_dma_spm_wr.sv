// Load data to the scratchpad write port
//
// One aligned word of the data path is one request of WORDS scratchpad words.
// The scale store takes one word per request, so on the wide port a word
// there is split into its two halves. Poisoned words of a failed job are
// dropped without a request. Requests leave through a register slice, so the
// port is driven from flops and the port's ready only reloads the slice. A job
// is done on the grant pulse of its last write, which we find by keeping each
// pushed request's job_last and slot in a small queue popped by the pulses.
module czn_dma_spm_wr
  import czn_pkg::*;
  import czn_dma_pkg::*;
#(
    parameter int unsigned WORDS = 1
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 word_valid,
    output logic                                 word_ready,
    input  logic      [          DMA_ADDR_W-1:0] word_addr,
    input  logic      [    WORDS*SPM_WORD_W-1:0] word_data,
    input  logic      [WORDS*SPM_WORD_BYTES-1:0] word_mask,
    input  logic                                 word_job_last,
    input  logic                                 word_poison,
    input  logic      [          DMA_SLOT_W-1:0] word_slot,
    output logic                                 dma_wr_spm_req_valid,
    input  logic                                 spm_dma_wr_req_ready,
    input  logic                                 spm_dma_wr_grant,
    output spm_cmd_t                             dma_wr_spm_req,
    output logic      [               WORDS-1:0] dma_wr_spm_req_word_en,
    output spm_word_t [               WORDS-1:0] dma_wr_spm_req_wdata,
    output spm_mask_t [               WORDS-1:0] dma_wr_spm_req_wmask,
    output logic                                 job_done_valid,
    output logic      [          DMA_SLOT_W-1:0] job_done_slot
);

  localparam int unsigned WORD_SHIFT = $clog2(SPM_WORD_BYTES);
  // Two in the scratchpad's queue and one granted with its pulse still to come
  localparam int unsigned GRANT_DEPTH = 4;

  typedef struct packed {
    spm_cmd_t              cmd;
    logic [WORDS-1:0]      word_en;
    spm_word_t [WORDS-1:0] wdata;
    spm_mask_t [WORDS-1:0] wmask;
    logic                  job_last;
    logic [DMA_SLOT_W-1:0] slot;
  } request_t;

  logic part_q;
  spm_waddr_t word_base;
  logic scale_space;
  logic split;
  logic part;
  logic final_part;
  logic [WORDS-1:0] word_used;
  logic drop;
  logic drop_fire;
  logic all_granted;
  logic next_valid;
  logic next_ready;
  logic next_fire;
  request_t next_request;
  logic request_valid;
  logic push;
  request_t request;
  logic grant_push_ready;
  logic waiting_valid;
  logic waiting_job_last;
  logic [DMA_SLOT_W-1:0] waiting_slot;
  logic grant_done;

  assign word_base   = spm_waddr_t'(word_addr >> WORD_SHIFT);
  assign scale_space = word_base[SPM_WADDR_W-1];
  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      word_used[word] = |word_mask[word*SPM_WORD_BYTES+:SPM_WORD_BYTES];
    end
  end
  assign drop = word_poison;

  // One request, or one per used half in the scale store
  assign split = (WORDS > 1) && scale_space;
  assign part = part_q || (split && !word_used[0]);
  assign final_part = !split || part || !word_used[WORDS-1];

  // A dropped word waits until every earlier request has had its grant pulse, so the done
  // of a failed job's last word never comes ahead of its writes.
  assign all_granted = next_ready && !request_valid && !waiting_valid;
  assign drop_fire = word_valid && drop && all_granted;
  assign next_valid = word_valid && !drop;
  assign next_fire = next_valid && next_ready;
  assign word_ready = drop ? all_granted : (next_ready && final_part);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_q <= 1'b0;
    end else if (next_fire) begin
      part_q <= !final_part;
    end
  end

  // Request fields
  always_comb begin
    next_request.cmd.write = 1'b1;
    next_request.cmd.addr  = word_base;
    next_request.word_en   = word_used;
    for (int word = 0; word < WORDS; word++) begin
      next_request.wdata[word] = word_data[word*SPM_WORD_W+:SPM_WORD_W];
      next_request.wmask[word] = word_mask[word*SPM_WORD_BYTES+:SPM_WORD_BYTES];
    end
    if (split) begin
      next_request.cmd.addr = word_base | spm_waddr_t'(part);
      next_request.word_en  = WORDS'(1);
      if (part) begin
        next_request.wdata[0] = word_data[(WORDS-1)*SPM_WORD_W+:SPM_WORD_W];
        next_request.wmask[0] = word_mask[(WORDS-1)*SPM_WORD_BYTES+:SPM_WORD_BYTES];
      end
    end
    next_request.job_last = word_job_last && final_part;
    next_request.slot = word_slot;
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
      .out_ready(spm_dma_wr_req_ready),
      .out_data (request)
  );

  assign dma_wr_spm_req_valid = request_valid;
  assign dma_wr_spm_req = request.cmd;
  assign dma_wr_spm_req_word_en = request.word_en;
  assign dma_wr_spm_req_wdata = request.wdata;
  assign dma_wr_spm_req_wmask = request.wmask;
  assign push = request_valid && spm_dma_wr_req_ready;

  // Pushed writes awaiting their grant pulse
  // The queue holds every write the scratchpad can have, so it never refuses a push.
  czn_fifo #(
      .WIDTH(1 + DMA_SLOT_W),
      .DEPTH(GRANT_DEPTH)
  ) u_grant_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push),
      .push_ready(grant_push_ready),
      .push_data ({request.job_last, request.slot}),
      .pop_valid (waiting_valid),
      .pop_ready (spm_dma_wr_grant),
      .pop_data  ({waiting_job_last, waiting_slot}),
      .level     ()
  );

  assign grant_done = spm_dma_wr_grant && waiting_valid && waiting_job_last;

  // Job done on the grant pulse of its last write, or when its dropped last word is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_done_valid <= 1'b0;
    end else begin
      job_done_valid <= (drop_fire && word_job_last) || grant_done;
    end
  end

  always_ff @(posedge clk) begin
    if (drop_fire) begin
      job_done_slot <= word_slot;
    end else if (grant_done) begin
      job_done_slot <= waiting_slot;
    end
  end

endmodule
