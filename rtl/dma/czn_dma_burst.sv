// AXI burst splitter for the DRAM side of a job
//
// Each DRAM row is cut into INCR bursts of full-width beats, at most 16 beats
// and never across a 4 KiB boundary. Once the job's slot has failed we keep
// cutting but mark the bursts synthetic, so they never reach AXI and the data
// path still sees every beat it expects. The bursts leave through a two-entry
// request slice whose entries also turn synthetic when their slot fails.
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
    output logic                             request_valid,
    input  logic                             request_ready,
    output logic       [     DMA_ADDR_W-1:0] request_addr,
    output dma_burst_t                       request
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
  logic burst_push_synthetic;

  typedef struct packed {
    logic [BEAT_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]   len;
    logic [DMA_SLOT_W-1:0]  slot;
  } held_t;

  held_t burst_held;
  logic  out_valid_q;
  held_t out_q;
  logic  out_synthetic_q;
  logic  skid_valid_q;
  held_t skid_q;
  logic  skid_synthetic_q;
  logic  slice_ready_q;
  logic  out_load;
  logic  skid_load;
  logic  skid_valid_next;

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
  assign burst_fire = burst_valid_q && slice_ready_q;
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

  // A burst held here when its slot fails turns synthetic before it is pushed. The flag is
  // a flop so that the push, and through it the row state, does not wait on the slot
  // lookup. It is set from the failed flags of the next cycle (the parent's error flops
  // at their D side), which keeps it equal to a lookup of the current flags.
  always_ff @(posedge clk) begin
    if (burst_load) begin
      burst_synthetic_q <= slot_failed[slot_q] || slot_failed_next[slot_q];
    end else begin
      burst_synthetic_q <= burst_synthetic_q || slot_failed_next[burst_slot_q];
    end
  end

  // Request slice
  // A skid slice with a synthetic flag per entry. The flags follow the failed flags of the
  // next cycle like the burst register's, so a request parked here while AW or AR stalls
  // turns synthetic in the same cycle as the slot's error flop and never follows the error
  // response out.
  assign burst_held.addr = burst_addr_q;
  assign burst_held.len = burst_len_q;
  assign burst_held.slot = burst_slot_q;
  assign burst_push_synthetic = burst_synthetic_q || slot_failed_next[burst_slot_q];
  assign out_load = !out_valid_q || request_ready;
  assign skid_load = burst_fire && !out_load;
  assign skid_valid_next = out_load ? 1'b0 : (skid_valid_q || burst_fire);

  // slice_ready_q resets low so that nothing is taken in the cycle reset is released
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
      slice_ready_q <= 1'b0;
      out_synthetic_q <= 1'b0;
      skid_synthetic_q <= 1'b0;
    end else begin
      if (out_load) begin
        out_valid_q <= skid_valid_q || burst_fire;
      end
      skid_valid_q  <= skid_valid_next;
      slice_ready_q <= !skid_valid_next;

      if (out_load && skid_valid_q) begin
        out_synthetic_q <= skid_synthetic_q || slot_failed_next[skid_q.slot];
      end else if (out_load && burst_fire) begin
        out_synthetic_q <= burst_push_synthetic;
      end else begin
        out_synthetic_q <= out_synthetic_q || (out_valid_q && slot_failed_next[out_q.slot]);
      end
      if (skid_load) begin
        skid_synthetic_q <= burst_push_synthetic;
      end else begin
        skid_synthetic_q <= skid_synthetic_q || (skid_valid_q && slot_failed_next[skid_q.slot]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_load && (skid_valid_q || burst_fire)) begin
      out_q <= skid_valid_q ? skid_q : burst_held;
    end
    if (skid_load) begin
      skid_q <= burst_held;
    end
  end

  // Outputs
  assign request_valid = out_valid_q;
  assign request_addr = {out_q.addr, LANE_W'(0)};
  assign request.len = out_q.len;
  assign request.synthetic = out_synthetic_q;
  assign request.slot = out_q.slot;

endmodule
