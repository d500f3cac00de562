// Simulation model of the fakeram7_256x256 macro (256 words of 256 bits)
module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic [255:0] storage[256];

  // Contents start random but known, and a write leaves rd_out random, so
  // that a reader relying on either is caught.
  initial begin
    for (int w = 0; w < 256; w++) begin
      storage[w] = random_word();
    end
    rd_out = random_word();
  end

  function automatic logic [255:0] random_word();
    logic [255:0] word;
    for (int i = 0; i < 8; i++) begin
      word[32*i+:32] = $urandom;
    end
    return word;
  endfunction

  always @(posedge clk) begin
    if (ce_in) begin
      if ($isunknown({we_in, addr_in})) begin
        $error("fakeram7_256x256: unknown control or address while enabled");
      end
      if (we_in) begin
        storage[addr_in] <= wd_in;
        rd_out <= random_word();
      end else begin
        rd_out <= storage[addr_in];
      end
    end
  end

endmodule
