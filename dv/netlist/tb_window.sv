// Activity windows of the energy runs, beside tb_top as a second top
//
// On the RTL (CZN_WINDOW_PROBE defined) it watches the grid control and the clock gate enables
// and writes the busy and idle windows to +window_file at the end of the run. On the netlist,
// whose run follows the RTL cycle for cycle, it ends the run at +finish_ps.
module tb_window;
  timeunit 1ns;
  timeprecision 1ps;

  localparam int GRID = 4;
  localparam int LANES = 32;
  localparam int QUIET_CYCLES = 16;

  longint unsigned finish_ps;

  initial begin
    if ($value$plusargs("finish_ps=%d", finish_ps)) begin
      #(finish_ps * 1ps);
      $display("tb_window: run ended at %0d ps for its activity window", finish_ps);
      $finish;
    end
  end

`ifdef CZN_WINDOW_PROBE
  string window_file;
  longint unsigned cycle;
  longint unsigned first_valid;
  longint unsigned last_valid;
  longint unsigned valid_cycles;
  longint unsigned dual_cycles;
  longint unsigned sparse_cycles;
  longint unsigned longest_start;
  longint unsigned longest_length;
  longint unsigned run_start;
  longint unsigned run_length;
  longint unsigned quiet_since;
  longint unsigned quiet_length;
  realtime edge_time[longint unsigned];
  logic gates_open;

  assign gates_open = tb_top.dut.u_npu.pwr_dma_clock_enable ||
      tb_top.dut.u_npu.pwr_spm_clock_enable || tb_top.dut.u_npu.pwr_matrix_clock_enable ||
      tb_top.dut.u_npu.pwr_qnt_clock_enable || tb_top.dut.u_npu.pwr_vpu_clock_enable;

  initial begin
    if (!$value$plusargs("window_file=%s", window_file)) window_file = "window.txt";
    cycle = 0;
    valid_cycles = 0;
    dual_cycles = 0;
    sparse_cycles = 0;
    longest_length = 0;
    run_length = 0;
    quiet_length = 0;
  end

  // Grid issue and gate state, sampled at each rising edge after reset
  always @(posedge tb_top.clk) begin
    cycle++;
    edge_time[cycle] = $realtime;
    if (tb_top.rst_n !== 1'b1) begin
      run_length = 0;
      quiet_length = 0;
    end else begin
      if (tb_top.dut.u_npu.opf_dpe_ctrl.valid === 1'b1) begin
        if (valid_cycles == 0) first_valid = cycle;
        last_valid = cycle;
        valid_cycles++;
        if (tb_top.dut.u_npu.opf_dpe_ctrl.dual === 1'b1) dual_cycles++;
        if (tb_top.dut.u_npu.opf_dpe_ctrl.sparse === 1'b1) sparse_cycles++;
        if (run_length == 0) run_start = cycle;
        run_length++;
        if (run_length > longest_length) begin
          longest_length = run_length;
          longest_start = run_start;
        end
      end else begin
        run_length = 0;
      end
      if (gates_open === 1'b0) begin
        if (quiet_length == 0) quiet_since = cycle;
        quiet_length++;
      end else begin
        quiet_length = 0;
      end
    end
  end

  // The busy window runs from the first to the last grid issue, and the idle window from
  // QUIET_CYCLES after the gates closed for good to the end of the run.
  final begin
    int fd;
    longint unsigned idle_from;
    fd = $fopen(window_file, "w");
    if (fd == 0) begin
      $error("tb_window: cannot write %s", window_file);
    end else if (valid_cycles == 0 || quiet_length <= QUIET_CYCLES) begin
      $fdisplay(fd, "error no grid issue or no idle stretch (issue %0d, quiet %0d cycles)",
                valid_cycles, quiet_length);
      $fclose(fd);
    end else begin
      idle_from = quiet_since + QUIET_CYCLES;
      $fdisplay(fd, "busy_from_ps %0d", longint'(edge_time[first_valid] / 1ps));
      $fdisplay(fd, "busy_to_ps %0d", longint'(edge_time[last_valid + 1] / 1ps));
      $fdisplay(fd, "busy_cycles %0d", last_valid + 1 - first_valid);
      $fdisplay(fd, "busy_issue_cycles %0d", valid_cycles);
      $fdisplay(fd, "busy_dual_cycles %0d", dual_cycles);
      $fdisplay(fd, "busy_longest_run %0d", longest_length);
      $fdisplay(fd, "busy_sparse_cycles %0d", sparse_cycles);
      $fdisplay(fd, "busy_macs %0d",
                (valid_cycles + dual_cycles + sparse_cycles) * GRID * GRID * LANES);
      $fdisplay(fd, "idle_from_ps %0d", longint'(edge_time[idle_from] / 1ps));
      $fdisplay(fd, "idle_to_ps %0d", longint'($realtime / 1ps));
      $fdisplay(fd, "idle_cycles %0d", cycle - idle_from);
      $fclose(fd);
    end
  end
`endif

endmodule
