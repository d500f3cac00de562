// Types shared by the command unit's submodules
package czn_cmd_pkg;

  import czn_pkg::*;

  localparam int unsigned SEQ_W = 32;
  localparam int unsigned SLOTS = 2;
  localparam int unsigned TAGS = 2 ** JOB_TAG_W;
  localparam int unsigned SIZE_W = 4;
  localparam int unsigned CPL_SOURCES = ENGINES + 1;
  localparam int unsigned CPL_SOURCE_W = $clog2(CPL_SOURCES);
  localparam int unsigned RECORD_OUTSTANDING = AXI_MAX_OUTSTANDING;

  typedef logic [RING_PTR_W-1:0] ring_ptr_t;
  typedef logic [SIZE_W-1:0] ring_size_t;
  typedef logic [RING_W-1:0] ring_idx_t;

  // What the head of a ring will do once taken
  typedef enum logic [1:0] {
    KIND_ENGINE = 2'd0,
    KIND_SYNC   = 2'd1,
    KIND_FENCE  = 2'd2,
    KIND_FAIL   = 2'd3
  } desc_kind_e;

  typedef struct packed {
    desc_kind_e kind;
    engine_e    engine;
    status_e    status;
  } desc_info_t;

  // Semaphore operation without the reserved bits of sem_ref_t
  typedef struct packed {
    logic                 enable;
    logic [SEM_IDX_W-1:0] sem;
    logic [SEM_W-1:0]     count;
  } sem_op_t;

  // In-flight table entry, also the body of a completion
  typedef struct packed {
    ring_idx_t        ring;
    logic [SEQ_W-1:0] seq;
    logic             irq;
    sem_op_t          signal0;
    sem_op_t          signal1;
  } job_entry_t;

  // A head failure has already halted its ring and counted its error when it reaches here
  typedef struct packed {
    job_entry_t job;
    status_e    status;
    logic       counted;
  } cpl_entry_t;

  // Record on its way to the command port, with what the B response needs
  typedef struct packed {
    logic        irq;
    cmd_wr_req_t req;
  } record_t;

  typedef struct packed {
    ring_idx_t   ring;
    logic [15:0] index;
    logic        irq;
  } record_wait_t;

  // The reserved bits of a reference are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic sem_op_t sem_op(sem_ref_t ref_in);
    sem_op_t op;
    op.enable = ref_in.enable;
    op.sem = ref_in.sem;
    op.count = ref_in.count;
    return op;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // One-hot semaphore of an operation, zero when it is off
  typedef logic [SEMS-1:0] sem_select_t;

  function automatic sem_select_t sem_select(logic enable, logic [SEM_IDX_W-1:0] sem);
    return enable ? SEMS'(1) << sem : '0;
  endfunction

  // Entries of a ring (2^size) as a 17-bit count
  function automatic logic [RING_PTR_W:0] ring_entries(ring_size_t size);
    return (RING_PTR_W + 1)'(1) << size;
  endfunction

  function automatic ring_ptr_t ring_mask(ring_size_t size);
    return RING_PTR_W'(ring_entries(size) - 1'b1);
  endfunction

endpackage
