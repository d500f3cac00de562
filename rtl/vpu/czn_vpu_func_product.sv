// Unsigned product left as a sum row and a carry row. Synthesis built the multiplier
// operators of the function unit as ripple chains, so the rows are reduced here by rounds
// of 3:2 compressors and the one carry-propagate add happens later.
module czn_vpu_func_product #(
    parameter int unsigned MULTIPLICAND_W = 24,
    parameter int unsigned MULTIPLIER_W   = 24
) (
    input  logic [             MULTIPLICAND_W-1:0] multiplicand,
    input  logic [               MULTIPLIER_W-1:0] multiplier,
    output logic [MULTIPLICAND_W+MULTIPLIER_W-1:0] sum_row,
    output logic [MULTIPLICAND_W+MULTIPLIER_W-1:0] carry_row
);

  localparam int unsigned ROW_W = MULTIPLICAND_W + MULTIPLIER_W;

  // Rows left after a number of rounds, each round turning three rows into two
  function automatic int unsigned rows_at(int unsigned round);
    int unsigned count = MULTIPLIER_W;
    for (int unsigned step = 0; step < round; step++) begin
      count = count - count / 3;
    end
    return count;
  endfunction

  function automatic int unsigned round_count();
    int unsigned round = 0;
    while (rows_at(
        round
    ) > 2) begin
      round++;
    end
    return round;
  endfunction

  localparam int unsigned ROUNDS = round_count();

  logic [MULTIPLIER_W-1:0][ROW_W-1:0] partial;

  // Partial products
  for (genvar bit_index = 0; bit_index < MULTIPLIER_W; bit_index++) begin : g_partial
    assign partial[bit_index] = multiplier[bit_index] ? (ROW_W'(multiplicand) << bit_index) : '0;
  end

  // Compression rounds
  for (genvar round = 0; round < ROUNDS; round++) begin : g_round
    localparam int unsigned COUNT = rows_at(round);
    localparam int unsigned GROUPS = COUNT / 3;

    logic [COUNT-1:0][ROW_W-1:0] in_rows;
    logic [COUNT-GROUPS-1:0][ROW_W-1:0] out_rows;

    if (round == 0) begin : g_first
      assign in_rows = partial;
    end else begin : g_next
      assign in_rows = g_round[round-1].out_rows;
    end

    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      logic [ROW_W-1:0] first;
      logic [ROW_W-1:0] second;
      logic [ROW_W-1:0] third;

      assign first = in_rows[3*group];
      assign second = in_rows[3*group+1];
      assign third = in_rows[3*group+2];
      assign out_rows[2*group] = first ^ second ^ third;
      assign out_rows[2*group+1] = ((first & second) | (first & third) | (second & third)) << 1;
    end

    for (genvar row = 3 * GROUPS; row < COUNT; row++) begin : g_pass
      assign out_rows[row-GROUPS] = in_rows[row];
    end
  end

  assign sum_row   = g_round[ROUNDS-1].out_rows[0];
  assign carry_row = g_round[ROUNDS-1].out_rows[1];

endmodule
