// Operand fetch benches of both builds, run side by side
module tb_opf;
  import czn_pkg::*;

  tb_opf_env #(.BUILD(CZN_BUILD_SMALL)) u_small ();
  tb_opf_env #(.BUILD(CZN_BUILD_LARGE)) u_large ();

  initial begin
    int unsigned seed;
    int unsigned checks;
    int unsigned errors;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    wait (u_small.done && u_large.done);
    checks = u_small.checks + u_large.checks;
    errors = u_small.errors + u_large.errors;
    if (errors == 0 && u_small.checks > 0 && u_large.checks > 0) begin
      $display("PASS opf seed=%0d checks=%0d", seed, checks);
    end else begin
      $display("FAIL opf seed=%0d checks=%0d errors=%0d", seed, checks, errors);
    end
    $finish;
  end

endmodule
