// AXI4 protocol checker for the DMA manager port
module czn_tb_axi_chk #(
  parameter int DATA_W = 256,
  parameter int ID_W = 4,
  parameter int ADDR_W = 40,
  parameter int MAX_OUTSTANDING = 16,
  parameter int MAX_BEATS = 16,
  parameter bit CHECK_FIXED_ATTRIBUTES = 1'b1
) (
  input logic                clk,
  input logic                rst_n,

  input logic [ID_W-1:0]     awid,
  input logic [ADDR_W-1:0]   awaddr,
  input logic [7:0]          awlen,
  input logic [2:0]          awsize,
  input logic [1:0]          awburst,
  input logic                awlock,
  input logic [3:0]          awcache,
  input logic [2:0]          awprot,
  input logic [3:0]          awqos,
  input logic                awvalid,
  input logic                awready,

  input logic [DATA_W-1:0]   wdata,
  input logic [DATA_W/8-1:0] wstrb,
  input logic                wlast,
  input logic                wvalid,
  input logic                wready,

  input logic [ID_W-1:0]     bid,
  input logic [1:0]          bresp,
  input logic                bvalid,
  input logic                bready,

  input logic [ID_W-1:0]     arid,
  input logic [ADDR_W-1:0]   araddr,
  input logic [7:0]          arlen,
  input logic [2:0]          arsize,
  input logic [1:0]          arburst,
  input logic                arlock,
  input logic [3:0]          arcache,
  input logic [2:0]          arprot,
  input logic [3:0]          arqos,
  input logic                arvalid,
  input logic                arready,

  input logic [ID_W-1:0]     rid,
  input logic [DATA_W-1:0]   rdata,
  input logic [1:0]          rresp,
  input logic                rlast,
  input logic                rvalid,
  input logic                rready
);
  timeunit 1ns;
  timeprecision 1ps;

  localparam int BUS_SIZE_LOG2 = $clog2(DATA_W / 8);
  localparam int IDS = 2 ** ID_W;

  wire aw_fire = awvalid && awready;
  wire w_fire = wvalid && wready;
  wire b_fire = bvalid && bready;
  wire ar_fire = arvalid && arready;
  wire r_fire = rvalid && rready;

  // Handshakes seen, for the bench's check count
  int unsigned checks;

  // Write beat bookkeeping. A W burst may finish before its address arrives.
  int unsigned aw_beats[$];
  int unsigned early_w_beats[$];
  int unsigned w_beat;
  bit w_expected_known;
  bit w_expected_last;
  bit early_w_pending;
  int unsigned early_w_head;
  int unsigned write_done_per_id[IDS];
  int unsigned pending_write_ids[$];

  // Read bookkeeping per ID
  int unsigned read_beats_per_id[IDS][$];
  int unsigned r_beat_per_id[IDS];

  int unsigned reads_outstanding;
  int unsigned writes_outstanding;

  // Watches on the bursts of a job that fails: after the first error response to a burst in
  // lo..hi, at most limit bursts in that range may be presented. A burst presented in the cycle
  // right after the error's handshake is not counted, since it was issued before the response
  // could be seen.
  typedef struct {
    logic [ADDR_W-1:0] lo;
    logic [ADDR_W-1:0] hi;
    bit                is_write;
    int unsigned       limit;
    longint unsigned   error_cycle;
    int unsigned       late_bursts;
    string             late_cycles;
  } burst_watch_t;

  burst_watch_t burst_watches[$];
  longint unsigned cycle;
  logic [ADDR_W-1:0] aw_addr_per_id[IDS][$];
  logic [ADDR_W-1:0] ar_addr_per_id[IDS][$];
  bit aw_waiting;
  bit ar_waiting;

  // Burst end address within its 4 KiB page
  function automatic int unsigned page_end(logic [ADDR_W-1:0] addr, logic [7:0] len,
                                           logic [2:0] size);
    int unsigned start;
    start = (int'(addr[11:0]) >> size) << size;
    return start + ((int'(len) + 1) << size);
  endfunction

  function automatic void watch_bursts(logic [ADDR_W-1:0] lo, logic [ADDR_W-1:0] hi,
                                       bit is_write, int unsigned limit);
    burst_watch_t watch;
    watch.lo = lo;
    watch.hi = hi;
    watch.is_write = is_write;
    watch.limit = limit;
    watch.error_cycle = 0;
    watch.late_bursts = 0;
    watch.late_cycles = "";
    burst_watches.push_back(watch);
  endfunction

  function automatic void clear_burst_watches();
    burst_watches.delete();
  endfunction

  function automatic void watch_error(logic [ADDR_W-1:0] addr, bit is_write);
    foreach (burst_watches[i]) begin
      if (burst_watches[i].is_write == is_write && burst_watches[i].error_cycle == 0 &&
          addr >= burst_watches[i].lo && addr <= burst_watches[i].hi) begin
        burst_watches[i].error_cycle = cycle;
      end
    end
  endfunction

  function automatic void watch_presented(logic [ADDR_W-1:0] addr, bit is_write);
    foreach (burst_watches[i]) begin
      if (burst_watches[i].is_write == is_write && burst_watches[i].error_cycle != 0 &&
          cycle > burst_watches[i].error_cycle + 1 &&
          addr >= burst_watches[i].lo && addr <= burst_watches[i].hi) begin
        burst_watches[i].late_bursts++;
        burst_watches[i].late_cycles = $sformatf("%s %0d", burst_watches[i].late_cycles, cycle);
      end
    end
  endfunction

  // Verdict of every watch at the end of a case. A watch that saw no error response fails too.
  function automatic int unsigned check_burst_watches(string tag);
    int unsigned problems;
    problems = 0;
    foreach (burst_watches[i]) begin
      string what;
      what = $sformatf("%s bursts at %h..%h", burst_watches[i].is_write ? "write" : "read",
                       burst_watches[i].lo, burst_watches[i].hi);
      checks++;
      if (burst_watches[i].error_cycle == 0) begin
        problems++;
        $error("czn_tb_axi_chk: %s%s got no error response", tag, what);
        continue;
      end
      $display("czn_tb_axi_chk: %s%s: first error response in cycle %0d, %0d presented later (cycles%s)",
               tag, what, burst_watches[i].error_cycle, burst_watches[i].late_bursts,
               burst_watches[i].late_cycles);
      if (burst_watches[i].late_bursts > burst_watches[i].limit) begin
        problems++;
        $error("czn_tb_axi_chk: %s%s: %0d presented after the first error response in cycle %0d, limit %0d",
               tag, what, burst_watches[i].late_bursts, burst_watches[i].error_cycle,
               burst_watches[i].limit);
      end
    end
    return problems;
  endfunction

  // Scoreboard of lengths and IDs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_waiting = 1'b0;
      ar_waiting = 1'b0;
      foreach (burst_watches[i]) begin
        burst_watches[i].error_cycle = 0;
        burst_watches[i].late_bursts = 0;
        burst_watches[i].late_cycles = "";
      end
      aw_beats.delete();
      early_w_beats.delete();
      pending_write_ids.delete();
      w_beat = 0;
      reads_outstanding = 0;
      writes_outstanding = 0;
      for (int id = 0; id < IDS; id++) begin
        write_done_per_id[id] = 0;
        aw_addr_per_id[id].delete();
        ar_addr_per_id[id].delete();
        read_beats_per_id[id].delete();
        r_beat_per_id[id] = 0;
      end
    end else begin
      cycle++;

      // Bursts presented, and error responses of the bursts they answer
      if (awvalid && !aw_waiting) watch_presented(awaddr, 1'b1);
      if (arvalid && !ar_waiting) watch_presented(araddr, 1'b0);
      aw_waiting = awvalid && !awready;
      ar_waiting = arvalid && !arready;
      if (aw_fire) aw_addr_per_id[awid].push_back(awaddr);
      if (ar_fire) ar_addr_per_id[arid].push_back(araddr);
      if (b_fire && aw_addr_per_id[bid].size() > 0) begin
        logic [ADDR_W-1:0] b_addr;
        b_addr = aw_addr_per_id[bid].pop_front();
        if (bresp[1]) watch_error(b_addr, 1'b1);
      end
      if (r_fire && ar_addr_per_id[rid].size() > 0) begin
        if (rresp[1]) watch_error(ar_addr_per_id[rid][0], 1'b0);
        if (rlast) void'(ar_addr_per_id[rid].pop_front());
      end

      if (aw_fire) begin
        checks++;
        writes_outstanding++;
        if (early_w_beats.size() > 0) begin
          void'(early_w_beats.pop_front());
          write_done_per_id[awid]++;
        end else begin
          aw_beats.push_back(int'(awlen) + 1);
          pending_write_ids.push_back(int'(awid));
        end
      end

      // An AW in the same cycle counts as earlier than the W beat
      if (w_fire) begin
        checks++;
        w_beat++;
        if (wlast) begin
          if (aw_beats.size() > 0) begin
            assert (w_beat == aw_beats[0])
            else $error("czn_tb_axi_chk: W burst of %0d beats for AW len %0d", w_beat,
                        aw_beats[0] - 1);
            void'(aw_beats.pop_front());
            write_done_per_id[pending_write_ids.pop_front()]++;
          end else begin
            early_w_beats.push_back(w_beat);
          end
          w_beat = 0;
        end
      end

      if (b_fire) begin
        checks++;
        writes_outstanding--;
        if (write_done_per_id[bid] > 0) write_done_per_id[bid]--;
      end

      if (ar_fire) begin
        checks++;
        reads_outstanding++;
        read_beats_per_id[arid].push_back(int'(arlen) + 1);
      end

      if (r_fire) begin
        checks++;
        r_beat_per_id[rid]++;
        if (read_beats_per_id[rid].size() == 0) begin
          assert (0) else $error("czn_tb_axi_chk: R beat with ID %0d and no read outstanding", rid);
        end else begin
          assert (rlast == (r_beat_per_id[rid] == read_beats_per_id[rid][0]))
          else $error("czn_tb_axi_chk: rlast %0d on beat %0d of %0d, ID %0d", rlast,
                      r_beat_per_id[rid], read_beats_per_id[rid][0], rid);
          if (rlast || r_beat_per_id[rid] == read_beats_per_id[rid][0]) begin
            void'(read_beats_per_id[rid].pop_front());
            r_beat_per_id[rid] = 0;
            reads_outstanding--;
          end
        end
      end
    end

    // Expectations for the next beat
    early_w_pending = early_w_beats.size() > 0;
    early_w_head = early_w_pending ? early_w_beats[0] : 0;
    w_expected_known = !early_w_pending && aw_beats.size() > 0;
    w_expected_last = w_expected_known && (w_beat + 1 == aw_beats[0]);
  end

  // Nothing valid in reset or in the cycle it is released
  a_no_valid_in_reset: assert property (@(posedge clk)
    (!rst_n || $rose(rst_n)) |-> !(awvalid || wvalid || bvalid || arvalid || rvalid))
  else $error("czn_tb_axi_chk: VALID asserted in reset");

  a_no_ready_in_reset: assert property (@(posedge clk)
    (!rst_n || $rose(rst_n)) |-> !(awready || wready || bready || arready || rready))
  else $error("czn_tb_axi_chk: READY asserted in reset");

  // Valid held and payload stable until ready
  a_aw_stable: assert property (@(posedge clk) disable iff (!rst_n)
    awvalid && !awready |=> awvalid &&
      $stable({awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos}))
  else $error("czn_tb_axi_chk: AW changed before awready");

  a_w_stable: assert property (@(posedge clk) disable iff (!rst_n)
    wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}))
  else $error("czn_tb_axi_chk: W changed before wready");

  a_b_stable: assert property (@(posedge clk) disable iff (!rst_n)
    bvalid && !bready |=> bvalid && $stable({bid, bresp}))
  else $error("czn_tb_axi_chk: B changed before bready");

  a_ar_stable: assert property (@(posedge clk) disable iff (!rst_n)
    arvalid && !arready |=> arvalid &&
      $stable({arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos}))
  else $error("czn_tb_axi_chk: AR changed before arready");

  a_r_stable: assert property (@(posedge clk) disable iff (!rst_n)
    rvalid && !rready |=> rvalid && $stable({rid, rdata, rresp, rlast}))
  else $error("czn_tb_axi_chk: R changed before rready");

  // Burst shape
  a_aw_shape: assert property (@(posedge clk) disable iff (!rst_n)
    awvalid |-> int'(awlen) < MAX_BEATS && int'(awsize) == BUS_SIZE_LOG2 && awburst == 2'b01)
  else $error("czn_tb_axi_chk: AW len %0d size %0d burst %0d", awlen, awsize, awburst);

  a_ar_shape: assert property (@(posedge clk) disable iff (!rst_n)
    arvalid |-> int'(arlen) < MAX_BEATS && int'(arsize) == BUS_SIZE_LOG2 && arburst == 2'b01)
  else $error("czn_tb_axi_chk: AR len %0d size %0d burst %0d", arlen, arsize, arburst);

  a_aw_4k: assert property (@(posedge clk) disable iff (!rst_n)
    awvalid |-> page_end(awaddr, awlen, awsize) <= 4096)
  else $error("czn_tb_axi_chk: write burst at %h len %0d crosses 4 KiB", awaddr, awlen);

  a_ar_4k: assert property (@(posedge clk) disable iff (!rst_n)
    arvalid |-> page_end(araddr, arlen, arsize) <= 4096)
  else $error("czn_tb_axi_chk: read burst at %h len %0d crosses 4 KiB", araddr, arlen);

  a_aw_fixed: assert property (@(posedge clk) disable iff (!rst_n || !CHECK_FIXED_ATTRIBUTES)
    awvalid |-> !awlock && awcache == 4'b0011 && awprot == 3'b000 && awqos == 4'b0000)
  else $error("czn_tb_axi_chk: AW lock/cache/prot/qos not the fixed values");

  a_ar_fixed: assert property (@(posedge clk) disable iff (!rst_n || !CHECK_FIXED_ATTRIBUTES)
    arvalid |-> !arlock && arcache == 4'b0011 && arprot == 3'b000 && arqos == 4'b0000)
  else $error("czn_tb_axi_chk: AR lock/cache/prot/qos not the fixed values");

  // W beats against AW lengths
  a_wlast_known: assert property (@(posedge clk) disable iff (!rst_n)
    wvalid && w_expected_known |-> wlast == w_expected_last)
  else $error("czn_tb_axi_chk: wlast %0d on write beat %0d", wlast, w_beat + 1);

  a_wlast_early: assert property (@(posedge clk) disable iff (!rst_n)
    wvalid && !w_expected_known && w_beat + 1 == MAX_BEATS |-> wlast)
  else $error("czn_tb_axi_chk: W burst longer than %0d beats", MAX_BEATS);

  a_aw_after_w: assert property (@(posedge clk) disable iff (!rst_n)
    awvalid && early_w_pending |-> int'(awlen) + 1 == early_w_head)
  else $error("czn_tb_axi_chk: AW len %0d for a W burst of %0d beats", awlen, early_w_head);

  // Responses only for what is outstanding
  a_b_id: assert property (@(posedge clk) disable iff (!rst_n)
    bvalid |-> write_done_per_id[bid] > 0)
  else $error("czn_tb_axi_chk: B with ID %0d before its write finished", bid);

  // Outstanding limit
  a_reads_outstanding: assert property (@(posedge clk) disable iff (!rst_n)
    reads_outstanding <= MAX_OUTSTANDING)
  else $error("czn_tb_axi_chk: %0d reads outstanding", reads_outstanding);

  a_writes_outstanding: assert property (@(posedge clk) disable iff (!rst_n)
    writes_outstanding <= MAX_OUTSTANDING)
  else $error("czn_tb_axi_chk: %0d writes outstanding", writes_outstanding);

endmodule
