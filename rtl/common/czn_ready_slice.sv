// A register slice that cuts only the ready path and adds no latency. While the
// spare register is empty, valid and data pass straight through. When the output
// stalls, we park the word accepted in that cycle in the spare register, in_ready
// drops one cycle later, and the parked word is offered until it is taken.
module czn_ready_slice #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic spare_valid_q;
  logic [WIDTH-1:0] spare_data_q;
  logic in_ready_q;
  logic in_fire;
  logic spare_load;
  logic spare_valid_next;

  assign in_ready = in_ready_q;
  assign in_fire = in_valid && in_ready_q;
  assign out_valid = spare_valid_q || in_fire;
  assign out_data = spare_valid_q ? spare_data_q : in_data;

  assign spare_valid_next = out_valid && !out_ready;

  // The data enable leaves out_ready alone, so that the ready path drives the two flags
  // instead of the whole word. An empty spare register takes every offered word and
  // keeps it only when its valid flag is set.
  assign spare_load = !spare_valid_q && in_valid;

  // Valid flags
  // in_ready_q resets low so that nothing is accepted in the cycle reset is released.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_valid_q <= 1'b0;
      in_ready_q    <= 1'b0;
    end else begin
      spare_valid_q <= spare_valid_next;
      in_ready_q    <= !spare_valid_next;
    end
  end

  // Spare data
  always_ff @(posedge clk) begin
    if (spare_load) begin
      spare_data_q <= in_data;
    end
  end

endmodule
