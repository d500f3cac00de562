// Load data to the scratchpad write port
//
// One aligned word of the data path is one request of WORDS scratchpad words.
// The scale store takes one word per request, so on the wide port a word
// there is split into its two halves. Poisoned words of a failed job are
// dropped without a request.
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
    output spm_cmd_t                             dma_wr_spm_req,
    output logic      [               WORDS-1:0] dma_wr_spm_req_word_en,
    output spm_word_t [               WORDS-1:0] dma_wr_spm_req_wdata,
    output spm_mask_t [               WORDS-1:0] dma_wr_spm_req_wmask,
    output logic                                 job_done_valid,
    output logic      [          DMA_SLOT_W-1:0] job_done_slot
);

  localparam int unsigned WORD_SHIFT = $clog2(SPM_WORD_BYTES);

  logic req_valid_q;
  logic [1:0] part_q;
  logic split_q;
  spm_waddr_t base_q;
  logic [WORDS*SPM_WORD_W-1:0] data_q;
  logic [WORDS*SPM_WORD_BYTES-1:0] mask_q;
  logic job_last_q;
  logic [DMA_SLOT_W-1:0] slot_q;
  logic grant;
  logic final_part;
  logic take;
  spm_waddr_t word_base;
  logic scale_space;
  logic [WORDS-1:0] word_used;
  logic [WORDS-1:0] used_q;
  logic drop;

  assign word_base   = spm_waddr_t'(word_addr >> WORD_SHIFT);
  assign scale_space = word_base[SPM_WADDR_W-1];
  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      word_used[word] = |word_mask[word*SPM_WORD_BYTES+:SPM_WORD_BYTES];
    end
  end
  assign drop = word_poison;

  // One request, or one per used half in the scale store
  assign grant = req_valid_q && spm_dma_wr_req_ready;
  assign final_part = !split_q || (part_q == 2'd1) || !used_q[WORDS-1];
  assign take = word_valid && word_ready && !drop;
  assign word_ready = !req_valid_q || (grant && final_part);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      part_q <= '0;
      split_q <= 1'b0;
      job_done_valid <= 1'b0;
    end else begin
      job_done_valid <= (word_valid && word_ready && drop && word_job_last) ||
          (grant && final_part && job_last_q);
      if (take) begin
        req_valid_q <= 1'b1;
        split_q <= (WORDS > 1) && scale_space;
        part_q <= ((WORDS > 1) && scale_space && !word_used[0]) ? 2'd1 : 2'd0;
      end else if (grant) begin
        if (final_part) begin
          req_valid_q <= 1'b0;
        end else begin
          part_q <= 2'd1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      base_q <= word_base;
      data_q <= word_data;
      mask_q <= word_mask;
      used_q <= word_used;
      job_last_q <= word_job_last;
      slot_q <= word_slot;
    end
    if (word_valid && word_ready && drop) begin
      job_done_slot <= word_slot;
    end else if (grant && final_part) begin
      job_done_slot <= slot_q;
    end
  end

  // Request fields
  always_comb begin
    dma_wr_spm_req_valid = req_valid_q;
    dma_wr_spm_req.write = 1'b1;
    dma_wr_spm_req.addr = base_q;
    dma_wr_spm_req_word_en = used_q;
    for (int word = 0; word < WORDS; word++) begin
      dma_wr_spm_req_wdata[word] = data_q[word*SPM_WORD_W+:SPM_WORD_W];
      dma_wr_spm_req_wmask[word] = mask_q[word*SPM_WORD_BYTES+:SPM_WORD_BYTES];
    end
    if (split_q) begin
      dma_wr_spm_req.addr = base_q | spm_waddr_t'(part_q[0]);
      dma_wr_spm_req_word_en = WORDS'(1);
      if (part_q[0]) begin
        dma_wr_spm_req_wdata[0] = data_q[(WORDS-1)*SPM_WORD_W+:SPM_WORD_W];
        dma_wr_spm_req_wmask[0] = mask_q[(WORDS-1)*SPM_WORD_BYTES+:SPM_WORD_BYTES];
      end
    end
  end

endmodule
