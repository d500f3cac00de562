// AXI burst splitter for the DRAM side of a job
//
// Each DRAM row is cut into INCR bursts of full-width beats, at most 16 beats
// and never across a 4 KiB boundary. Once the job's slot has failed we keep
// cutting but mark the bursts synthetic, so they never reach AXI and the data
// path still sees every beat it expects.
module czn_dma_burst
  import czn_pkg::*;
  import czn_dma_pkg::*;
#(
    parameter int unsigned BYTES = 32
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic       [(1<<DMA_SLOT_W)-1:0] slot_failed,
    input  logic       [(1<<DMA_SLOT_W)-1:0] slot_failed_next,
    input  logic                             row_in_valid,
    output logic                             row_in_ready,
    input  dma_row_t                         row_in,
    output logic                             row_out_valid,
    input  logic                             row_out_ready,
    output dma_row_t                         row_out,
    output logic                             axi_valid,
    input  logic                             axi_ready,
    output logic       [     DMA_ADDR_W-1:0] axi_addr,
    output logic       [      AXI_LEN_W-1:0] axi_len,
    output logic                             info_valid,
    input  logic                             info_ready,
    output dma_burst_t                       info
);

  localparam int unsigned LANE_W = $clog2(BYTES);
  localparam int unsigned BEAT_ADDR_W = DMA_ADDR_W - LANE_W;
  localparam int unsigned PAGE_BEATS = 4096 / BYTES;
  localparam int unsigned PAGE_BEATS_W = $clog2(PAGE_BEATS);

  logic row_valid_q;
  logic [BEAT_ADDR_W-1:0] beat_addr_q;
  logic [DMA_BYTES_W-1:0] beats_left_q;
  logic [DMA_SLOT_W-1:0] slot_q;
  logic [PAGE_BEATS_W:0] page_room;
  logic [DMA_BYTES_W-1:0] len;
  logic row_final;
  logic [PAGE_BEATS_W:0] page_sum;
  logic [BEAT_ADDR_W-PAGE_BEATS_W-1:0] page_next;
  logic [BEAT_ADDR_W-1:0] beat_addr_next;
  logic row_take;

  logic burst_valid_q;
  logic [BEAT_ADDR_W-1:0] burst_addr_q;
  logic [AXI_LEN_W-1:0] burst_len_q;
  logic burst_synthetic_q;
  logic [DMA_SLOT_W-1:0] burst_slot_q;
  logic burst_fire;
  logic burst_load;

  // Burst length
  assign page_room = (PAGE_BEATS_W + 1)'(PAGE_BEATS) -
      (PAGE_BEATS_W + 1)'(beat_addr_q[PAGE_BEATS_W-1:0]);
  always_comb begin
    len = DMA_BYTES_W'(AXI_MAX_BEATS);
    if (beats_left_q < len) begin
      len = beats_left_q;
    end
    if (DMA_BYTES_W'(page_room) < len) begin
      len = DMA_BYTES_W'(page_room);
    end
  end

  // A burst never leaves its page, so only the page offset needs an adder and
  // the page number steps by one when the burst ends on the boundary
  assign page_sum = {1'b0, beat_addr_q[PAGE_BEATS_W-1:0]} + (PAGE_BEATS_W + 1)'(len);
  assign page_next = beat_addr_q[BEAT_ADDR_W-1:PAGE_BEATS_W] + 1'b1;
  assign beat_addr_next = {
    page_sum[PAGE_BEATS_W] ? page_next : beat_addr_q[BEAT_ADDR_W-1:PAGE_BEATS_W],
    page_sum[PAGE_BEATS_W-1:0]
  };

  // Row intake
  assign burst_fire = burst_valid_q && info_valid && info_ready;
  assign burst_load = !burst_valid_q || burst_fire;
  assign row_final = row_valid_q && burst_load && (beats_left_q == len);
  assign row_take = row_in_valid && row_out_ready && (!row_valid_q || row_final);
  assign row_in_ready = row_out_ready && (!row_valid_q || row_final);
  assign row_out_valid = row_in_valid && (!row_valid_q || row_final);
  assign row_out = row_in;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_q <= 1'b0;
    end else if (row_take) begin
      row_valid_q <= 1'b1;
    end else if (row_final) begin
      row_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (row_take) begin
      beat_addr_q <= row_in.addr[DMA_ADDR_W-1:LANE_W];
      beats_left_q <= row_in.words;
      slot_q <= row_in.slot;
    end else if (row_valid_q && burst_load) begin
      beat_addr_q  <= beat_addr_next;
      beats_left_q <= beats_left_q - len;
    end
  end

  // Burst register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_valid_q <= 1'b0;
    end else if (burst_load) begin
      burst_valid_q <= row_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (burst_load && row_valid_q) begin
      burst_addr_q <= beat_addr_q;
      burst_len_q  <= AXI_LEN_W'(len - 1'b1);
      burst_slot_q <= slot_q;
    end
  end

  // A burst held here when its slot fails turns synthetic before it is pushed, so only
  // the bursts already in the request slice follow the error response. The flag is a
  // flop so that the push, and through it the row state, does not wait on the slot
  // lookup. It is set from the failed flags of the next cycle (the parent's error flops
  // at their D side), which keeps it equal to a lookup of the current flags.
  always_ff @(posedge clk) begin
    if (burst_load) begin
      burst_synthetic_q <= slot_failed[slot_q] || slot_failed_next[slot_q];
    end else begin
      burst_synthetic_q <= burst_synthetic_q || slot_failed_next[burst_slot_q];
    end
  end

  // Outputs
  assign axi_valid = burst_valid_q && !burst_synthetic_q && info_ready;
  assign axi_addr = {burst_addr_q, LANE_W'(0)};
  assign axi_len = burst_len_q;
  assign info_valid = burst_valid_q && (burst_synthetic_q || axi_ready);
  assign info.len = burst_len_q;
  assign info.synthetic = burst_synthetic_q;
  assign info.slot = burst_slot_q;

endmodule
