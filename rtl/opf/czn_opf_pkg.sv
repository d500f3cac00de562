// Types shared by the operand fetch modules
package czn_opf_pkg;

  localparam int unsigned ADDR_W = czn_pkg::SPM_FIELD_W;
  localparam int unsigned BLOCK_COUNT_W = 4;

  typedef logic [ADDR_W-1:0] addr_t;

  // One K chunk of one output tile. Addresses are byte addresses of tile row or column 0 at
  // the chunk's first K block.
  typedef struct packed {
    czn_pkg::job_tag_t        job_tag;
    logic                     job_last;
    czn_pkg::elem_fmt_e       fmt_a;
    czn_pkg::elem_fmt_e       fmt_b;
    logic                     dual;
    logic                     out_bf16;
    logic                     bias_en;
    logic                     tile_first;
    logic                     tile_last;
    logic [5:0]               rows;
    logic [4:0]               cols;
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
    addr_t                    c_addr;
    addr_t                    c_stride;
  } chunk_t;

endpackage
