// A register slice that cuts valid, data and ready with flops and still passes
// a word every cycle. When the output stalls, we park the word accepted in
// that cycle in a second (skid) register, and in_ready drops one cycle later.
module czn_skid #(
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

  logic out_valid_q;
  logic [WIDTH-1:0] out_data_q;
  logic skid_valid_q;
  logic [WIDTH-1:0] skid_data_q;
  logic in_ready_q;
  logic in_fire;
  logic out_load;
  logic skid_load;
  logic skid_valid_next;

  assign in_ready = in_ready_q;
  assign out_valid = out_valid_q;
  assign out_data = out_data_q;

  assign in_fire = in_valid && in_ready_q;
  assign out_load = !out_valid_q || out_ready;
  assign skid_load = in_fire && !out_load;
  assign skid_valid_next = out_load ? 1'b0 : (skid_valid_q || in_fire);

  // Valid flags
  // in_ready_q resets low so that nothing is accepted in the cycle reset is released.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
      in_ready_q   <= 1'b0;
    end else begin
      if (out_load) begin
        out_valid_q <= skid_valid_q || in_fire;
      end
      skid_valid_q <= skid_valid_next;
      in_ready_q   <= !skid_valid_next;
    end
  end

  // Data
  always_ff @(posedge clk) begin
    if (out_load && (skid_valid_q || in_fire)) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data;
    end
    if (skid_load) begin
      skid_data_q <= in_data;
    end
  end

endmodule
