// Clock gate for the command unit proofs
// The proofs run every flop on one clock, and the solver does not take a clock made by logic, so
// here the gate passes the clock through. Every flop behind a command unit gate keeps its own
// write enable, and the gate opens in every cycle that enable is set, so the flops step exactly
// as they do behind the real gate. The simulation checks in the checker modules cover the
// gates themselves.
module czn_clock_gate (
    input  logic clk,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic enable,
    input  logic test_enable,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic gated_clk
);

  assign gated_clk = clk;

endmodule
