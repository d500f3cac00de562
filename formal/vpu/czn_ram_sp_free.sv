// Program memory for the vector unit proofs
// The read data is left undriven, and the proof script makes every undriven net a free value in
// every cycle, so the proofs hold for any program and the 64 kbit memory adds no state to them.
module czn_ram_sp #(
    parameter int unsigned WIDTH = 256,
    parameter int unsigned DEPTH = 512
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [        WIDTH-1:0] rdata
);

  logic [WIDTH-1:0] free_data;

  assign rdata = free_data;

endmodule
