// Behavioural AXI4 DRAM for unit and top-level benches
module czn_tb_axi_dram #(
  parameter int DATA_W = 256,
  parameter int ID_W = 4,
  parameter int ADDR_W = 40,
  parameter int MAX_OUTSTANDING = 64,
  parameter int DEFAULT_LATENCY = 80
) (
  input  logic                clk,
  input  logic                rst_n,

  input  logic [ID_W-1:0]     s_axi_awid,
  input  logic [ADDR_W-1:0]   s_axi_awaddr,
  input  logic [7:0]          s_axi_awlen,
  input  logic [2:0]          s_axi_awsize,
  input  logic [1:0]          s_axi_awburst,
  input  logic                s_axi_awlock,
  input  logic [3:0]          s_axi_awcache,
  input  logic [2:0]          s_axi_awprot,
  input  logic [3:0]          s_axi_awqos,
  input  logic                s_axi_awvalid,
  output logic                s_axi_awready,

  input  logic [DATA_W-1:0]   s_axi_wdata,
  input  logic [DATA_W/8-1:0] s_axi_wstrb,
  input  logic                s_axi_wlast,
  input  logic                s_axi_wvalid,
  output logic                s_axi_wready,

  output logic [ID_W-1:0]     s_axi_bid,
  output logic [1:0]          s_axi_bresp,
  output logic                s_axi_bvalid,
  input  logic                s_axi_bready,

  input  logic [ID_W-1:0]     s_axi_arid,
  input  logic [ADDR_W-1:0]   s_axi_araddr,
  input  logic [7:0]          s_axi_arlen,
  input  logic [2:0]          s_axi_arsize,
  input  logic [1:0]          s_axi_arburst,
  input  logic                s_axi_arlock,
  input  logic [3:0]          s_axi_arcache,
  input  logic [2:0]          s_axi_arprot,
  input  logic [3:0]          s_axi_arqos,
  input  logic                s_axi_arvalid,
  output logic                s_axi_arready,

  output logic [ID_W-1:0]     s_axi_rid,
  output logic [DATA_W-1:0]   s_axi_rdata,
  output logic [1:0]          s_axi_rresp,
  output logic                s_axi_rlast,
  output logic                s_axi_rvalid,
  input  logic                s_axi_rready
);
  timeunit 1ns;
  timeprecision 1ps;

  localparam int BYTES = DATA_W / 8;
  localparam int BUS_SIZE_LOG2 = $clog2(BYTES);
  localparam int W_BUFFER_BEATS = 64;
  localparam int HEX_BYTES = 64;
  localparam logic [7:0] ERROR_DATA_BYTE = 8'hEE;
  localparam int STALL_AW = 0;
  localparam int STALL_W = 1;
  localparam int STALL_AR = 2;

  typedef logic [ADDR_W-1:0] addr_t;

  localparam addr_t LANE_MASK = {{(ADDR_W - BUS_SIZE_LOG2){1'b0}}, {BUS_SIZE_LOG2{1'b1}}};

  typedef struct {
    logic [ID_W-1:0] id;
    addr_t           addr;
    int unsigned     beats;
    int unsigned     size_log2;
    logic [1:0]      resp;
    longint unsigned ready_cycle;
  } burst_t;

  typedef struct {
    addr_t      lo;
    addr_t      hi;
    logic [1:0] resp;
    bit         on_read;
    bit         on_write;
  } fault_t;

  typedef struct {
    addr_t       lo;
    addr_t       hi;
    int unsigned cycles;
  } write_delay_t;

  typedef struct {
    burst_t      burst;
    int unsigned beat;
  } read_progress_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [BYTES-1:0]  strb;
    logic              last;
  } write_beat_t;

  // Memory and settings
  logic [7:0] mem[addr_t];
  fault_t faults[$];
  int unsigned read_latency = DEFAULT_LATENCY;
  int unsigned write_latency = DEFAULT_LATENCY;
  int unsigned backpressure_pct = 0;
  bit reorder = 1'b0;
  bit interleave = 1'b0;
  logic [7:0] error_data = ERROR_DATA_BYTE;
  write_delay_t write_delays[$];
  int unsigned latency_min = 0;
  int unsigned latency_max = 0;
  int unsigned stall_pct = 0;
  int unsigned stall_run = 0;
  int unsigned stall_left[3];

  // Counters, readable by the bench
  int unsigned aw_bursts;
  int unsigned ar_bursts;
  int unsigned b_responses;
  int unsigned r_bursts;
  int unsigned error_responses;
  int unsigned reordered_responses;
  int unsigned interleaved_beats;
  int unsigned dropped_bursts;
  int unsigned peak_reads_outstanding;
  int unsigned peak_writes_outstanding;
  int unsigned protocol_errors;

  // Transactions in flight
  burst_t aw_queue[$];
  int unsigned aw_beat;
  write_beat_t w_buffer[$];
  burst_t b_queue[$];
  burst_t r_queue[$];
  burst_t b_current;
  bit b_busy;
  read_progress_t r_active[$];
  int r_presented = -1;
  logic [ID_W-1:0] r_last_id;
  longint unsigned cycle;
  logic [63:0] random_state;

  // Random source
  function automatic logic [31:0] next_random();
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 7);
    random_state = random_state ^ (random_state << 17);
    return random_state[31:0];
  endfunction

  function automatic bit chance(int unsigned pct);
    return (next_random() % 100) < pct;
  endfunction

  // Byte access
  function automatic void write_byte(addr_t addr, logic [7:0] data);
    mem[addr] = data;
  endfunction

  function automatic logic [7:0] read_byte(addr_t addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function automatic void clear_memory();
    mem.delete();
  endfunction

  // Settings
  function automatic void set_latency(int unsigned read_cycles, int unsigned write_cycles);
    read_latency = (read_cycles == 0) ? 1 : read_cycles;
    write_latency = (write_cycles == 0) ? 1 : write_cycles;
  endfunction

  // Above 99 percent a channel could stall for good, so we stop there.
  function automatic void set_backpressure(int unsigned pct);
    backpressure_pct = (pct > 99) ? 99 : pct;
  endfunction

  function automatic void set_reorder(bit enable);
    reorder = enable;
  endfunction

  // Read bursts of different IDs may then be in progress together, beats picked at random
  function automatic void set_interleave(bit enable);
    interleave = enable;
  endfunction

  // Every byte of an R beat with an error response
  function automatic void set_error_data(logic [7:0] value);
    error_data = value;
  endfunction

  // A latency drawn for each burst from min to max, in place of the fixed latencies (0 0 is off)
  function automatic void set_random_latency(int unsigned min_cycles, int unsigned max_cycles);
    latency_min = (min_cycles == 0) ? 1 : min_cycles;
    latency_max = (max_cycles < latency_min) ? 0 : max_cycles;
  endfunction

  // AWREADY, WREADY and ARREADY each drop for runs of 1 to run cycles. A channel that is not
  // stalled starts a run with probability pct in each cycle.
  function automatic void set_stalls(int unsigned pct, int unsigned run);
    stall_pct = (pct > 99) ? 99 : pct;
    stall_run = (run == 0) ? 1 : run;
    foreach (stall_left[i]) stall_left[i] = 0;
  endfunction

  // The B response of a write burst that touches lo..hi (inclusive) comes cycles later
  function automatic void add_write_delay(addr_t lo, addr_t hi, int unsigned cycles);
    write_delay_t delay;
    delay.lo = lo;
    delay.hi = hi;
    delay.cycles = cycles;
    write_delays.push_back(delay);
  endfunction

  function automatic void clear_write_delays();
    write_delays.delete();
  endfunction

  // Settings of the functions above back to their defaults
  function automatic void clear_options();
    error_data = ERROR_DATA_BYTE;
    write_delays.delete();
    latency_min = 0;
    latency_max = 0;
    stall_pct = 0;
    stall_run = 0;
    foreach (stall_left[i]) stall_left[i] = 0;
  endfunction

  function automatic void set_seed(int unsigned seed);
    random_state = (64'(seed) * 64'h9E37_79B9_7F4A_7C15) | 64'h1;
  endfunction

  // Error ranges with lo and hi inclusive, dir "R", "W" or "RW"
  function automatic void add_fault(addr_t lo, addr_t hi, logic [1:0] resp, string dir);
    fault_t fault;
    fault.lo = lo;
    fault.hi = hi;
    fault.resp = resp;
    fault.on_read = (dir == "R") || (dir == "RW");
    fault.on_write = (dir == "W") || (dir == "RW");
    if (!(fault.on_read || fault.on_write) || (resp != 2'b10 && resp != 2'b11) || lo > hi) begin
      $error("czn_tb_axi_dram: bad fault range %h..%h resp %0d dir '%s'", lo, hi, resp, dir);
      protocol_errors++;
      return;
    end
    faults.push_back(fault);
  endfunction

  function automatic void clear_faults();
    faults.delete();
  endfunction

  function automatic void clear_counters();
    aw_bursts = 0;
    ar_bursts = 0;
    b_responses = 0;
    r_bursts = 0;
    error_responses = 0;
    reordered_responses = 0;
    interleaved_beats = 0;
    dropped_bursts = 0;
    peak_reads_outstanding = 0;
    peak_writes_outstanding = 0;
  endfunction

  function automatic int unsigned reads_outstanding();
    return r_queue.size() + r_active.size();
  endfunction

  function automatic int unsigned writes_outstanding();
    return aw_queue.size() + b_queue.size() + b_busy;
  endfunction

  // Burst geometry
  function automatic addr_t beat_addr(burst_t burst, int unsigned beat);
    addr_t aligned;
    aligned = (burst.addr >> burst.size_log2) << burst.size_log2;
    return (beat == 0) ? burst.addr : aligned + (addr_t'(beat) << burst.size_log2);
  endfunction

  // Byte range of a burst, whole beats
  function automatic bit burst_touches(burst_t burst, addr_t lo, addr_t hi);
    addr_t first;
    addr_t last;
    first = burst.addr;
    last = beat_addr(burst, burst.beats - 1);
    last = ((last >> burst.size_log2) << burst.size_log2) + (addr_t'(1) << burst.size_log2) - 1;
    return first <= hi && last >= lo;
  endfunction

  function automatic longint unsigned write_delay(burst_t burst);
    longint unsigned extra;
    extra = 0;
    foreach (write_delays[i]) begin
      if (burst_touches(burst, write_delays[i].lo, write_delays[i].hi)) begin
        extra += write_delays[i].cycles;
      end
    end
    return extra;
  endfunction

  // Latency of one burst, with the reordering delay
  function automatic longint unsigned burst_latency(int unsigned fixed);
    if (latency_max > 0) return 64'(latency_min + next_random() % (latency_max - latency_min + 1));
    return 64'(fixed) + jitter(fixed);
  endfunction

  // Stall runs of one ready channel
  function automatic bit stalled(int channel);
    if (stall_pct == 0) return 1'b0;
    if (stall_left[channel] == 0 && chance(stall_pct)) begin
      stall_left[channel] = 1 + next_random() % stall_run;
    end
    if (stall_left[channel] == 0) return 1'b0;
    stall_left[channel]--;
    return 1'b1;
  endfunction

  function automatic logic [1:0] burst_resp(burst_t burst, bit is_write);
    addr_t first;
    addr_t last;
    first = burst.addr;
    last = beat_addr(burst, burst.beats - 1);
    last = ((last >> burst.size_log2) << burst.size_log2) + (addr_t'(1) << burst.size_log2) - 1;
    foreach (faults[i]) begin
      if ((is_write ? faults[i].on_write : faults[i].on_read) &&
          first <= faults[i].hi && last >= faults[i].lo) begin
        return faults[i].resp;
      end
    end
    return 2'b00;
  endfunction

  function automatic burst_t make_burst(logic [ID_W-1:0] id, addr_t addr, logic [7:0] len,
                                        logic [2:0] size, logic [1:0] burst_type, bit is_write);
    burst_t burst;
    burst.id = id;
    burst.addr = addr;
    burst.beats = int'(len) + 1;
    burst.size_log2 = int'(size);
    if (burst_type != 2'b01 || int'(size) > BUS_SIZE_LOG2) begin
      $error("czn_tb_axi_dram: %s burst at %h with type %0d size %0d is not supported",
             is_write ? "write" : "read", addr, burst_type, size);
      protocol_errors++;
      burst.size_log2 = BUS_SIZE_LOG2;
    end
    burst.resp = burst_resp(burst, is_write);
    return burst;
  endfunction

  // Extra delay that lets a later ID overtake an earlier one
  function automatic longint unsigned jitter(int unsigned latency);
    int unsigned spread;
    spread = latency / 2 + 8;
    return reorder ? 64'(next_random() % spread) : 64'd0;
  endfunction

  // Write data, only into the lanes that belong to the beat
  function automatic void apply_write_beat(burst_t burst, int unsigned beat, write_beat_t data);
    addr_t address;
    addr_t bus_base;
    int unsigned first_lane;
    int unsigned last_lane;
    address = beat_addr(burst, beat);
    bus_base = address & ~LANE_MASK;
    first_lane = int'(address & LANE_MASK);
    last_lane = int'(((address >> burst.size_log2) << burst.size_log2) & LANE_MASK) +
                (1 << burst.size_log2) - 1;
    for (int lane = 0; lane < BYTES; lane++) begin
      if (!data.strb[lane]) continue;
      if (lane < first_lane || lane > last_lane) begin
        $error("czn_tb_axi_dram: strobe on lane %0d outside beat %0d of write burst at %h",
               lane, beat, burst.addr);
        protocol_errors++;
      end else if (burst.resp == 2'b00) begin
        mem[bus_base + addr_t'(lane)] = data.data[8*lane+:8];
      end
    end
  endfunction

  function automatic logic [DATA_W-1:0] read_beat_data(burst_t burst, int unsigned beat);
    logic [DATA_W-1:0] data;
    addr_t bus_base;
    bus_base = beat_addr(burst, beat) & ~LANE_MASK;
    for (int lane = 0; lane < BYTES; lane++) begin
      data[8*lane+:8] = (burst.resp == 2'b00) ? read_byte(bus_base + addr_t'(lane)) : error_data;
    end
    return data;
  endfunction

  // Without reordering the oldest burst answers next, otherwise a random ready burst that is the
  // oldest of its ID.
  function automatic int pick_response(bit for_read);
    bit seen[2**ID_W];
    int candidates[$];
    burst_t burst;
    int count;
    count = for_read ? r_queue.size() : b_queue.size();
    if (for_read) foreach (r_active[i]) seen[r_active[i].burst.id] = 1'b1;
    if (!reorder) begin
      if (count == 0) return -1;
      burst = for_read ? r_queue[0] : b_queue[0];
      return (burst.ready_cycle <= cycle && !seen[burst.id]) ? 0 : -1;
    end
    for (int i = 0; i < count; i++) begin
      burst = for_read ? r_queue[i] : b_queue[i];
      if (seen[burst.id]) continue;
      seen[burst.id] = 1'b1;
      if (burst.ready_cycle <= cycle) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[next_random() % candidates.size()];
  endfunction

  // Memory image files
  function automatic bit skip_line(string line);
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == "#") return 1'b1;
      if (line[i] != " " && line[i] != "\t" && line[i] != "\n" && line[i] != "\015") return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic load_hex(input string file);
    int fd;
    int line_number;
    string line;
    addr_t addr;
    logic [8*HEX_BYTES-1:0] data;
    fd = $fopen(file, "r");
    if (fd == 0) begin
      $error("czn_tb_axi_dram: cannot open %s", file);
      protocol_errors++;
      return;
    end
    line_number = 0;
    while ($fgets(line, fd) > 0) begin
      line_number++;
      if (skip_line(line)) continue;
      if ($sscanf(line, "%h %h", addr, data) != 2 || addr[5:0] != 0) begin
        $error("czn_tb_axi_dram: %s line %0d not understood: %s", file, line_number, line);
        protocol_errors++;
        continue;
      end
      for (int i = 0; i < HEX_BYTES; i++) begin
        mem[addr + addr_t'(i)] = data[8*i+:8];
      end
    end
    $fclose(fd);
  endtask

  task automatic check_hex(input string file, output int unsigned checks,
                           output int unsigned mismatches, input bit quiet = 1'b0,
                           input string tag = "");
    int fd;
    int line_number;
    string line;
    addr_t addr;
    logic [8*HEX_BYTES-1:0] data;
    logic [HEX_BYTES-1:0] mask;
    logic [7:0] actual;
    checks = 0;
    mismatches = 0;
    fd = $fopen(file, "r");
    if (fd == 0) begin
      $error("czn_tb_axi_dram: cannot open %s", file);
      mismatches++;
      return;
    end
    line_number = 0;
    while ($fgets(line, fd) > 0) begin
      line_number++;
      if (skip_line(line)) continue;
      if ($sscanf(line, "%h %h %h", addr, data, mask) != 3 || addr[5:0] != 0) begin
        $error("czn_tb_axi_dram: %s line %0d not understood: %s", file, line_number, line);
        mismatches++;
        continue;
      end
      for (int i = 0; i < HEX_BYTES; i++) begin
        if (!mask[i]) continue;
        checks++;
        actual = read_byte(addr + addr_t'(i));
        if (actual !== data[8*i+:8]) begin
          mismatches++;
          if (mismatches <= 20 && !quiet) begin
            $error("czn_tb_axi_dram: %sbyte %h is %h, expected %h", tag, addr + addr_t'(i),
                   actual, data[8*i+:8]);
          end
        end
      end
    end
    $fclose(fd);
    if (mismatches > 20 && !quiet) begin
      $error("czn_tb_axi_dram: %s%0d mismatching bytes in all", tag, mismatches);
    end
  endtask

  // Plusargs, overridden by calls from the bench after time 0
  initial begin
    int value;
    random_state = {$urandom, $urandom} | 64'h1;
    if ($value$plusargs("seed=%d", value)) set_seed(value);
    if ($value$plusargs("dram_latency=%d", value)) set_latency(value, value);
    if ($value$plusargs("dram_rd_latency=%d", value)) read_latency = (value == 0) ? 1 : value;
    if ($value$plusargs("dram_wr_latency=%d", value)) write_latency = (value == 0) ? 1 : value;
    if ($value$plusargs("dram_backpressure=%d", value)) set_backpressure(value);
    if ($value$plusargs("dram_reorder=%d", value)) set_reorder(value != 0);
    if ($value$plusargs("dram_interleave=%d", value)) set_interleave(value != 0);
  end

  // Channels
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_bursts += reads_outstanding() + writes_outstanding();
      aw_queue.delete();
      w_buffer.delete();
      b_queue.delete();
      r_queue.delete();
      aw_beat = 0;
      b_busy = 1'b0;
      r_active.delete();
      r_presented = -1;
      foreach (stall_left[i]) stall_left[i] = 0;
      s_axi_awready <= 1'b0;
      s_axi_wready <= 1'b0;
      s_axi_arready <= 1'b0;
      s_axi_bvalid <= 1'b0;
      s_axi_bid <= '0;
      s_axi_bresp <= 2'b00;
      s_axi_rvalid <= 1'b0;
      s_axi_rid <= '0;
      s_axi_rdata <= '0;
      s_axi_rresp <= 2'b00;
      s_axi_rlast <= 1'b0;
    end else begin
      int index;
      write_beat_t beat;
      burst_t burst;
      bit aw_stall;
      bit w_stall;
      bit ar_stall;
      cycle++;

      // Write address and data
      if (s_axi_awvalid && s_axi_awready) begin
        aw_queue.push_back(make_burst(s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize,
                                      s_axi_awburst, 1'b1));
        aw_bursts++;
      end
      if (s_axi_wvalid && s_axi_wready) begin
        beat.data = s_axi_wdata;
        beat.strb = s_axi_wstrb;
        beat.last = s_axi_wlast;
        w_buffer.push_back(beat);
      end

      // Writes are performed as their beats meet the address, before the B response
      while (aw_queue.size() > 0 && w_buffer.size() > 0) begin
        beat = w_buffer.pop_front();
        apply_write_beat(aw_queue[0], aw_beat, beat);
        aw_beat++;
        if (beat.last != (aw_beat == aw_queue[0].beats)) begin
          $error("czn_tb_axi_dram: wlast %0d on beat %0d of %0d", beat.last, aw_beat,
                 aw_queue[0].beats);
          protocol_errors++;
        end
        if (aw_beat == aw_queue[0].beats) begin
          burst = aw_queue.pop_front();
          burst.ready_cycle = cycle + burst_latency(write_latency) - 1 + write_delay(burst);
          b_queue.push_back(burst);
          aw_beat = 0;
        end
      end

      // Read address
      if (s_axi_arvalid && s_axi_arready) begin
        burst = make_burst(s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst,
                           1'b0);
        burst.ready_cycle = cycle + burst_latency(read_latency) - 1;
        r_queue.push_back(burst);
        ar_bursts++;
      end

      if (reads_outstanding() > peak_reads_outstanding) peak_reads_outstanding = reads_outstanding();
      if (writes_outstanding() > peak_writes_outstanding) begin
        peak_writes_outstanding = writes_outstanding();
      end

      // Write response
      if (s_axi_bvalid && s_axi_bready) begin
        b_busy = 1'b0;
        b_responses++;
      end
      if (!s_axi_bvalid || s_axi_bready) begin
        if (!b_busy) begin
          index = pick_response(1'b0);
          if (index >= 0) begin
            if (index != 0) reordered_responses++;
            b_current = b_queue[index];
            b_queue.delete(index);
            b_busy = 1'b1;
            if (b_current.resp != 2'b00) error_responses++;
          end
        end
        if (b_busy && !chance(backpressure_pct)) begin
          s_axi_bvalid <= 1'b1;
          s_axi_bid <= b_current.id;
          s_axi_bresp <= b_current.resp;
        end else begin
          s_axi_bvalid <= 1'b0;
        end
      end

      // Read data. Without interleaving one burst is in progress at a time and goes out whole.
      if (s_axi_rvalid && s_axi_rready) begin
        r_active[r_presented].beat++;
        if (r_active[r_presented].beat == r_active[r_presented].burst.beats) begin
          r_active.delete(r_presented);
          r_bursts++;
        end
        r_presented = -1;
      end
      if (!s_axi_rvalid || s_axi_rready) begin
        if (r_active.size() == 0 || interleave) begin
          index = pick_response(1'b1);
          if (index >= 0) begin
            read_progress_t started;
            if (index != 0) reordered_responses++;
            started.burst = r_queue[index];
            started.beat = 0;
            r_queue.delete(index);
            r_active.push_back(started);
            if (started.burst.resp != 2'b00) error_responses++;
          end
        end
        if (r_active.size() > 0 && !chance(backpressure_pct)) begin
          read_progress_t current;
          r_presented = interleave ? int'(next_random() % r_active.size()) : 0;
          current = r_active[r_presented];
          foreach (r_active[i]) begin
            if (r_active[i].burst.id == r_last_id && r_active[i].beat > 0 &&
                current.burst.id != r_last_id) begin
              interleaved_beats++;
            end
          end
          r_last_id = current.burst.id;
          s_axi_rvalid <= 1'b1;
          s_axi_rid <= current.burst.id;
          s_axi_rdata <= read_beat_data(current.burst, current.beat);
          s_axi_rresp <= current.burst.resp;
          s_axi_rlast <= (current.beat == current.burst.beats - 1);
        end else begin
          s_axi_rvalid <= 1'b0;
        end
      end

      // Ready for the next cycle, random and within capacity
      aw_stall = stalled(STALL_AW);
      w_stall = stalled(STALL_W);
      ar_stall = stalled(STALL_AR);
      s_axi_awready <= (writes_outstanding() < MAX_OUTSTANDING) && !chance(backpressure_pct) &&
          !aw_stall;
      s_axi_wready <= (w_buffer.size() < W_BUFFER_BEATS) && !chance(backpressure_pct) && !w_stall;
      s_axi_arready <= (reads_outstanding() < MAX_OUTSTANDING) && !chance(backpressure_pct) &&
          !ar_stall;
    end
  end

endmodule
