// Utilization run: the top-level bench on the large build, with the counter reads logged
module tb_perf;
  timeunit 1ns;
  timeprecision 1ps;

  localparam logic [15:0] REG_PERF_CYCLES_LO = 16'h0030;
  localparam logic [15:0] REG_PERF_CYCLES_HI = 16'h0034;
  localparam logic [15:0] REG_PERF_BUSY_LO = 16'h0038;
  localparam logic [15:0] REG_PERF_BUSY_HI = 16'h003C;
  localparam logic [15:0] REG_PERF_MACS_LO = 16'h0040;
  localparam logic [15:0] REG_PERF_MACS_HI = 16'h0044;
  localparam logic [15:0] REG_PERF_CTRL = 16'h0048;
  localparam int unsigned GRID_MACS = 2048;

  tb_top u_bench ();

  // Register reads as the host sees them, after the last counter clear
  logic [15:0] read_address[$];
  logic [31:0] counter_words[logic [15:0]];
  longint unsigned clear_cycle;
  longint unsigned cycles_read_cycle;
  int unsigned clears;

  // Job data beats on AXI over the same span
  logic [czn_pkg::AXI_ID_W-1:0] write_ids[$];
  longint unsigned read_beats;
  longint unsigned write_beats;
  longint unsigned span_read_beats;
  longint unsigned span_write_beats;

  always @(posedge u_bench.clk) begin
    if (u_bench.rst_n) begin
      if (u_bench.axil_awvalid && u_bench.axil_awready && u_bench.axil_awaddr == REG_PERF_CTRL) begin
        counter_words.delete();
        clear_cycle = u_bench.cycle;
        clears++;
        read_beats  = 0;
        write_beats = 0;
      end

      // W follows AW order, so each beat belongs to the oldest burst whose last beat is still due
      if (u_bench.awvalid && u_bench.awready) begin
        write_ids.push_back(u_bench.awid);
      end
      if (u_bench.rvalid && u_bench.rready && u_bench.rid == czn_pkg::AXI_ID_JOB) begin
        read_beats++;
      end
      if (u_bench.wvalid && u_bench.wready && write_ids.size() > 0) begin
        if (write_ids[0] == czn_pkg::AXI_ID_JOB) write_beats++;
        if (u_bench.wlast) void'(write_ids.pop_front());
      end
      if (u_bench.axil_arvalid && u_bench.axil_arready) begin
        read_address.push_back(u_bench.axil_araddr);
      end
      if (u_bench.axil_rvalid && u_bench.axil_rready && read_address.size() > 0) begin
        logic [15:0] address;
        address = read_address.pop_front();
        if (address >= REG_PERF_CYCLES_LO && address <= REG_PERF_MACS_HI
            && !counter_words.exists(address)) begin
          counter_words[address] = u_bench.axil_rdata;
          if (address == REG_PERF_CYCLES_LO) begin
            cycles_read_cycle = u_bench.cycle;
            span_read_beats   = read_beats;
            span_write_beats  = write_beats;
          end
        end
      end
    end else begin
      read_address.delete();
      write_ids.delete();
    end
  end

  function automatic longint unsigned counter(logic [15:0] low, logic [15:0] high);
    if (!counter_words.exists(low) || !counter_words.exists(high)) return 0;
    return {counter_words[high], counter_words[low]};
  endfunction

  // Utilization from the block's own counters against the target given by +perf_target
  final begin
    longint unsigned cycles;
    longint unsigned busy;
    longint unsigned macs;
    longint unsigned expected_macs;
    real utilization;
    real target;
    bit complete;

    if (!$value$plusargs("perf_target=%f", target)) target = 0.0;
    if (!$value$plusargs("perf_macs=%d", expected_macs)) expected_macs = 0;
    complete = clears > 0;
    for (logic [15:0] address = REG_PERF_CYCLES_LO; address <= REG_PERF_MACS_HI; address += 4) begin
      if (!counter_words.exists(address)) complete = 1'b0;
    end
    if (!complete) begin
      $display("PERF FAIL counters not read after a clear");
    end else begin
      cycles = counter(REG_PERF_CYCLES_LO, REG_PERF_CYCLES_HI);
      busy = counter(REG_PERF_BUSY_LO, REG_PERF_BUSY_HI);
      macs = counter(REG_PERF_MACS_LO, REG_PERF_MACS_HI);
      utilization = (cycles == 0) ? 0.0 : 100.0 * real'(busy) / real'(cycles);
      $display("PERF span cycle %0d (counter clear) to cycle %0d (PERF_CYCLES_LO read)",
               clear_cycle, cycles_read_cycle);
      $display("PERF cycles=%0d busy=%0d macs=%0d utilization=%.2f%% target=%.2f%%", cycles, busy,
               macs, utilization, target);
      if (cycles_read_cycle > clear_cycle) begin
        $display(
            "PERF job data beats in the span: %0d read (%.3f a cycle), %0d written (%.3f a cycle)",
            span_read_beats, real'(span_read_beats) / real'(cycles_read_cycle - clear_cycle),
            span_write_beats, real'(span_write_beats) / real'(cycles_read_cycle - clear_cycle));
      end
      if (cycles == 0 || busy == 0) begin
        $display("PERF FAIL counters read zero");
      end else if (macs != busy * GRID_MACS) begin
        $display("PERF FAIL %0d MACs over %0d busy cycles, expected %0d a cycle", macs, busy,
                 GRID_MACS);
      end else if (expected_macs != 0 && macs != expected_macs) begin
        $display("PERF FAIL %0d MACs counted, the GEMM has %0d", macs, expected_macs);
      end else if (utilization < target) begin
        $display("PERF FAIL utilization %.2f%% below %.2f%%", utilization, target);
      end else begin
        $display("PERF PASS utilization %.2f%%", utilization);
      end
    end
  end

endmodule
