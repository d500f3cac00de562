// Row address generator of one side of a job
//
// We step three nested loops, one row per cycle, with a single add per cycle
// on each base register. A second stage works out how many aligned words the
// row touches and how many row-relative chunks it fills.
module czn_dma_walk
  import czn_dma_pkg::*;
#(
    parameter int unsigned BYTES = 32
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       job_valid,
    output logic                       job_ready,
    input  dma_walk_t                  job,
    input  logic      [DMA_SLOT_W-1:0] job_slot,
    output logic                       row_valid,
    input  logic                       row_ready,
    output dma_row_t                   row
);

  localparam int unsigned LANE_W = $clog2(BYTES);
  localparam int unsigned SPLIT = DMA_ADDR_W / 2;

  // Carry-select add: two half-width adds and a select, so the 40-bit step stays
  // inside one cycle even when synthesis picks ripple adders
  function automatic logic [DMA_ADDR_W-1:0] add_split(logic [DMA_ADDR_W-1:0] a,
                                                      logic [DMA_ADDR_W-1:0] b);
    logic [SPLIT:0] low;
    logic [DMA_ADDR_W-SPLIT-1:0] high;
    logic [DMA_ADDR_W-SPLIT-1:0] high_carry;
    low = {1'b0, a[SPLIT-1:0]} + {1'b0, b[SPLIT-1:0]};
    high = a[DMA_ADDR_W-1:SPLIT] + b[DMA_ADDR_W-1:SPLIT];
    high_carry = a[DMA_ADDR_W-1:SPLIT] + b[DMA_ADDR_W-1:SPLIT] + 1'b1;
    return {low[SPLIT] ? high_carry : high, low[SPLIT-1:0]};
  endfunction

  dma_walk_t walk_q;
  logic [DMA_SLOT_W-1:0] slot_q;
  logic active_q;
  logic primed_q;
  logic [DMA_COUNT_W-1:0] first1_q;
  logic [DMA_COUNT_W-1:0] count2_less_q;
  logic [DMA_COUNT_W-1:0] count3_less_q;
  logic [DMA_ADDR_W-1:0] row_next;
  logic [DMA_COUNT_W-1:0] left1_q;
  logic [DMA_COUNT_W-1:0] left2_q;
  logic [DMA_COUNT_W-1:0] left3_q;
  logic [DMA_COUNT_W-1:0] full1_q;
  logic [DMA_COUNT_W-1:0] edge1_q;
  logic count2_single_q;
  logic [DMA_ADDR_W-1:0] addr_q;
  logic [DMA_ADDR_W-1:0] base2_q;
  logic [DMA_ADDR_W-1:0] base3_q;
  logic last1;
  logic last2;
  logic last3;
  logic next2_last2;
  logic next3_last3;
  logic next2_edge;
  logic next3_edge;
  logic first_last2;
  logic first_last3;
  logic [DMA_BYTES_W-1:0] bytes;
  logic [DMA_ADDR_W-1:0] base2_next;
  logic [DMA_ADDR_W-1:0] base3_next;
  logic step;
  logic unused_fields;

  logic stage1_valid_q;
  logic [DMA_ADDR_W-1:0] stage1_addr_q;
  logic [DMA_BYTES_W-1:0] stage1_bytes_q;
  logic stage1_tile_last_q;
  logic stage1_job_last_q;
  logic [DMA_SLOT_W-1:0] stage1_slot_q;
  logic stage1_load;
  logic stage2_load;
  dma_row_t stage2_row;
  logic [LANE_W:0] first_lane;
  logic [DMA_BYTES_W-1:0] words;
  logic [DMA_BYTES_W-1:0] chunks;

  // Loop position, kept as counts left so that each test is a zero check
  assign last1 = (left1_q == '0);
  assign last2 = (left2_q == '0);
  assign last3 = (left3_q == '0);
  assign bytes = (walk_q.bytes_edge_outer ? last3 : last2) ? walk_q.bytes_edge : walk_q.bytes_full;
  assign row_next = add_split(addr_q, walk_q.step1);
  assign base2_next = add_split(base2_q, walk_q.step2);
  assign base3_next = add_split(base3_q, walk_q.step3);

  // Edge count of level 1 at the next level-2 or level-3 position
  assign next2_last2 = (left2_q == DMA_COUNT_W'(1));
  assign next3_last3 = (left3_q == DMA_COUNT_W'(1));
  assign next2_edge = walk_q.count1_edge_outer ? last3 : next2_last2;
  assign next3_edge = walk_q.count1_edge_outer ? next3_last3 : count2_single_q;
  assign first_last2 = (job.count2 == DMA_COUNT_W'(1));
  assign first_last3 = (job.count3 == DMA_COUNT_W'(1));

  assign unused_fields = ^{walk_q.base, walk_q.count1_full, walk_q.count1_edge, walk_q.count2,
                           walk_q.count3};
  assign job_ready = !active_q;
  assign stage1_load = !stage1_valid_q || stage2_load;
  assign step = active_q && primed_q && stage1_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      primed_q <= 1'b0;
      left1_q  <= '0;
      left2_q  <= '0;
      left3_q  <= '0;
    end else begin
      if (job_valid && job_ready) begin
        active_q <= 1'b1;
        primed_q <= 1'b0;
      end else if (active_q && !primed_q) begin
        primed_q <= 1'b1;
        left1_q  <= first1_q;
        left2_q  <= count2_less_q;
        left3_q  <= count3_less_q;
      end else if (step) begin
        if (!last1) begin
          left1_q <= left1_q - 1'b1;
        end else if (!last2) begin
          left2_q <= left2_q - 1'b1;
          left1_q <= next2_edge ? edge1_q : full1_q;
        end else if (!last3) begin
          left3_q <= left3_q - 1'b1;
          left2_q <= count2_less_q;
          left1_q <= next3_edge ? edge1_q : full1_q;
        end else begin
          active_q <= 1'b0;
        end
      end
    end
  end

  // Addresses
  always_ff @(posedge clk) begin
    if (job_valid && job_ready) begin
      walk_q <= job;
      slot_q <= job_slot;
      full1_q <= job.count1_full - 1'b1;
      edge1_q <= job.count1_edge - 1'b1;
      count2_single_q <= first_last2;
      count2_less_q <= job.count2 - 1'b1;
      count3_less_q <= job.count3 - 1'b1;
      first1_q <= ((job.count1_edge_outer ? first_last3 : first_last2) ? job.count1_edge :
          job.count1_full) - 1'b1;
      addr_q <= job.base;
      base2_q <= job.base;
      base3_q <= job.base;
    end else if (step) begin
      if (!last1) begin
        addr_q <= row_next;
      end else if (!last2) begin
        addr_q  <= base2_next;
        base2_q <= base2_next;
      end else if (!last3) begin
        addr_q  <= base3_next;
        base2_q <= base3_next;
        base3_q <= base3_next;
      end
    end
  end

  // Stage 1 row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid_q <= 1'b0;
    end else if (stage1_load) begin
      stage1_valid_q <= step;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      stage1_addr_q <= addr_q;
      stage1_bytes_q <= bytes;
      stage1_tile_last_q <= last1;
      stage1_job_last_q <= last1 && last2 && last3;
      stage1_slot_q <= slot_q;
    end
  end

  // Word and chunk counts
  assign first_lane = {1'b0, stage1_addr_q[LANE_W-1:0]};
  assign words = (stage1_bytes_q + DMA_BYTES_W'(first_lane) + DMA_BYTES_W'(BYTES - 1)) >> LANE_W;
  assign chunks = (stage1_bytes_q + DMA_BYTES_W'(BYTES - 1)) >> LANE_W;
  assign stage2_row.addr = stage1_addr_q;
  assign stage2_row.bytes = stage1_bytes_q;
  assign stage2_row.words = words;
  assign stage2_row.chunks = chunks;
  assign stage2_row.tile_last = stage1_tile_last_q;
  assign stage2_row.job_last = stage1_job_last_q;
  assign stage2_row.slot = stage1_slot_q;

  // A skid keeps the consumer's ready out of the loop counters
  czn_skid #(
      .WIDTH($bits(dma_row_t))
  ) u_row_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage1_valid_q),
      .in_ready (stage2_load),
      .in_data  (stage2_row),
      .out_valid(row_valid),
      .out_ready(row_ready),
      .out_data (row)
  );

endmodule
