// Drives the row and column write ports from the two output queues. Each
// request carries one element block, and the block that closes a tile's
// scale word carries that whole scale word beside it, so a port takes one
// block per cycle whatever the job writes. A queue head leaves only when its
// request is granted, so a refused request stays unchanged. The scale side
// is zero without a scale word, because the scale queue head may change
// under a waiting block.
module czn_qnt_writer
  import czn_pkg::*;
  import czn_qnt_pkg::*;
(
    // Output queues
    input  logic             row_valid,
    output logic             row_ready,
    input  qnt_block_t       row_block,
    input  qnt_scale_t       row_scale,
    input  logic             col_valid,
    output logic             col_ready,
    input  qnt_block_t       col_block,
    input  qnt_scale_t       col_scale,
    // Last blocks of jobs leaving the queues
    output logic             row_job_end,
    output logic             col_job_end,
    // Row write port
    output logic             qnt_row_wr_spm_req_valid,
    input  logic             spm_qnt_row_wr_req_ready,
    output spm_cmd_t         qnt_row_wr_spm_req,
    output logic       [0:0] qnt_row_wr_spm_req_word_en,
    output spm_word_t  [0:0] qnt_row_wr_spm_req_wdata,
    output spm_mask_t  [0:0] qnt_row_wr_spm_req_wmask,
    output logic             qnt_row_wr_spm_req_scale_en,
    output spm_waddr_t       qnt_row_wr_spm_req_scale_addr,
    output spm_word_t        qnt_row_wr_spm_req_scale_wdata,
    // Column write port
    output logic             qnt_col_wr_spm_req_valid,
    input  logic             spm_qnt_col_wr_req_ready,
    output spm_cmd_t         qnt_col_wr_spm_req,
    output logic       [0:0] qnt_col_wr_spm_req_word_en,
    output spm_word_t  [0:0] qnt_col_wr_spm_req_wdata,
    output spm_mask_t  [0:0] qnt_col_wr_spm_req_wmask,
    output logic             qnt_col_wr_spm_req_scale_en,
    output spm_waddr_t       qnt_col_wr_spm_req_scale_addr,
    output spm_word_t        qnt_col_wr_spm_req_scale_wdata
);

  // Row port
  assign qnt_row_wr_spm_req_valid = row_valid;
  assign qnt_row_wr_spm_req.write = 1'b1;
  assign qnt_row_wr_spm_req.addr = row_block.waddr;
  assign qnt_row_wr_spm_req_word_en = 1'b1;
  assign qnt_row_wr_spm_req_wdata[0] = row_block.data;
  assign qnt_row_wr_spm_req_wmask[0] = row_block.mask;
  assign qnt_row_wr_spm_req_scale_en = row_block.has_scale;
  assign qnt_row_wr_spm_req_scale_addr = row_block.has_scale ? row_scale.waddr : '0;
  assign qnt_row_wr_spm_req_scale_wdata = row_block.has_scale ? row_scale.data : '0;

  // Column port
  assign qnt_col_wr_spm_req_valid = col_valid;
  assign qnt_col_wr_spm_req.write = 1'b1;
  assign qnt_col_wr_spm_req.addr = col_block.waddr;
  assign qnt_col_wr_spm_req_word_en = 1'b1;
  assign qnt_col_wr_spm_req_wdata[0] = col_block.data;
  assign qnt_col_wr_spm_req_wmask[0] = col_block.mask;
  assign qnt_col_wr_spm_req_scale_en = col_block.has_scale;
  assign qnt_col_wr_spm_req_scale_addr = col_block.has_scale ? col_scale.waddr : '0;
  assign qnt_col_wr_spm_req_scale_wdata = col_block.has_scale ? col_scale.data : '0;

  // Pops
  assign row_ready = row_valid && spm_qnt_row_wr_req_ready;
  assign col_ready = col_valid && spm_qnt_col_wr_req_ready;
  assign row_job_end = row_ready && row_block.job_end;
  assign col_job_end = col_ready && col_block.job_end;

endmodule
