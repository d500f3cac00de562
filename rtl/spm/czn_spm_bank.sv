// One scratchpad bank. Accesses are registered in front of the RAM, and a
// partial write reads the row first and writes the merged word one cycle
// later. The arbiter keeps the bank free in that second cycle.
module czn_spm_bank #(
    parameter  int unsigned DEPTH  = 512,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            xbar_bank_access_s1,
    input  logic                            xbar_bank_write_s1,
    input  logic                            xbar_bank_rmw_s1,
    input  logic               [ADDR_W-1:0] xbar_bank_row_s1,
    input  czn_pkg::spm_word_t              xbar_bank_wdata_s1,
    input  czn_pkg::spm_mask_t              xbar_bank_wmask_s1,
    output czn_pkg::spm_word_t              bank_xbar_rdata_s3,
    output logic                            bank_busy
);

  import czn_pkg::*;

  logic access_s2;
  logic write_s2;
  logic rmw_s2;
  logic [ADDR_W-1:0] row_s2;
  spm_word_t wdata_s2;
  spm_mask_t wmask_s2;
  logic rmw_s3;
  logic [ADDR_W-1:0] row_s3;
  spm_word_t wdata_s3;
  spm_mask_t wmask_s3;
  spm_word_t merged_s3;
  spm_word_t ram_rdata;
  logic ram_enable;
  logic ram_write;
  logic [ADDR_W-1:0] ram_addr;
  spm_word_t ram_wdata;

  // Access stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_s2 <= 1'b0;
    end else begin
      access_s2 <= xbar_bank_access_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (xbar_bank_access_s1) begin
      write_s2 <= xbar_bank_write_s1;
      rmw_s2   <= xbar_bank_rmw_s1;
      row_s2   <= xbar_bank_row_s1;
      wdata_s2 <= xbar_bank_wdata_s1;
      wmask_s2 <= xbar_bank_wmask_s1;
    end
  end

  // Merge stage of a partial write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_s3 <= 1'b0;
    end else begin
      rmw_s3 <= access_s2 && rmw_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (access_s2 && rmw_s2) begin
      row_s3   <= row_s2;
      wdata_s3 <= wdata_s2;
      wmask_s3 <= wmask_s2;
    end
  end

  for (genvar b = 0; b < SPM_WORD_BYTES; b++) begin : g_byte
    assign merged_s3[8*b+:8] = wmask_s3[b] ? wdata_s3[8*b+:8] : ram_rdata[8*b+:8];
  end

  // RAM port
  always_comb begin
    if (rmw_s3) begin
      ram_enable = 1'b1;
      ram_write  = 1'b1;
      ram_addr   = row_s3;
      ram_wdata  = merged_s3;
    end else begin
      ram_enable = access_s2;
      ram_write  = write_s2 && !rmw_s2;
      ram_addr   = row_s2;
      ram_wdata  = wdata_s2;
    end
  end

  czn_ram_sp #(
      .WIDTH(SPM_WORD_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk   (clk),
      .enable(ram_enable),
      .write (ram_write),
      .addr  (ram_addr),
      .wdata (ram_wdata),
      .rdata (ram_rdata)
  );

  assign bank_xbar_rdata_s3 = ram_rdata;
  assign bank_busy = access_s2 || rmw_s3;

endmodule
