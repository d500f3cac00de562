// Interrupt sink: edge times of irq_done and irq_error
module czn_tb_irq_sink (
  input logic clk,
  input logic rst_n,
  input logic irq_done,
  input logic irq_error
);
  timeunit 1ns;
  timeprecision 1ps;

  longint unsigned cycle;
  longint unsigned done_rise_cycles[$];
  longint unsigned done_fall_cycles[$];
  longint unsigned error_rise_cycles[$];
  longint unsigned error_fall_cycles[$];
  realtime done_rise_times[$];
  realtime done_fall_times[$];
  realtime error_rise_times[$];
  realtime error_fall_times[$];

  logic done_seen;
  logic error_seen;

  // Edges as seen at the clock
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_seen <= 1'b0;
      error_seen <= 1'b0;
    end else begin
      cycle++;
      if (irq_done && !done_seen) begin
        done_rise_cycles.push_back(cycle);
        done_rise_times.push_back($realtime);
      end
      if (!irq_done && done_seen) begin
        done_fall_cycles.push_back(cycle);
        done_fall_times.push_back($realtime);
      end
      if (irq_error && !error_seen) begin
        error_rise_cycles.push_back(cycle);
        error_rise_times.push_back($realtime);
      end
      if (!irq_error && error_seen) begin
        error_fall_cycles.push_back(cycle);
        error_fall_times.push_back($realtime);
      end
      done_seen <= irq_done;
      error_seen <= irq_error;
    end
  end

  function automatic void clear();
    done_rise_cycles.delete();
    done_fall_cycles.delete();
    error_rise_cycles.delete();
    error_fall_cycles.delete();
    done_rise_times.delete();
    done_fall_times.delete();
    error_rise_times.delete();
    error_fall_times.delete();
  endfunction

  function automatic logic level(string which);
    return (which == "error") ? irq_error : irq_done;
  endfunction

  // Waits for the interrupt to be high at a clock edge
  task automatic wait_high(input string which, input int unsigned timeout, output bit seen);
    int unsigned waited;
    waited = 0;
    seen = 1'b0;
    while (waited <= timeout && rst_n) begin
      @(posedge clk);
      if (rst_n && level(which) === 1'b1) begin
        seen = 1'b1;
        return;
      end
      waited++;
    end
  endtask

  a_low_in_reset: assert property (@(posedge clk)
    (!rst_n || $rose(rst_n)) |-> !irq_done && !irq_error)
  else $error("czn_tb_irq_sink: interrupt asserted in reset");

  a_known: assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({irq_done, irq_error}))
  else $error("czn_tb_irq_sink: interrupt unknown");

endmodule
