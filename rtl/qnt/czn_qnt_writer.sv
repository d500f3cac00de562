// Drives the row and column write ports from the two output queues. Each
// port writes its own blocks first and then the scale word that comes with
// them. When a job has one axis only, its scale words go out on the other
// port beside the blocks, so that a tile needs no more port cycles than it
// has rows or columns. A port serves the other queue's scale word only when
// it has nothing of its own, so jobs of different kinds can overlap.
module czn_qnt_writer
  import czn_pkg::*;
  import czn_qnt_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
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
    // Column write port
    output logic             qnt_col_wr_spm_req_valid,
    input  logic             spm_qnt_col_wr_req_ready,
    output spm_cmd_t         qnt_col_wr_spm_req,
    output logic       [0:0] qnt_col_wr_spm_req_word_en,
    output spm_word_t  [0:0] qnt_col_wr_spm_req_wdata,
    output spm_mask_t  [0:0] qnt_col_wr_spm_req_wmask
);

  // Parts of the queue heads already granted
  logic row_block_done_q;
  logic row_scale_done_q;
  logic col_block_done_q;
  logic col_scale_done_q;

  logic row_block_pending;
  logic row_scale_pending;
  logic col_block_pending;
  logic col_scale_pending;
  logic row_scale_on_row_port;
  logic col_scale_on_col_port;

  // A refused scale word of the other queue stays on the port until granted
  logic row_port_other_q;
  logic col_port_other_q;

  // Port choice per part
  logic row_port_block;
  logic row_port_row_scale;
  logic row_port_col_scale;
  logic col_port_block;
  logic col_port_col_scale;
  logic col_port_row_scale;
  logic row_port_fire;
  logic col_port_fire;

  logic row_block_granted;
  logic row_scale_granted;
  logic col_block_granted;
  logic col_scale_granted;

  assign row_scale_on_row_port = !row_block.scale_elsewhere;
  assign col_scale_on_col_port = !col_block.scale_elsewhere;
  assign row_block_pending = row_valid && !row_block_done_q;
  assign row_scale_pending = row_valid && row_block.has_scale && !row_scale_done_q;
  assign col_block_pending = col_valid && !col_block_done_q;
  assign col_scale_pending = col_valid && col_block.has_scale && !col_scale_done_q;

  // Row port: row blocks, then its own scale word or the column scale word of a column-only job
  assign row_port_block = row_block_pending && !row_port_other_q;
  assign row_port_row_scale = !row_block_pending && row_scale_pending && row_scale_on_row_port &&
      !row_port_other_q;
  assign row_port_col_scale = row_port_other_q || (!row_port_block && !row_port_row_scale &&
      col_scale_pending && !col_scale_on_col_port);

  assign col_port_block = col_block_pending && !col_port_other_q;
  assign col_port_col_scale = !col_block_pending && col_scale_pending && col_scale_on_col_port &&
      !col_port_other_q;
  assign col_port_row_scale = col_port_other_q || (!col_port_block && !col_port_col_scale &&
      row_scale_pending && !row_scale_on_row_port);

  always_comb begin
    qnt_row_wr_spm_req_valid   = row_port_block || row_port_row_scale || row_port_col_scale;
    qnt_row_wr_spm_req.write   = 1'b1;
    qnt_row_wr_spm_req_word_en = 1'b1;
    if (row_port_block) begin
      qnt_row_wr_spm_req.addr = row_block.waddr;
      qnt_row_wr_spm_req_wdata[0] = row_block.data;
      qnt_row_wr_spm_req_wmask[0] = row_block.mask;
    end else if (row_port_row_scale) begin
      qnt_row_wr_spm_req.addr = row_scale.waddr;
      qnt_row_wr_spm_req_wdata[0] = row_scale.data;
      qnt_row_wr_spm_req_wmask[0] = '1;
    end else begin
      qnt_row_wr_spm_req.addr = col_scale.waddr;
      qnt_row_wr_spm_req_wdata[0] = col_scale.data;
      qnt_row_wr_spm_req_wmask[0] = '1;
    end
  end

  always_comb begin
    qnt_col_wr_spm_req_valid   = col_port_block || col_port_col_scale || col_port_row_scale;
    qnt_col_wr_spm_req.write   = 1'b1;
    qnt_col_wr_spm_req_word_en = 1'b1;
    if (col_port_block) begin
      qnt_col_wr_spm_req.addr = col_block.waddr;
      qnt_col_wr_spm_req_wdata[0] = col_block.data;
      qnt_col_wr_spm_req_wmask[0] = col_block.mask;
    end else if (col_port_col_scale) begin
      qnt_col_wr_spm_req.addr = col_scale.waddr;
      qnt_col_wr_spm_req_wdata[0] = col_scale.data;
      qnt_col_wr_spm_req_wmask[0] = '1;
    end else begin
      qnt_col_wr_spm_req.addr = row_scale.waddr;
      qnt_col_wr_spm_req_wdata[0] = row_scale.data;
      qnt_col_wr_spm_req_wmask[0] = '1;
    end
  end

  // Grants and queue pops
  assign row_port_fire = qnt_row_wr_spm_req_valid && spm_qnt_row_wr_req_ready;
  assign col_port_fire = qnt_col_wr_spm_req_valid && spm_qnt_col_wr_req_ready;
  assign row_block_granted = row_port_fire && row_port_block;
  assign row_scale_granted = (row_port_fire && row_port_row_scale) ||
      (col_port_fire && col_port_row_scale);
  assign col_block_granted = col_port_fire && col_port_block;
  assign col_scale_granted = (col_port_fire && col_port_col_scale) ||
      (row_port_fire && row_port_col_scale);

  assign row_ready = row_valid && (row_block_done_q || row_block_granted) &&
      (!row_block.has_scale || row_scale_done_q || row_scale_granted);
  assign col_ready = col_valid && (col_block_done_q || col_block_granted) &&
      (!col_block.has_scale || col_scale_done_q || col_scale_granted);

  assign row_job_end = row_ready && row_block.job_end;
  assign col_job_end = col_ready && col_block.job_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_port_other_q <= 1'b0;
      col_port_other_q <= 1'b0;
      row_block_done_q <= 1'b0;
      row_scale_done_q <= 1'b0;
      col_block_done_q <= 1'b0;
      col_scale_done_q <= 1'b0;
    end else begin
      row_port_other_q <= row_port_col_scale && !spm_qnt_row_wr_req_ready;
      col_port_other_q <= col_port_row_scale && !spm_qnt_col_wr_req_ready;
      if (row_ready) begin
        row_block_done_q <= 1'b0;
        row_scale_done_q <= 1'b0;
      end else begin
        row_block_done_q <= row_block_done_q || row_block_granted;
        row_scale_done_q <= row_scale_done_q || row_scale_granted;
      end
      if (col_ready) begin
        col_block_done_q <= 1'b0;
        col_scale_done_q <= 1'b0;
      end else begin
        col_block_done_q <= col_block_done_q || col_block_granted;
        col_scale_done_q <= col_scale_done_q || col_scale_granted;
      end
    end
  end

endmodule
