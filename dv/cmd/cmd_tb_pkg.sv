// Descriptor builders and register offsets for the command unit testbench
package cmd_tb_pkg;

  import czn_pkg::*;

  // Engine jobs carry what the behavioural engine needs in the body
  typedef struct packed {
    logic [325:0] unused;
    logic [31:0]  seq;
    logic [1:0]   ring;
    logic [15:0]  latency;
    logic [7:0]   status;
  } tb_body_t;

  function automatic sem_ref_t sem_none();
    return '0;
  endfunction

  function automatic sem_ref_t sem_use(int unsigned sem, int unsigned count);
    sem_ref_t ref_out;
    ref_out = '0;
    ref_out.enable = 1'b1;
    ref_out.sem = SEM_IDX_W'(sem);
    ref_out.count = SEM_W'(count);
    return ref_out;
  endfunction

  function automatic desc_t make_desc(logic [3:0] opcode, logic irq, sem_ref_t wait0,
                                      sem_ref_t wait1, sem_ref_t signal0, sem_ref_t signal1,
                                      int unsigned ring, int unsigned seq, status_e status,
                                      int unsigned latency);
    desc_t desc;
    tb_body_t body;
    desc = '0;
    desc.ctrl.opcode = opcode;
    desc.ctrl.irq = irq;
    // Reserved bits are set on purpose: the unit must ignore them
    desc.ctrl.reserved_op = 4'hA;
    desc.ctrl.reserved = 48'h5A5A;
    desc.sync.wait0 = wait0;
    desc.sync.wait1 = wait1;
    desc.sync.signal0 = signal0;
    desc.sync.signal1 = signal1;
    body = '0;
    body.status = status;
    body.latency = 16'(latency);
    body.ring = 2'(ring);
    body.seq = seq;
    desc.body = body;
    return desc;
  endfunction

  function automatic int engine_of(logic [3:0] opcode);
    case (opcode)
      OP_LOAD:   return int'(ENGINE_LOAD);
      OP_STORE:  return int'(ENGINE_STORE);
      OP_GEMM:   return int'(ENGINE_GEMM);
      OP_QUANT:  return int'(ENGINE_QUANT);
      OP_VECTOR: return int'(ENGINE_VECTOR);
      default:   return -1;
    endcase
  endfunction

  // Invalid as read at the head of the ring: never dispatched
  function automatic bit head_invalid(desc_t desc);
    if (desc.sync.wait0.enable && desc.sync.wait1.enable &&
        desc.sync.wait0.sem == desc.sync.wait1.sem) begin
      return 1;
    end
    if (desc.sync.signal0.enable && desc.sync.signal1.enable &&
        desc.sync.signal0.sem == desc.sync.signal1.sem) begin
      return 1;
    end
    return (engine_of(
        desc.ctrl.opcode
    ) < 0) && (desc.ctrl.opcode != OP_SYNC) && (desc.ctrl.opcode != OP_FENCE);
  endfunction

  // Expected status of a descriptor fetched without error, from the descriptor rules
  function automatic status_e decode_status(desc_t desc);
    tb_body_t body;
    body = desc.body;
    if (head_invalid(desc)) return STATUS_INVALID;
    if (desc.ctrl.opcode == OP_SYNC || desc.ctrl.opcode == OP_FENCE) return STATUS_OK;
    return status_e'(body.status);
  endfunction

  // Register map
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_VERSION = 16'h0004;
  localparam logic [15:0] REG_BUILD = 16'h0008;
  localparam logic [15:0] REG_STATUS = 16'h0010;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0020;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0024;
  localparam logic [15:0] REG_PERF_CYCLES_LO = 16'h0030;
  localparam logic [15:0] REG_PERF_CYCLES_HI = 16'h0034;
  localparam logic [15:0] REG_PERF_BUSY_LO = 16'h0038;
  localparam logic [15:0] REG_PERF_BUSY_HI = 16'h003C;
  localparam logic [15:0] REG_PERF_MACS_LO = 16'h0040;
  localparam logic [15:0] REG_PERF_MACS_HI = 16'h0044;
  localparam logic [15:0] REG_PERF_CTRL = 16'h0048;
  localparam logic [15:0] REG_PWR_STATUS = 16'h0050;

  function automatic logic [15:0] reg_sem(int unsigned sem);
    return 16'h0080 + 16'(4 * sem);
  endfunction

  function automatic logic [15:0] reg_ring(int unsigned ring, int unsigned offset);
    return 16'h0100 + 16'(64 * ring) + 16'(offset);
  endfunction

  localparam int unsigned R_BASE_LO = 'h00;
  localparam int unsigned R_BASE_HI = 'h04;
  localparam int unsigned R_SIZE = 'h08;
  localparam int unsigned R_HEAD = 'h0C;
  localparam int unsigned R_TAIL = 'h10;
  localparam int unsigned R_CQ_BASE_LO = 'h14;
  localparam int unsigned R_CQ_BASE_HI = 'h18;
  localparam int unsigned R_CQ_HEAD = 'h1C;
  localparam int unsigned R_CQ_TAIL = 'h20;
  localparam int unsigned R_CTRL = 'h24;
  localparam int unsigned R_STATUS = 'h28;
  localparam int unsigned R_ERROR = 'h2C;

endpackage
