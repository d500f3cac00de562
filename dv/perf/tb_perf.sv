// Utilization run: the top-level bench on the large build, with the counter reads logged
module tb_perf;
  timeunit 1ns; timeprecision 1ps;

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
        if (address >= REG_PERF_CYCLES_LO && address <= REG_PERF_MACS_HI && !counter_words.exists(
                address
            )) begin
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

  // Utilization from the block's own counters against the target given by +perf_target. With
  // +perf_dma_target the DMA's beats per cycle each way must also reach that share of the rates
  // that a run with the grid idle gave (+perf_idle_read, +perf_idle_write). A run with
  // +perf_grid_idle=1 has no GEMM and gives those rates. A sparse GEMM counts twice the MACs of
  // a dense busy cycle, which +perf_grid_macs gives.
  final begin
    longint unsigned cycles;
    longint unsigned busy;
    longint unsigned macs;
    longint unsigned expected_macs;
    longint unsigned grid_macs;
    longint unsigned span;
    real utilization;
    real target;
    real dma_target;
    real idle_read;
    real idle_write;
    real read_rate;
    real write_rate;
    real read_share;
    real write_share;
    int grid_idle;
    bit judge_dma;
    bit complete;

    if (!$value$plusargs("perf_target=%f", target)) target = 0.0;
    if (!$value$plusargs("perf_macs=%d", expected_macs)) expected_macs = 0;
    if (!$value$plusargs("perf_grid_macs=%d", grid_macs)) grid_macs = GRID_MACS;
    if (!$value$plusargs("perf_grid_idle=%d", grid_idle)) grid_idle = 0;
    judge_dma = $value$plusargs("perf_dma_target=%f", dma_target);
    if (!$value$plusargs("perf_idle_read=%f", idle_read)) idle_read = 0.0;
    if (!$value$plusargs("perf_idle_write=%f", idle_write)) idle_write = 0.0;
    complete = clears > 0 && cycles_read_cycle > clear_cycle;
    for (logic [15:0] address = REG_PERF_CYCLES_LO; address <= REG_PERF_MACS_HI; address += 4) begin
      if (!counter_words.exists(address)) complete = 1'b0;
    end
    if (!complete) begin
      $display("PERF FAIL counters not read after a clear");
    end else begin
      cycles = counter(REG_PERF_CYCLES_LO, REG_PERF_CYCLES_HI);
      busy = counter(REG_PERF_BUSY_LO, REG_PERF_BUSY_HI);
      macs = counter(REG_PERF_MACS_LO, REG_PERF_MACS_HI);
      span = cycles_read_cycle - clear_cycle;
      utilization = (cycles == 0) ? 0.0 : 100.0 * real'(busy) / real'(cycles);
      read_rate = real'(span_read_beats) / real'(span);
      write_rate = real'(span_write_beats) / real'(span);
      $display("PERF span cycle %0d (counter clear) to cycle %0d (PERF_CYCLES_LO read)",
               clear_cycle, cycles_read_cycle);
      $display("PERF cycles=%0d busy=%0d macs=%0d utilization=%.2f%% target=%.2f%%", cycles, busy,
               macs, utilization, target);
      $display(
          "PERF job data beats in the span: %0d read (%.3f a cycle), %0d written (%.3f a cycle)",
          span_read_beats, read_rate, span_write_beats, write_rate);

      if (grid_idle != 0) begin
        $display("PERF DMA with the grid idle: read %.6f write %.6f beats a cycle", read_rate,
                 write_rate);
        if (cycles == 0) begin
          $display("PERF FAIL cycle counter read zero");
        end else if (busy != 0 || macs != 0) begin
          $display("PERF FAIL grid busy for %0d cycles in a run without GEMM jobs", busy);
        end else if (span_read_beats == 0 || span_write_beats == 0) begin
          $display("PERF FAIL no job data beats in one direction");
        end else begin
          $display("PERF PASS grid idle, DMA read %.3f and write %.3f beats a cycle", read_rate,
                   write_rate);
        end
      end else begin
        // DMA against its grid-idle rates
        read_share  = (idle_read > 0.0) ? 100.0 * read_rate / idle_read : 0.0;
        write_share = (idle_write > 0.0) ? 100.0 * write_rate / idle_write : 0.0;
        if (judge_dma) begin
          $display("PERF DMA with the grid busy: read %.6f write %.6f beats a cycle", read_rate,
                   write_rate);
          $display("PERF DMA grid-idle rates: read %.6f write %.6f beats a cycle", idle_read,
                   idle_write);
          $display("PERF DMA share of its grid-idle rate: read %.2f%% write %.2f%% target %.2f%%",
                   read_share, write_share, dma_target);
        end

        if (cycles == 0 || busy == 0) begin
          $display("PERF FAIL counters read zero");
        end else if (macs != busy * grid_macs) begin
          $display("PERF FAIL %0d MACs over %0d busy cycles, expected %0d a cycle", macs, busy,
                   grid_macs);
        end else if (expected_macs != 0 && macs != expected_macs) begin
          $display("PERF FAIL %0d MACs counted, the GEMM has %0d", macs, expected_macs);
        end else if (utilization < target) begin
          $display("PERF FAIL utilization %.2f%% below %.2f%%", utilization, target);
        end else if (judge_dma && (idle_read <= 0.0 || idle_write <= 0.0 || dma_target <= 0.0))
        begin
          $display("PERF FAIL grid-idle DMA rates or DMA target missing");
        end else if (judge_dma && (read_share < dma_target || write_share < dma_target)) begin
          $display("PERF FAIL DMA read at %.2f%% and write at %.2f%% of its grid-idle rate",
                   read_share, write_share);
        end else if (judge_dma) begin
          $display("PERF PASS utilization %.2f%%, DMA at %.2f%% and %.2f%% of its grid-idle rate",
                   utilization, read_share, write_share);
        end else begin
          $display("PERF PASS utilization %.2f%%", utilization);
        end
      end
    end
  end

endmodule
