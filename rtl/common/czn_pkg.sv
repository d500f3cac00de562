// Shared widths, formats, descriptors and inter-unit buses of Chaozhou-NPU
package czn_pkg;

  // Builds
  typedef enum logic [0:0] {
    CZN_BUILD_SMALL = 1'b0,
    CZN_BUILD_LARGE = 1'b1
  } czn_build_e;

  function automatic int unsigned build_grid(czn_build_e build);
    return (build == CZN_BUILD_LARGE) ? 8 : 4;
  endfunction

  function automatic int unsigned build_elem_banks(czn_build_e build);
    return (build == CZN_BUILD_LARGE) ? 32 : 16;
  endfunction

  function automatic int unsigned build_elem_bank_words(czn_build_e build);
    return (build == CZN_BUILD_LARGE) ? 1024 : 512;
  endfunction

  function automatic int unsigned build_scale_bank_words(czn_build_e build);
    return (build == CZN_BUILD_LARGE) ? 256 : 64;
  endfunction

  function automatic int unsigned build_axi_data_w(czn_build_e build);
    return (build == CZN_BUILD_LARGE) ? 512 : 256;
  endfunction

  // Scratchpad port widths in words; the quantizer ports are the same on both builds
  function automatic int unsigned build_wide_port_words(czn_build_e build);
    return (build == CZN_BUILD_LARGE) ? 2 : 1;
  endfunction

  function automatic int unsigned build_opf_port_words(czn_build_e build);
    return (build == CZN_BUILD_LARGE) ? 8 : 4;
  endfunction

  localparam int unsigned SCALE_BANKS = 4;
  localparam int unsigned QNT_RD_WORDS = 2;
  localparam int unsigned VPU_PORT_WORDS = 4;

  // Block and element geometry
  localparam int unsigned BLOCK_ELEMS = 32;
  localparam int unsigned ELEM_W = 8;
  localparam int unsigned SCALE_W = 8;
  localparam int unsigned SCALE_NAN = 'hFF;
  localparam int unsigned SCALE_BIAS = 127;

  // Scratchpad words and local addresses
  localparam int unsigned SPM_WORD_W = 256;
  localparam int unsigned SPM_WORD_BYTES = SPM_WORD_W / 8;
  localparam int unsigned SPM_ADDR_W = 21;
  localparam int unsigned SPM_WADDR_W = SPM_ADDR_W - 5;
  localparam int unsigned SPM_SCALE_BASE = 32'h0010_0000;
  localparam int unsigned SPM_RD_LATENCY = 4;
  localparam int unsigned SPM_FIELD_W = 24;
  localparam int unsigned SPM_PORTS = 11;

  // Request queue of each scratchpad port, and the longest wait from the queue head and
  // from the push to the grant, in cycles
  localparam int unsigned SPM_QUEUE_DEPTH = 2;
  localparam int unsigned SPM_HEAD_WAIT = 2 * SPM_PORTS - 1;
  localparam int unsigned SPM_PUSH_WAIT = SPM_QUEUE_DEPTH * 2 * SPM_PORTS - 1;

  typedef logic [SPM_WORD_W-1:0] spm_word_t;
  typedef logic [SPM_WORD_BYTES-1:0] spm_mask_t;
  typedef logic [SPM_WADDR_W-1:0] spm_waddr_t;

  // Port order is also the arbiter's index order
  typedef enum logic [3:0] {
    SPM_PORT_DMA_WR = 4'd0,
    SPM_PORT_DMA_RD = 4'd1,
    SPM_PORT_OPF_A = 4'd2,
    SPM_PORT_OPF_B = 4'd3,
    SPM_PORT_ACC_WR = 4'd4,
    SPM_PORT_QNT_RD = 4'd5,
    SPM_PORT_QNT_ROW_WR = 4'd6,
    SPM_PORT_QNT_COL_WR = 4'd7,
    SPM_PORT_VPU_RD = 4'd8,
    SPM_PORT_VPU_WR = 4'd9,
    SPM_PORT_OPF_S = 4'd10
  } spm_port_e;

  // Request on one scratchpad port. Word i of the request is at word address addr + i.
  // A scale-store request uses word 0 only.
  typedef struct packed {
    logic       write;
    spm_waddr_t addr;
  } spm_cmd_t;

  // AXI4 manager
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_MAX_BEATS = 16;
  localparam int unsigned AXI_MAX_OUTSTANDING = 16;
  localparam logic [AXI_ID_W-1:0] AXI_ID_JOB = 4'd0;
  localparam logic [AXI_ID_W-1:0] AXI_ID_CMD = 4'd1;

  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'b00,
    AXI_RESP_EXOKAY = 2'b01,
    AXI_RESP_SLVERR = 2'b10,
    AXI_RESP_DECERR = 2'b11
  } axi_resp_e;

  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  // AXI4-Lite registers
  localparam int unsigned AXIL_ADDR_W = 16;
  localparam int unsigned AXIL_DATA_W = 32;

  // Rings, semaphores and job tags
  localparam int unsigned RINGS = 4;
  localparam int unsigned RING_W = 2;
  localparam int unsigned RING_PTR_W = 16;
  localparam int unsigned RING_SIZE_LOG2_MAX = 15;
  localparam int unsigned SEMS = 16;
  localparam int unsigned SEM_IDX_W = 4;
  localparam int unsigned SEM_W = 8;
  localparam int unsigned SEM_MAX = 255;
  localparam int unsigned JOB_TAG_W = 6;
  localparam int unsigned ENGINES = 5;
  localparam int unsigned ENGINE_QUEUE_DEPTH = 2;
  localparam int unsigned ERR_COUNT_W = 8;

  typedef logic [JOB_TAG_W-1:0] job_tag_t;

  typedef enum logic [2:0] {
    ENGINE_LOAD   = 3'd0,
    ENGINE_STORE  = 3'd1,
    ENGINE_GEMM   = 3'd2,
    ENGINE_QUANT  = 3'd3,
    ENGINE_VECTOR = 3'd4
  } engine_e;

  // Descriptor opcodes; every other value is invalid
  typedef enum logic [3:0] {
    OP_LOAD   = 4'd1,
    OP_STORE  = 4'd2,
    OP_GEMM   = 4'd3,
    OP_QUANT  = 4'd4,
    OP_VECTOR = 4'd5,
    OP_SYNC   = 4'd6,
    OP_FENCE  = 4'd7
  } opcode_e;

  // Completion status
  typedef enum logic [7:0] {
    STATUS_OK = 8'h00,
    STATUS_INVALID = 8'h01,
    STATUS_SLVERR = 8'h02,
    STATUS_DECERR = 8'h03,
    STATUS_FETCH_SLVERR = 8'h04,
    STATUS_FETCH_DECERR = 8'h05,
    STATUS_SEM_OVERFLOW = 8'h06,
    STATUS_VPU_FAULT = 8'h07,
    STATUS_ABORTED = 8'h08,
    STATUS_CQ_SLVERR = 8'h09,
    STATUS_CQ_DECERR = 8'h0A
  } status_e;

  // Element formats of MX operands
  typedef enum logic [2:0] {
    FMT_E4M3 = 3'd0,
    FMT_E5M2 = 3'd1,
    FMT_E2M3 = 3'd2,
    FMT_E3M2 = 3'd3,
    FMT_E2M1 = 3'd4,
    FMT_INT8 = 3'd5
  } elem_fmt_e;

  // DMA packing modes
  typedef enum logic [1:0] {
    PACK_NONE = 2'd0,
    PACK_FP6  = 2'd1,
    PACK_FP4  = 2'd2
  } pack_e;

  // Semaphore reference in a descriptor
  typedef struct packed {
    logic                 enable;
    logic [2:0]           reserved;
    logic [SEM_IDX_W-1:0] sem;
    logic [SEM_W-1:0]     count;
  } sem_ref_t;

  // Descriptor: 64 bytes, little-endian; word 0 holds bits [63:0]
  typedef struct packed {
    logic [47:0] reserved;
    logic [6:0]  reserved_flags;
    logic        irq;
    logic [3:0]  reserved_op;
    logic [3:0]  opcode;
  } desc_ctrl_t;

  typedef struct packed {
    sem_ref_t signal1;
    sem_ref_t signal0;
    sem_ref_t wait1;
    sem_ref_t wait0;
  } desc_sync_t;

  typedef struct packed {
    logic [383:0] body;
    desc_sync_t   sync;
    desc_ctrl_t   ctrl;
  } desc_t;

  localparam int unsigned DESC_W = 512;
  localparam int unsigned DESC_BYTES = 64;

  // LOAD and STORE body, words 2 to 7
  typedef struct packed {
    // word 7
    logic [15:0]            reserved7;
    logic [SPM_FIELD_W-1:0] spm_stride3;
    logic [SPM_FIELD_W-1:0] spm_stride2;
    // word 6
    logic [7:0]             reserved6;
    logic [SPM_FIELD_W-1:0] spm_stride1;
    logic [31:0]            dram_stride3;
    // word 5
    logic [31:0]            dram_stride2;
    logic [31:0]            dram_stride1;
    // word 4
    logic [15:0]            reserved4;
    logic [15:0]            count3;
    logic [15:0]            count2;
    logic [15:0]            count1;
    // word 3
    logic [15:0]            reserved3;
    logic [23:0]            row_len;
    logic [SPM_FIELD_W-1:0] spm_addr;
    // word 2
    logic [10:0]            reserved2b;
    logic [1:0]             elem_size_log2;
    logic                   transpose;
    pack_e                  pack;
    logic [4:0]             reserved2a;
    logic [2:0]             dram_bit_offset;
    logic [AXI_ADDR_W-1:0]  dram_addr;
  } dma_body_t;

  // 2:4 sparse metadata: two bits per kept element, its position in its group of four.
  // The metadata stride of a descriptor counts units of 128 bytes.
  localparam int unsigned SPARSE_META_W = 32;
  localparam int unsigned META_STRIDE_W = 16;
  localparam int unsigned META_STRIDE_UNIT = 128;
  localparam int unsigned SPARSE_KEPT = BLOCK_ELEMS / 2;

  typedef logic [SPARSE_META_W-1:0] meta_word_t;

  // GEMM body, words 2 to 7
  typedef struct packed {
    // word 7
    logic [META_STRIDE_W-1:0] meta_stride;
    logic [SPM_FIELD_W-1:0] meta_addr;
    logic [SPM_FIELD_W-1:0] bias_addr;
    // word 6
    logic [15:0]            reserved6;
    logic [SPM_FIELD_W-1:0] c_stride;
    logic [SPM_FIELD_W-1:0] c_addr;
    // word 5
    logic [6:0]             reserved5;
    logic                   sparse;
    logic                   bias_en;
    logic                   out_bf16;
    logic [2:0]             fmt_b;
    logic [2:0]             fmt_a;
    logic [SPM_FIELD_W-1:0] b_scale_stride;
    logic [SPM_FIELD_W-1:0] b_scale_addr;
    // word 4
    logic [15:0]            k;
    logic [SPM_FIELD_W-1:0] a_scale_stride;
    logic [SPM_FIELD_W-1:0] a_scale_addr;
    // word 3
    logic [15:0]            n;
    logic [SPM_FIELD_W-1:0] b_stride;
    logic [SPM_FIELD_W-1:0] b_addr;
    // word 2
    logic [15:0]            m;
    logic [SPM_FIELD_W-1:0] a_stride;
    logic [SPM_FIELD_W-1:0] a_addr;
  } gemm_body_t;

  // QUANT body, words 2 to 7
  typedef struct packed {
    // word 7
    logic [23:0]            reserved7;
    logic [META_STRIDE_W-1:0] meta_stride;
    logic [SPM_FIELD_W-1:0] meta_addr;
    // word 6
    logic [15:0]            reserved6;
    logic [SPM_FIELD_W-1:0] col_scale_stride;
    logic [SPM_FIELD_W-1:0] col_scale_addr;
    // word 5
    logic [15:0]            reserved5;
    logic [SPM_FIELD_W-1:0] col_stride;
    logic [SPM_FIELD_W-1:0] col_addr;
    // word 4
    logic [8:0]             reserved4;
    logic                   prune;
    logic                   col_en;
    logic                   row_en;
    logic [2:0]             fmt;
    logic                   src_bf16;
    logic [SPM_FIELD_W-1:0] row_scale_stride;
    logic [SPM_FIELD_W-1:0] row_scale_addr;
    // word 3
    logic [15:0]            n;
    logic [SPM_FIELD_W-1:0] row_stride;
    logic [SPM_FIELD_W-1:0] row_addr;
    // word 2
    logic [15:0]            m;
    logic [SPM_FIELD_W-1:0] src_stride;
    logic [SPM_FIELD_W-1:0] src_addr;
  } quant_body_t;

  // VECTOR body, words 2 to 7
  localparam int unsigned VPU_PM_DEPTH = 1024;
  localparam int unsigned VPU_PM_ADDR_W = 10;
  localparam int unsigned VPU_INSTR_W = 64;
  localparam int unsigned VPU_PARAMS = 8;

  typedef struct packed {
    // words 4 to 7
    logic [VPU_PARAMS-1:0][31:0] param;
    // word 3
    logic [39:0]                 reserved3;
    logic [SPM_FIELD_W-1:0]      ucode_addr;
    // word 2
    logic [15:0]                 reserved2b;
    logic [15:0]                 count;
    logic [5:0]                  reserved2a;
    logic [VPU_PM_ADDR_W-1:0]    pm_addr;
    logic [14:0]                 reserved2;
    logic                        load;
  } vector_body_t;

  // Completion record: 8 bytes, written to the ring's completion queue
  typedef struct packed {
    logic [31:0] seq;
    logic [5:0]  reserved;
    logic [1:0]  ring;
    logic [7:0]  status;
    logic [15:0] index;
  } cq_record_t;

  // Command unit to engines
  typedef struct packed {
    job_tag_t tag;
    desc_t    desc;
  } job_t;

  // Engine to command unit
  typedef struct packed {
    job_tag_t tag;
    status_e  status;
  } job_done_t;

  // Command traffic through the DMA: descriptor reads and completion writes
  typedef struct packed {
    logic [RING_W-1:0]     ring;
    logic                  slot;
    logic [AXI_ADDR_W-1:0] addr;
  } cmd_rd_req_t;

  typedef struct packed {
    logic [RING_W-1:0] ring;
    logic              slot;
    axi_resp_e         resp;
    desc_t             desc;
  } cmd_rd_rsp_t;

  typedef struct packed {
    logic [RING_W-1:0]     ring;
    logic [AXI_ADDR_W-1:0] addr;
    cq_record_t            record;
  } cmd_wr_req_t;

  typedef struct packed {
    logic [RING_W-1:0] ring;
    axi_resp_e         resp;
  } cmd_wr_rsp_t;

  // Operand fetch to dot-product grid
  // Element byte i is element i for 8- and 6-bit formats; E2M1 element i is nibble i.
  // In the E2M1 dual mode the A bus carries the row 2i+tm block in bits [127:0]
  // with scale0 and the row 2i+tm+2G block in bits [255:128] with scale1.
  typedef struct packed {
    logic [SPM_WORD_W-1:0] data;
    logic [SCALE_W-1:0]    scale1;
    logic [SCALE_W-1:0]    scale0;
  } opnd_bus_t;

  // In a sparse GEMM a B bus carries two compressed blocks, for columns 2j+tn in bits [127:0]
  // with scale0 and meta[0] and for columns 2j+tn+2G in bits [255:128] with scale1 and
  // meta[1]. Kept element e of a block is byte e, or nibble e for E2M1.
  typedef meta_word_t [1:0] opnd_meta_t;

  localparam int unsigned TILE_TAG_W = 1;

  // Shared grid control. In MXINT8 pairs a block stays on the buses for four cycles,
  // phase 0 to 3, and the engine emits its sum after phase 3.
  typedef struct packed {
    logic                  valid;
    logic [1:0]            slot;
    logic [1:0]            phase;
    logic                  first;
    logic                  last;
    logic                  dual;
    logic                  sparse;
    elem_fmt_e             fmt_a;
    elem_fmt_e             fmt_b;
    logic [TILE_TAG_W-1:0] tile;
  } grid_ctrl_t;

  // Dot-product engine to accumulator: S * 2^exp with special flags
  localparam int unsigned DPE_SUM_W = 70;
  localparam int unsigned DPE_EXP_W = 10;

  typedef struct packed {
    logic                        valid;
    logic [1:0]                  slot;
    logic                        first;
    logic                        last;
    logic [TILE_TAG_W-1:0]       tile;
    logic                        nan;
    logic infinite;
    logic                        infinite_neg;
    logic signed [DPE_SUM_W-1:0] total;
    logic signed [DPE_EXP_W-1:0] exp;
  } dpe_result_t;

  // Operand fetch to accumulator, one per output tile in issue order
  localparam int unsigned TILE_ROWS_MAX = 32;
  localparam int unsigned TILE_COLS_MAX = 32;

  typedef struct packed {
    job_tag_t               job_tag;
    logic                   job_last;
    logic [SPM_FIELD_W-1:0] c_addr;
    logic [SPM_FIELD_W-1:0] c_stride;
    logic [5:0]             rows;
    logic [5:0]             cols;
    logic                   out_bf16;
    logic                   dual;
    logic                   sparse;
    logic                   bias_en;
  } acc_tile_t;

  // FP32 and BF16
  localparam logic [31:0] FP32_QNAN = 32'h7FC0_0000;
  localparam logic [15:0] BF16_QNAN = 16'h7FC0;

endpackage
