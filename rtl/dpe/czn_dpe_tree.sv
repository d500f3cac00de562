// Carry-save tree of 3:2 compressors down to two rows
module czn_dpe_tree #(
    parameter int unsigned ROWS  = 32,
    parameter int unsigned WIDTH = 70
) (
    input  logic [ ROWS-1:0][WIDTH-1:0] rows,
    input  logic [WIDTH-1:0]            carry_keep,
    output logic [WIDTH-1:0]            sum_row,
    output logic [WIDTH-1:0]            carry_row
);

  function automatic int unsigned rows_at(int unsigned level);
    int unsigned count = ROWS;
    for (int unsigned step = 0; step < level; step++) begin
      count = count - count / 3;
    end
    return count;
  endfunction

  function automatic int unsigned level_count();
    int unsigned level = 0;
    while (rows_at(
        level
    ) > 2) begin
      level++;
    end
    return level;
  endfunction

  localparam int unsigned LEVELS = level_count();

  // Compressor levels
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int unsigned IN_ROWS = rows_at(l);
    localparam int unsigned GROUPS = IN_ROWS / 3;
    localparam int unsigned OUT_ROWS = IN_ROWS - GROUPS;

    logic [ IN_ROWS-1:0][WIDTH-1:0] in_rows;
    logic [OUT_ROWS-1:0][WIDTH-1:0] out_rows;

    if (l == 0) begin : g_first
      assign in_rows = rows;
    end else begin : g_next
      assign in_rows = g_level[l-1].out_rows;
    end

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      logic [WIDTH-1:0] x;
      logic [WIDTH-1:0] y;
      logic [WIDTH-1:0] z;
      logic [WIDTH-2:0] majority;
      assign x = in_rows[3*g];
      assign y = in_rows[3*g+1];
      assign z = in_rows[3*g+2];
      assign majority = (x[WIDTH-2:0] & y[WIDTH-2:0]) | (x[WIDTH-2:0] & z[WIDTH-2:0])
          | (y[WIDTH-2:0] & z[WIDTH-2:0]);
      assign out_rows[2*g] = x ^ y ^ z;
      assign out_rows[2*g+1] = {majority, 1'b0} & carry_keep;
    end

    for (genvar r = 3 * GROUPS; r < IN_ROWS; r++) begin : g_pass
      assign out_rows[r-GROUPS] = in_rows[r];
    end
  end

  if (LEVELS == 0) begin : g_direct
    assign sum_row   = rows[0];
    assign carry_row = rows[ROWS-1];
  end else begin : g_output
    assign sum_row   = g_level[LEVELS-1].out_rows[0];
    assign carry_row = g_level[LEVELS-1].out_rows[1];
  end

endmodule
