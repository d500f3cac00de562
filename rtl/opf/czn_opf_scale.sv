// Scale fetch for both sides of the grid. For each chunk command we read one scale word per
// K block for A and one for B on the scale port, alternating A and B block by block, so the
// scales of the chunk's first blocks are in first. The request register, the facts FIFO and
// the staging double buffer work as in the element fetch, with the side of each request kept
// among its facts. Like A in the dual mode, B keeps a second scale per entry for sparse tiles,
// whose 4G columns still lie in one scale word.
module czn_opf_scale #(
    parameter  int unsigned GRID         = 4,
    parameter  int unsigned CHUNK_BLOCKS = 4,
    localparam int unsigned ENTRIES      = 2 * GRID,
    localparam int unsigned STAGE_BLOCKS = 2 * CHUNK_BLOCKS
) (
    input logic clk,
    input logic rst_n,
    input logic chunk_valid,
    output logic chunk_ready,
    // Only the scale fields and the block count of the chunk are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input czn_opf_pkg::chunk_t chunk,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic opf_s_spm_req_valid,
    input logic spm_opf_s_req_ready,
    output czn_pkg::spm_cmd_t opf_s_spm_req,
    input logic spm_opf_s_grant,
    input logic spm_opf_s_rsp_valid,
    input czn_pkg::spm_word_t spm_opf_s_rsp_rdata,
    output logic opf_s_spm_urgent,
    input logic need_buffer,
    input logic need_soon,
    input logic stage_release,
    output logic [1:0] stage_full,
    output logic [1:0][STAGE_BLOCKS-1:0][ENTRIES-1:0][7:0] a_stage_scale0,
    output logic [1:0][STAGE_BLOCKS-1:0][ENTRIES-1:0][7:0] a_stage_scale1,
    output logic [1:0][STAGE_BLOCKS-1:0][ENTRIES-1:0][7:0] b_stage_scale0,
    output logic [1:0][STAGE_BLOCKS-1:0][ENTRIES-1:0][7:0] b_stage_scale1
);
  import czn_pkg::*;
  import czn_opf_pkg::*;

  localparam int unsigned BLOCK_W = $clog2(STAGE_BLOCKS);
  localparam int unsigned SHIFT_STAGES = SPM_RD_LATENCY - 1;
  localparam int unsigned FACT_LEVEL_W = $clog2(FACT_DEPTH + 1);

  typedef struct packed {
    logic               side_b;
    logic               buffer;
    logic [BLOCK_W-1:0] block;
    logic               last;
  } scale_meta_t;

  typedef struct packed {
    spm_cmd_t    cmd;
    scale_meta_t meta;
  } scale_request_t;

  logic                                   started_q;
  logic                                   buffer_q;
  logic                                   side_b_q;
  logic           [     BLOCK_W-1:0]      block_q;
  spm_waddr_t                             a_addr_q;
  spm_waddr_t                             b_addr_q;
  logic           [             1:0]      full_q;
  logic           [             1:0]      taken_q;
  logic                                   release_buffer_q;
  logic           [             1:0][4:0] a_offset_q;
  logic           [             1:0][4:0] b_offset_q;
  scale_meta_t    [SHIFT_STAGES-1:0]      meta_q;
  logic           [SHIFT_STAGES-1:0]      meta_valid_q;
  logic                                   urgent_q;

  // Next request
  // The first request of a chunk (A, block 0) is worked out in the cycle the chunk is taken.
  logic                                   first_request;
  logic                                   side_b;
  logic           [     BLOCK_W-1:0]      block;
  spm_waddr_t                             addr;
  logic                                   request_last;
  logic                                   next_valid;
  logic                                   next_ready;
  logic                                   next_fire;
  scale_request_t                         next_request;

  assign first_request = !started_q;
  assign side_b = first_request ? 1'b0 : side_b_q;
  assign block = first_request ? '0 : block_q;
  assign addr = first_request ? chunk.a_scale_addr[SPM_ADDR_W-1:5] : (side_b_q ? b_addr_q : a_addr_q);
  assign request_last = side_b && block == BLOCK_W'(chunk.blocks - 1'b1);

  always_comb begin
    next_request = '0;
    next_request.cmd.write = 1'b0;
    next_request.cmd.addr = addr;
    next_request.cmd.addr[SPM_WADDR_W-1] = 1'b1;
    next_request.meta.side_b = side_b;
    next_request.meta.buffer = buffer_q;
    next_request.meta.block = block;
    next_request.meta.last = request_last;
  end

  assign next_valid  = started_q || (chunk_valid && !taken_q[buffer_q]);
  assign next_fire   = next_valid && next_ready;
  assign chunk_ready = next_fire && request_last;

  // Request register, loaded only while the facts FIFO has a slot for it
  logic                              request_valid;
  logic                              request_fire;
  scale_request_t                    request;
  logic                              fact_room;
  logic           [FACT_LEVEL_W-1:0] fact_level;

  assign fact_room  = 32'(fact_level) + 32'(request_valid) < FACT_DEPTH;
  assign next_ready = (!request_valid || spm_opf_s_req_ready) && fact_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid <= 1'b0;
    end else if (next_ready) begin
      request_valid <= next_valid;
    end else if (spm_opf_s_req_ready) begin
      request_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (next_fire) begin
      request <= next_request;
    end
  end

  assign opf_s_spm_req_valid = request_valid;
  assign opf_s_spm_req = request.cmd;
  assign request_fire = request_valid && spm_opf_s_req_ready;

  // Sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      buffer_q  <= 1'b0;
      side_b_q  <= 1'b0;
      block_q   <= '0;
    end else if (next_fire) begin
      started_q <= !request_last;
      side_b_q  <= !side_b;
      block_q   <= side_b ? block + 1'b1 : block;
      if (request_last) begin
        buffer_q <= !buffer_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (next_fire) begin
      if (first_request) begin
        a_addr_q <= chunk.a_scale_addr[SPM_ADDR_W-1:5] + chunk.a_scale_stride[SPM_ADDR_W-1:5];
        b_addr_q <= chunk.b_scale_addr[SPM_ADDR_W-1:5];
        a_offset_q[buffer_q] <= chunk.a_scale_addr[4:0];
        b_offset_q[buffer_q] <= chunk.b_scale_addr[4:0];
      end else if (side_b) begin
        b_addr_q <= b_addr_q + chunk.b_scale_stride[SPM_ADDR_W-1:5];
      end else begin
        a_addr_q <= a_addr_q + chunk.a_scale_stride[SPM_ADDR_W-1:5];
      end
    end
  end

  // Facts of requests pushed and not yet granted
  logic        fact_push_ready;
  logic        fact_valid;
  scale_meta_t fact_head;

  czn_fifo #(
      .WIDTH($bits(scale_meta_t)),
      .DEPTH(FACT_DEPTH)
  ) u_fact_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(request_fire),
      .push_ready(fact_push_ready),
      .push_data (request.meta),
      .pop_valid (fact_valid),
      .pop_ready (spm_opf_s_grant),
      .pop_data  (fact_head),
      .level     (fact_level)
  );

  // Granted requests, one stage per cycle from the grant pulse to the read data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_valid_q <= '0;
    end else begin
      meta_valid_q <= {meta_valid_q[SHIFT_STAGES-2:0], spm_opf_s_grant};
    end
  end

  always_ff @(posedge clk) begin
    if (spm_opf_s_grant) begin
      meta_q[0] <= fact_head;
    end
    for (int s = 1; s < SHIFT_STAGES; s++) begin
      if (meta_valid_q[s-1]) begin
        meta_q[s] <= meta_q[s-1];
      end
    end
  end

  // Urgency of the oldest request waiting for its grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      urgent_q <= 1'b0;
    end else begin
      urgent_q <= fact_valid && fact_head.buffer == need_buffer && need_soon;
    end
  end

  assign opf_s_spm_urgent = urgent_q;

  // Responses. A scale word holds one K block of 32 consecutive rows, and a tile's rows start
  // at the offset of its first scale.
  scale_meta_t       response;
  logic              response_valid;
  logic        [4:0] response_offset;

  assign response = meta_q[SHIFT_STAGES-1];
  assign response_valid = spm_opf_s_rsp_valid && meta_valid_q[SHIFT_STAGES-1];
  assign response_offset = response.side_b ? b_offset_q[response.buffer]
                                           : a_offset_q[response.buffer];

  always_ff @(posedge clk) begin
    if (response_valid) begin
      for (int r = 0; r < ENTRIES; r++) begin
        logic [4:0] low_byte;
        logic [4:0] high_byte;
        low_byte  = response_offset + 5'(r);
        high_byte = response_offset + 5'(r + ENTRIES);
        if (response.side_b) begin
          b_stage_scale0[response.buffer][response.block][r] <= spm_opf_s_rsp_rdata[8*low_byte+:8];
          b_stage_scale1[response.buffer][response.block][r] <= spm_opf_s_rsp_rdata[8*high_byte+:8];
        end else begin
          a_stage_scale0[response.buffer][response.block][r] <= spm_opf_s_rsp_rdata[8*low_byte+:8];
          a_stage_scale1[response.buffer][response.block][r] <= spm_opf_s_rsp_rdata[8*high_byte+:8];
        end
      end
    end
  end

  // Buffer state, as in the element fetch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q <= '0;
      taken_q <= '0;
      release_buffer_q <= 1'b0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (response_valid && response.last && response.buffer == 1'(b)) begin
          full_q[b] <= 1'b1;
        end else if (stage_release && release_buffer_q == 1'(b)) begin
          full_q[b] <= 1'b0;
        end
        if (next_fire && request_last && buffer_q == 1'(b)) begin
          taken_q[b] <= 1'b1;
        end else if (stage_release && release_buffer_q == 1'(b)) begin
          taken_q[b] <= 1'b0;
        end
      end
      if (stage_release) begin
        release_buffer_q <= !release_buffer_q;
      end
    end
  end

  assign stage_full = full_q;

endmodule
