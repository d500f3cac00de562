// Types shared by the operand fetch modules
package czn_opf_pkg;

  localparam int unsigned ADDR_W = czn_pkg::SPM_FIELD_W;
  localparam int unsigned BLOCK_COUNT_W = 5;

  // Request path from a staging release to the first write into the released buffer. The
  // fetch sequencer takes the next chunk in the cycle after the release and its request
  // register reaches the port a cycle later. The scratchpad holds every request at least one
  // cycle in its queue and returns data SPM_RD_LATENCY cycles after the grant.
  localparam int unsigned FETCH_TO_PORT = 2;
  localparam int unsigned SPM_QUEUE_MIN = 1;
  localparam int unsigned REFILL_MIN = FETCH_TO_PORT + SPM_QUEUE_MIN + czn_pkg::SPM_RD_LATENCY;

  // The issue stage hands a buffer back this many issues before its chunk ends. A write into
  // the buffer lands no earlier than REFILL_MIN cycles after the release, so it can only follow
  // the chunk's last read.
  localparam int unsigned RELEASE_AHEAD = REFILL_MIN;

  // Request facts waiting for their grant. The scratchpad queue holds two requests and the
  // grant pulse comes a cycle after the grant, so three are in flight at most, and one more
  // slot is kept for the request register.
  localparam int unsigned FACT_DEPTH = 4;

  // Request facts of any fetch stage, zero-extended, as the checkers compare them
  typedef logic [63:0] fact_t;

  typedef logic [ADDR_W-1:0] addr_t;

  // One K chunk of one output tile. A sparse chunk spans twice the K blocks of a dense one, so
  // its compressed B rows are read a whole port width at a time. Addresses are byte addresses
  // of tile row or column 0 at the chunk's first K block. In a sparse chunk meta_addr is the tile's metadata at that block,
  // and meta_row is the row of the tile's first column within its group of 32.
  typedef struct packed {
    czn_pkg::job_tag_t        job_tag;
    logic                     job_last;
    czn_pkg::elem_fmt_e       fmt_a;
    czn_pkg::elem_fmt_e       fmt_b;
    logic                     dual;
    logic                     sparse;
    logic                     out_bf16;
    logic                     bias_en;
    logic                     tile_first;
    logic                     tile_last;
    logic [5:0]               rows;
    logic [5:0]               cols;
    logic [BLOCK_COUNT_W-1:0] blocks;
    logic [4:0]               k_tail;
    addr_t                    a_addr;
    addr_t                    a_stride;
    addr_t                    a_scale_addr;
    addr_t                    b_addr;
    addr_t                    b_stride;
    addr_t                    b_scale_addr;
    addr_t                    a_scale_stride;
    addr_t                    b_scale_stride;
    addr_t                    bias_addr;
    addr_t                    meta_addr;
    logic [4:0]               meta_row;
    addr_t                    c_addr;
    addr_t                    c_stride;
  } chunk_t;

endpackage
