// Ports of the ASAP7 clock gate cell that czn_clock_gate uses, for elaboration without the library
module ICGx1_ASAP7_75t_R (
    input  logic CLK,
    input  logic ENA,
    input  logic SE,
    output logic GCLK
);
endmodule
