// Reader for test-case directories under dv/tests/cases
package czn_tb_case_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  typedef enum {
    HOST_WRITE,
    HOST_WRITE_RESP,
    HOST_READ,
    HOST_READ_MASKED,
    HOST_POLL,
    HOST_WAIT,
    HOST_WAIT_IDLE,
    HOST_IRQ,
    HOST_WRITE_TIMED,
    HOST_QSTOP,
    HOST_QWAIT,
    HOST_QRUN,
    HOST_QWAKE,
    HOST_QCHECK,
    HOST_RESET
  } host_op_kind_e;

  typedef struct {
    host_op_kind_e kind;
    logic [15:0]   register;
    logic [31:0]   data;
    logic [31:0]   mask;
    logic [1:0]    resp;
    int unsigned   cycles;
    string         irq;
    int            line;
    string         anchor;
    int            offset;
    string         answer;
    logic [2:0]    levels;
    logic [2:0]    level_mask;
  } host_op_t;

  typedef struct {
    int unsigned ring;
    logic [15:0] index;
    logic [7:0]  status;
    logic [31:0] seq;
  } record_t;

  typedef struct {
    logic [39:0] lo;
    logic [39:0] hi;
    logic [1:0]  resp;
    string       dir;
  } fault_t;

  // Optional DRAM and checker settings of meta.txt
  typedef struct {
    logic [39:0] lo;
    logic [39:0] hi;
    int unsigned cycles;
  } write_delay_t;

  typedef struct {
    logic [39:0] lo;
    logic [39:0] hi;
    bit          is_write;
    int unsigned limit;
  } burst_watch_t;

  typedef string word_list_t[$];

  // Whitespace-separated words of a line
  function automatic word_list_t split_words(string line);
    word_list_t words;
    string word;
    word = "";
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == " " || line[i] == "\t" || line[i] == "\n" || line[i] == "\015") begin
        if (word.len() > 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(line[i])};
      end
    end
    if (word.len() > 0) words.push_back(word);
    return words;
  endfunction

  class czn_tb_case;
    string dir;
    string build;
    int unsigned latency;
    int unsigned backpressure;
    int unsigned timeout;
    bit has_build;
    bit has_latency;
    bit has_backpressure;
    bit has_timeout;
    bit has_seed;
    int unsigned seed;
    bit has_error_data;
    logic [7:0] error_data;
    write_delay_t write_delays[$];
    int unsigned latency_min;
    int unsigned latency_max;
    int unsigned stall_pct;
    int unsigned stall_run;
    burst_watch_t burst_watches[$];
    host_op_t ops[$];
    record_t records[$];
    fault_t faults[$];
    int unsigned errors;

    function new(string dir);
      this.dir = dir;
    endfunction

    function string path(string name);
      return {dir, "/", name};
    endfunction

    function void fail(string file, int line, string message);
      errors++;
      $error("czn_tb_case: %s line %0d: %s", path(file), line, message);
    endfunction

    // Blank lines and lines starting with '#' carry nothing
    static function bit skip_line(string line);
      for (int i = 0; i < line.len(); i++) begin
        if (line[i] == "#") return 1'b1;
        if (line[i] != " " && line[i] != "\t" && line[i] != "\n" && line[i] != "\015") return 1'b0;
      end
      return 1'b1;
    endfunction

    function int open(string name, bit required);
      int fd;
      fd = $fopen(path(name), "r");
      if (fd == 0 && required) begin
        errors++;
        $error("czn_tb_case: cannot open %s", path(name));
      end
      return fd;
    endfunction

    function void read_meta();
      int fd;
      int line_number;
      string line;
      string key;
      string text;
      int unsigned value;
      fd = open("meta.txt", 1'b1);
      if (fd == 0) return;
      line_number = 0;
      while ($fgets(line, fd) > 0) begin
        line_number++;
        if (skip_line(line)) continue;
        if ($sscanf(line, "%s", key) != 1) begin
          fail("meta.txt", line_number, line);
        end else if (key == "build") begin
          if ($sscanf(line, "%s %s", key, text) != 2 || !(text == "small" || text == "large")) begin
            fail("meta.txt", line_number, line);
          end else begin
            build = text;
            has_build = 1'b1;
          end
        end else if (key == "latency" || key == "backpressure" || key == "timeout") begin
          if ($sscanf(line, "%s %d", key, value) != 2) begin
            fail("meta.txt", line_number, line);
          end else if (key == "latency") begin
            latency = value;
            has_latency = 1'b1;
          end else if (key == "backpressure") begin
            backpressure = value;
            has_backpressure = 1'b1;
          end else begin
            timeout = value;
            has_timeout = 1'b1;
          end
        end else if (key == "seed") begin
          if ($sscanf(line, "%s %d", key, seed) != 2) fail("meta.txt", line_number, line);
          else has_seed = 1'b1;
        end else if (key == "error_data") begin
          if ($sscanf(line, "%s %h", key, error_data) != 2) fail("meta.txt", line_number, line);
          else has_error_data = 1'b1;
        end else if (key == "write_delay") begin
          write_delay_t delay;
          if ($sscanf(line, "%s %h %h %d", key, delay.lo, delay.hi, delay.cycles) != 4 ||
              delay.lo > delay.hi) begin
            fail("meta.txt", line_number, line);
          end else begin
            write_delays.push_back(delay);
          end
        end else if (key == "random_latency") begin
          if ($sscanf(line, "%s %d %d", key, latency_min, latency_max) != 3 || latency_min == 0 ||
              latency_max < latency_min) begin
            fail("meta.txt", line_number, line);
          end
        end else if (key == "stalls") begin
          if ($sscanf(line, "%s %d %d", key, stall_pct, stall_run) != 3 || stall_pct > 99 ||
              stall_run == 0) begin
            fail("meta.txt", line_number, line);
          end
        end else if (key == "error_bursts") begin
          burst_watch_t watch;
          if ($sscanf(line, "%s %h %h %s %d", key, watch.lo, watch.hi, text, watch.limit) != 5 ||
              !(text == "R" || text == "W") || watch.lo > watch.hi) begin
            fail("meta.txt", line_number, line);
          end else begin
            watch.is_write = (text == "W");
            burst_watches.push_back(watch);
          end
        end else begin
          fail("meta.txt", line_number, {"unknown key: ", line});
        end
      end
      $fclose(fd);
      if (!(has_build && has_latency && has_backpressure && has_timeout)) begin
        fail("meta.txt", line_number, "build, latency, backpressure and timeout are all required");
      end
    endfunction

    function void read_host();
      int fd;
      int line_number;
      string line;
      string word;
      host_op_t op;
      host_op_t blank;
      int fields;
      fd = open("host.txt", 1'b1);
      if (fd == 0) return;
      line_number = 0;
      while ($fgets(line, fd) > 0) begin
        line_number++;
        if (skip_line(line)) continue;
        op = blank;
        op.line = line_number;
        void'($sscanf(line, "%s", word));
        case (word)
          "W": begin
            op.kind = HOST_WRITE;
            fields = $sscanf(line, "%s %h %h", word, op.register, op.data);
            if (fields != 3) fail("host.txt", line_number, line);
          end
          "WE": begin
            op.kind = HOST_WRITE_RESP;
            fields = $sscanf(line, "%s %h %h %h", word, op.register, op.data, op.resp);
            if (fields != 4) fail("host.txt", line_number, line);
          end
          "R": begin
            op.kind = HOST_READ;
            fields = $sscanf(line, "%s %h %h", word, op.register, op.data);
            op.mask = '1;
            if (fields != 3) fail("host.txt", line_number, line);
          end
          "RM": begin
            op.kind = HOST_READ_MASKED;
            fields = $sscanf(line, "%s %h %h %h", word, op.register, op.data, op.mask);
            if (fields != 4) fail("host.txt", line_number, line);
          end
          "POLL": begin
            op.kind = HOST_POLL;
            fields = $sscanf(line, "%s %h %h %h %d", word, op.register, op.mask, op.data,
                             op.cycles);
            if (fields != 5) fail("host.txt", line_number, line);
          end
          "WAIT": begin
            op.kind = HOST_WAIT;
            fields = $sscanf(line, "%s %d", word, op.cycles);
            if (fields != 2) fail("host.txt", line_number, line);
          end
          "WAITIDLE": begin
            op.kind = HOST_WAIT_IDLE;
            fields = $sscanf(line, "%s %d", word, op.cycles);
            if (fields != 2) fail("host.txt", line_number, line);
          end
          "IRQ": begin
            op.kind = HOST_IRQ;
            fields = $sscanf(line, "%s %s %d", word, op.irq, op.cycles);
            if (fields != 3 || !(op.irq == "done" || op.irq == "error")) begin
              fail("host.txt", line_number, line);
            end
          end
          "WT": begin
            op.kind = HOST_WRITE_TIMED;
            fields = $sscanf(line, "%s %h %h %d", word, op.register, op.data, op.offset);
            if (fields != 4) fail("host.txt", line_number, line);
          end
          "QSTOP": begin
            op.kind = HOST_QSTOP;
            fields = $sscanf(line, "%s %s %d", word, op.anchor, op.offset);
            if (fields != 3 || !(op.anchor == "now" || op.anchor == "write" || op.anchor == "fetch") ||
                (op.anchor != "write" && op.offset < 0)) begin
              fail("host.txt", line_number, line);
            end
          end
          "QWAIT": begin
            op.kind = HOST_QWAIT;
            fields = $sscanf(line, "%s %s %d", word, op.answer, op.cycles);
            if (fields != 3 || !(op.answer == "accept" || op.answer == "deny" || op.answer == "any")) begin
              fail("host.txt", line_number, line);
            end
          end
          "QRUN": begin
            op.kind = HOST_QRUN;
            fields = $sscanf(line, "%s %d", word, op.cycles);
            if (fields != 2) fail("host.txt", line_number, line);
          end
          "QWAKE": begin
            op.kind = HOST_QWAKE;
            fields = $sscanf(line, "%s %d", word, op.cycles);
            if (fields != 2) fail("host.txt", line_number, line);
          end
          "QCHECK": begin
            string text;
            op.kind = HOST_QCHECK;
            fields = $sscanf(line, "%s %s", word, text);
            if (fields != 2 || text.len() != 3) begin
              fail("host.txt", line_number, line);
            end else begin
              for (int i = 0; i < 3; i++) begin
                op.level_mask[2-i] = (text[i] != "x");
                op.levels[2-i] = (text[i] == "1");
                if (!(text[i] == "0" || text[i] == "1" || text[i] == "x")) begin
                  fail("host.txt", line_number, line);
                end
              end
            end
          end
          "RESET": begin
            op.kind = HOST_RESET;
            fields = $sscanf(line, "%s %d", word, op.cycles);
            if (fields != 2 || op.cycles == 0) fail("host.txt", line_number, line);
          end
          default: begin
            fail("host.txt", line_number, {"unknown operation: ", line});
            continue;
          end
        endcase
        ops.push_back(op);
      end
      $fclose(fd);

      // A request timed from a write needs that write next, and a reset needs a write next
      // so that its first cycle is used
      foreach (ops[i]) begin
        if ((ops[i].kind == HOST_QSTOP && ops[i].anchor == "write") || ops[i].kind == HOST_RESET) begin
          if (i + 1 >= ops.size() || !(ops[i+1].kind inside {HOST_WRITE, HOST_WRITE_RESP,
                                                             HOST_WRITE_TIMED})) begin
            fail("host.txt", ops[i].line, "must be followed by a write");
          end
        end
      end
    endfunction

    function void read_records();
      int fd;
      int line_number;
      string line;
      record_t record;
      fd = open("records.txt", 1'b1);
      if (fd == 0) return;
      line_number = 0;
      while ($fgets(line, fd) > 0) begin
        line_number++;
        if (skip_line(line)) continue;
        if ($sscanf(line, "%h %h %h %h", record.ring, record.index, record.status,
                    record.seq) != 4 || record.ring > 3) begin
          fail("records.txt", line_number, line);
          continue;
        end
        records.push_back(record);
      end
      $fclose(fd);
    endfunction

    // Without faults.txt the case has no error ranges
    function void read_faults();
      int fd;
      int line_number;
      string line;
      string resp;
      fault_t fault;
      fd = open("faults.txt", 1'b0);
      if (fd == 0) return;
      line_number = 0;
      while ($fgets(line, fd) > 0) begin
        line_number++;
        if (skip_line(line)) continue;
        if ($sscanf(line, "%h %h %s %s", fault.lo, fault.hi, resp, fault.dir) != 4 ||
            !(resp == "SLVERR" || resp == "DECERR") ||
            !(fault.dir == "R" || fault.dir == "W" || fault.dir == "RW") || fault.lo > fault.hi) begin
          fail("faults.txt", line_number, line);
          continue;
        end
        fault.resp = (resp == "SLVERR") ? 2'b10 : 2'b11;
        faults.push_back(fault);
      end
      $fclose(fd);
    endfunction

    function void read_all();
      read_meta();
      read_host();
      read_records();
      read_faults();
    endfunction

    // A record slot at this address was written into an error range, so its contents are lost
    function bit in_write_fault(logic [39:0] addr);
      foreach (faults[i]) begin
        if ((faults[i].dir == "W" || faults[i].dir == "RW") && addr + 7 >= faults[i].lo &&
            addr <= faults[i].hi) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

  endclass

endpackage
