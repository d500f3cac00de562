// Program memory, fetch queue, loop registers and issue register of the vector unit.
// Fetch reads one instruction a cycle from an address held in a register, and each read is
// decided from registers alone, so no part of the issue decision reaches the macro. A read is
// made while the issue register, the two queue entries and the read in flight leave room for
// its instruction, and the queue holds what issue cannot take yet. A loop's back edge is taken
// as its last instruction is read, so it costs no cycle. A LOOP or END stops fetch as it
// arrives. The read made beside a LOOP is its body's first instruction, which stays on the
// memory output and goes to issue with the LOOP when the body is entered.
module czn_vpu_fetch
  import czn_vpu_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    // Run control
    input  logic                                            run_start,
    input  logic               [czn_pkg::VPU_PM_ADDR_W-1:0] run_pm_addr,
    input  logic                                            running,
    // Program memory writes of a program load
    input  logic                                            pm_write_valid,
    input  logic               [        PM_WORD_ADDR_W-1:0] pm_write_addr,
    input  czn_pkg::spm_word_t                              pm_write_data,
    // Issue register
    output logic                                            issue_valid,
    output instr_t                                          issue_instr,
    output logic               [                  PC_W-1:0] issue_pc,
    output logic               [                  PC_W-1:0] issue_loop_finish,
    output logic                                            issue_loop_at_end,
    input  logic                                            issue_fire,
    // LOOP at issue
    input  logic                                            loop_issue,
    input  logic                                            loop_skip,
    input  logic               [                      31:0] loop_count,
    output logic               [                       1:0] loop_depth,
    output logic               [                  PC_W-1:0] loop_outer_finish
);

  localparam int unsigned LOOP_LEVELS = 2;
  localparam int unsigned QUEUE_DEPTH = FETCH_QUEUE_DEPTH;
  localparam int unsigned COUNT_W = FETCH_COUNT_W;
  localparam int unsigned SLOTS_W = $clog2(QUEUE_DEPTH + 3);
  localparam logic [SLOTS_W-1:0] SLOTS = SLOTS_W'(QUEUE_DEPTH + 1);

  typedef struct packed {
    logic [PC_W-1:0] start;
    logic [PC_W-1:0] finish;
    logic [31:0]     remaining;
  } loop_t;

  typedef struct packed {
    instr_t          instr;
    logic [PC_W-1:0] pc;
    logic            at_end;
  } fetched_t;

  // Program memory
  logic pm_enable;
  logic [PM_WORD_ADDR_W-1:0] pm_addr;
  czn_pkg::spm_word_t pm_rdata;

  logic fetch_on_q;
  logic [PC_W-1:0] fetch_pc_q;
  logic read_valid_q;
  logic [PC_W-1:0] read_pc_q;
  logic read_at_end_q;
  logic advance_at_end;
  logic [COUNT_W-1:0] queue_count_q;
  logic issue_valid_q;
  instr_t instr_q;
  logic fetch_request;
  logic fetch_take;

  czn_ram_sp #(
      .WIDTH(czn_pkg::SPM_WORD_W),
      .DEPTH(PM_WORDS)
  ) u_program_memory (
      .clk(clk),
      .enable(pm_enable),
      .write(pm_write_valid),
      .addr(pm_addr),
      .wdata(pm_write_data),
      .rdata(pm_rdata)
  );

  // Read request. The room counts the issue register, the queue and the read in flight as they
  // stand at the start of the cycle, without this cycle's issue, which keeps the request a
  // function of registers. Three slots are enough for one read a cycle.
  logic [SLOTS_W-1:0] slots_used;

  assign slots_used = SLOTS_W'(issue_valid_q) + SLOTS_W'(queue_count_q) + SLOTS_W'(read_valid_q);
  assign fetch_request = running && fetch_on_q && (slots_used < SLOTS);

  always_comb begin
    pm_enable = pm_write_valid || run_start || fetch_request;
    if (pm_write_valid) begin
      pm_addr = pm_write_addr;
    end else if (run_start) begin
      pm_addr = run_pm_addr[czn_pkg::VPU_PM_ADDR_W-1:2];
    end else begin
      pm_addr = fetch_pc_q[czn_pkg::VPU_PM_ADDR_W-1:2];
    end
  end

  // Arrival. A LOOP or END stops fetch, and the read made beside it leaves no state behind,
  // because what follows depends on the LOOP's issue.
  fetched_t arrive;
  logic arrive_valid;
  logic arrive_stop;
  logic body_take;

  assign arrive.instr = pm_rdata[64*read_pc_q[1:0]+:64];
  assign arrive.pc = read_pc_q;
  assign arrive.at_end = read_at_end_q;
  assign arrive_valid = read_valid_q || body_take;
  assign arrive_stop = read_valid_q && (opcode_e'(arrive.instr.op) inside {OP_LOOP, OP_END});
  assign fetch_take = fetch_request && !arrive_stop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else if (pm_write_valid) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= run_start || fetch_take;
    end
  end

  // A read at the last instruction of an open body is marked, because fetch may close that loop
  // before the instruction issues, and a LOOP there breaks the loop rules even on the last trip
  always_ff @(posedge clk) begin
    if (run_start) begin
      read_pc_q <= PC_W'(run_pm_addr);
      read_at_end_q <= 1'b0;
    end else if (fetch_request) begin
      read_pc_q <= fetch_pc_q;
      read_at_end_q <= advance_at_end;
    end
  end

  // Body held behind a LOOP. The read beside a LOOP that arrives is of the next instruction,
  // and nothing reads the memory again until the LOOP issues, so that word stays on the memory
  // output. When the LOOP enters a body of two or more instructions that does not begin with a
  // LOOP or END, the word is taken to issue at once and fetch goes on after it. Otherwise the
  // body is read again from the fetch address.
  logic body_held_q;
  logic body_plain;
  logic body_fast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      body_held_q <= 1'b0;
    end else if (!running || pm_write_valid || run_start || loop_issue) begin
      body_held_q <= 1'b0;
    end else if (arrive_stop && fetch_request) begin
      body_held_q <= (opcode_e'(arrive.instr.op) == OP_LOOP) &&
          (fetch_pc_q == read_pc_q + PC_W'(1));
    end
  end

  assign body_plain = !(opcode_e'(arrive.instr.op) inside {OP_LOOP, OP_END});
  assign body_fast = body_held_q && body_plain && !loop_skip && (instr_q.imm[LOOP_LEN_W-1:1] != '0);
  assign body_take = loop_issue && body_fast;

  // Loops
  loop_t [LOOP_LEVELS-1:0] loop_q;
  logic [1:0] depth_q;
  loop_t [LOOP_LEVELS-1:0] loop_next;
  logic [1:0] depth_next;
  loop_t [LOOP_LEVELS-1:0] loop_enter;
  logic [PC_W-1:0] loop_finish_q;
  logic loop_at_end_q;
  logic [PC_W-1:0] pc_q;
  logic [PC_W-1:0] advance_from;
  logic [PC_W-1:0] advance_pc;

  // While fetch runs, the next address follows its own. While it waits behind a LOOP, the same
  // logic finds where a skipped body goes on, and a skipped body counts as executed for an
  // enclosing loop that ends at the same instruction.
  assign advance_from = fetch_on_q ? fetch_pc_q : loop_finish_q;
  assign advance_at_end = ((depth_q == 2'd2) && (advance_from == loop_q[1].finish)) ||
      ((depth_q != 2'd0) && (advance_from == loop_q[0].finish));

  always_comb begin
    loop_next  = loop_q;
    depth_next = depth_q;
    advance_pc = advance_from + PC_W'(1);
    if ((depth_q == 2'd2) && (advance_from == loop_q[1].finish)) begin
      if (loop_q[1].remaining > 32'd1) begin
        advance_pc = loop_q[1].start;
        loop_next[1].remaining = loop_q[1].remaining - 32'd1;
      end else if (advance_from == loop_q[0].finish) begin
        if (loop_q[0].remaining > 32'd1) begin
          advance_pc = loop_q[0].start;
          loop_next[0].remaining = loop_q[0].remaining - 32'd1;
          depth_next = 2'd1;
        end else begin
          depth_next = 2'd0;
        end
      end else begin
        depth_next = 2'd1;
      end
    end else if ((depth_q == 2'd1) && (advance_from == loop_q[0].finish)) begin
      if (loop_q[0].remaining > 32'd1) begin
        advance_pc = loop_q[0].start;
        loop_next[0].remaining = loop_q[0].remaining - 32'd1;
      end else begin
        depth_next = 2'd0;
      end
    end
  end

  always_comb begin
    loop_enter = loop_q;
    loop_enter[depth_q[0]].start = pc_q + PC_W'(1);
    loop_enter[depth_q[0]].finish = loop_finish_q;
    loop_enter[depth_q[0]].remaining = loop_count;
  end

  // Fetch address and loop state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_pc_q <= '0;
      depth_q <= '0;
      loop_q <= '0;
    end else if (run_start) begin
      fetch_pc_q <= PC_W'(run_pm_addr) + PC_W'(1);
      depth_q <= '0;
    end else if (loop_issue && !loop_skip) begin
      fetch_pc_q <= pc_q + (body_fast ? PC_W'(2) : PC_W'(1));
      depth_q <= depth_q + 2'd1;
      loop_q <= loop_enter;
    end else if (loop_issue || fetch_take) begin
      fetch_pc_q <= advance_pc;
      depth_q <= depth_next;
      loop_q <= loop_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_on_q <= 1'b0;
    end else if (run_start || loop_issue) begin
      fetch_on_q <= 1'b1;
    end else if (arrive_stop) begin
      fetch_on_q <= 1'b0;
    end
  end

  assign loop_depth = depth_q;
  assign loop_outer_finish = loop_q[0].finish;

  // Fetch queue. Issue takes the oldest instruction, from the queue or else straight from the
  // memory, and an arrival that issue cannot take joins the queue.
  fetched_t [QUEUE_DEPTH-1:0] queue_q;
  fetched_t [QUEUE_DEPTH-1:0] queue_next;
  logic [COUNT_W-1:0] queue_count_next;
  logic [COUNT_W-1:0] queue_kept;
  logic queue_pop;
  logic queue_push;
  logic issue_free;
  logic issue_load;
  fetched_t issue_next;

  assign issue_free = !issue_valid_q || issue_fire;
  assign queue_pop  = issue_free && (queue_count_q != '0);
  assign queue_push = arrive_valid && !(issue_free && (queue_count_q == '0));
  assign issue_load = issue_free && ((queue_count_q != '0) || arrive_valid);
  assign issue_next = (queue_count_q != '0) ? queue_q[0] : arrive;

  always_comb begin
    queue_next = queue_q;
    queue_kept = queue_count_q - COUNT_W'(queue_pop);
    if (queue_pop) begin
      queue_next[0] = queue_q[1];
    end
    if (queue_push) begin
      queue_next[queue_kept[0]] = arrive;
    end
    queue_count_next = queue_kept + COUNT_W'(queue_push);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
    end else if (run_start) begin
      queue_count_q <= '0;
    end else begin
      queue_count_q <= queue_count_next;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop || queue_push) begin
      queue_q <= queue_next;
    end
  end

  // Issue register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
    end else if (run_start) begin
      issue_valid_q <= 1'b0;
    end else if (issue_load) begin
      issue_valid_q <= 1'b1;
    end else if (issue_fire) begin
      issue_valid_q <= 1'b0;
    end
  end

  // The end of a LOOP body is added up as the LOOP enters the issue register, which keeps the
  // adder off the paths through the loop checks
  always_ff @(posedge clk) begin
    if (issue_load) begin
      instr_q <= issue_next.instr;
      pc_q <= issue_next.pc;
      loop_at_end_q <= issue_next.at_end;
      loop_finish_q <= issue_next.pc + PC_W'(issue_next.instr.imm[LOOP_LEN_W-1:0]);
    end
  end

  assign issue_valid = issue_valid_q;
  assign issue_instr = instr_q;
  assign issue_pc = pc_q;
  assign issue_loop_finish = loop_finish_q;
  assign issue_loop_at_end = loop_at_end_q;

endmodule
