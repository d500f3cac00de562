// Types shared by the DMA engines
package czn_dma_pkg;

  localparam int unsigned DMA_ADDR_W = czn_pkg::AXI_ADDR_W;
  localparam int unsigned DMA_BYTES_W = 27;
  localparam int unsigned DMA_COUNT_W = 24;
  localparam int unsigned DMA_SLOT_W = 1;
  localparam int unsigned DMA_CHUNK_BYTES_W = 7;

  // One side of a job as three nested loops. Level 1 runs fastest. The
  // level-1 count and the row length may take an edge value in the last pass
  // of level 2 or level 3, which is how transposed tiles end.
  typedef struct packed {
    logic [DMA_ADDR_W-1:0]  base;
    logic [DMA_ADDR_W-1:0]  step1;
    logic [DMA_ADDR_W-1:0]  step2;
    logic [DMA_ADDR_W-1:0]  step3;
    logic [DMA_COUNT_W-1:0] count1_full;
    logic [DMA_COUNT_W-1:0] count1_edge;
    logic                   count1_edge_outer;
    logic [DMA_COUNT_W-1:0] count2;
    logic [DMA_COUNT_W-1:0] count3;
    logic [DMA_BYTES_W-1:0] bytes_full;
    logic [DMA_BYTES_W-1:0] bytes_edge;
    logic                   bytes_edge_outer;
  } dma_walk_t;

  // One row (or tile segment) on one side
  typedef struct packed {
    logic [DMA_ADDR_W-1:0]  addr;
    logic [DMA_BYTES_W-1:0] bytes;
    logic [DMA_BYTES_W-1:0] words;
    logic [DMA_BYTES_W-1:0] chunks;
    logic                   tile_last;
    logic                   job_last;
    logic [DMA_SLOT_W-1:0]  slot;
  } dma_row_t;

  // A row waiting for its data keeps only the offset of its address in the word
  localparam int unsigned DMA_OFFSET_W = 6;

  typedef struct packed {
    logic [DMA_OFFSET_W-1:0] offset;
    logic [DMA_BYTES_W-1:0]  bytes;
    logic [DMA_BYTES_W-1:0]  words;
    logic [DMA_BYTES_W-1:0]  chunks;
    logic                    tile_last;
    logic                    job_last;
    logic [DMA_SLOT_W-1:0]   slot;
  } dma_queued_row_t;

  function automatic dma_queued_row_t row_queued(dma_row_t row);
    dma_queued_row_t queued;
    queued.offset = row.addr[DMA_OFFSET_W-1:0];
    queued.bytes = row.bytes;
    queued.words = row.words;
    queued.chunks = row.chunks;
    queued.tile_last = row.tile_last;
    queued.job_last = row.job_last;
    queued.slot = row.slot;
    return queued;
  endfunction

  function automatic dma_row_t row_dequeued(dma_queued_row_t queued);
    dma_row_t row;
    row.addr = DMA_ADDR_W'(queued.offset);
    row.bytes = queued.bytes;
    row.words = queued.words;
    row.chunks = queued.chunks;
    row.tile_last = queued.tile_last;
    row.job_last = queued.job_last;
    row.slot = queued.slot;
    return row;
  endfunction

  // Sideband of a row-relative data chunk
  typedef struct packed {
    logic [DMA_CHUNK_BYTES_W-1:0] bytes;
    logic                         row_last;
    logic                         tile_last;
    logic                         job_last;
    logic                         poison;
    logic [DMA_SLOT_W-1:0]        slot;
  } dma_chunk_tag_t;

  // Per-job settings of the packing and transpose stages
  typedef struct packed {
    czn_pkg::pack_e         pack;
    logic                   transpose;
    logic [1:0]             elem_size_log2;
    logic [2:0]             bit_offset;
    logic [23:0]            row_len;
    logic [DMA_BYTES_W-1:0] out_bytes;
  } dma_xform_t;

  // One burst as seen by the data path
  typedef struct packed {
    logic [czn_pkg::AXI_LEN_W-1:0] len;
    logic                          synthetic;
    logic [DMA_SLOT_W-1:0]         slot;
  } dma_burst_t;

endpackage
