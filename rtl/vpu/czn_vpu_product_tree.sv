// Partial products of two unsigned significands, reduced to a sum row and a carry row.
// In split mode the rows of the low multiplier byte see only the low multiplicand byte and
// the rows of the high byte only the high one, so two byte products come out side by side.
module czn_vpu_product_tree #(
    parameter int unsigned WIDTH = 24,
    parameter int unsigned PART  = 8
) (
    input  logic               split,
    input  logic [  WIDTH-1:0] multiplicand,
    input  logic [  WIDTH-1:0] multiplier,
    output logic [2*WIDTH-1:0] sum_row,
    output logic [2*WIDTH-1:0] carry_row
);

  localparam int unsigned ROW_W = 2 * WIDTH;

  function automatic int unsigned rows_at(int unsigned level);
    int unsigned count = WIDTH;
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

  // One row per multiplier bit
  logic [WIDTH-1:0][ROW_W-1:0] rows;

  localparam logic [WIDTH-1:0] LOW_PART = WIDTH'({PART{1'b1}});
  localparam logic [WIDTH-1:0] HIGH_PART = LOW_PART << (WIDTH - PART);

  for (genvar r = 0; r < WIDTH; r++) begin : g_row
    logic [WIDTH-1:0] row_multiplicand;

    if (r < PART) begin : g_low
      assign row_multiplicand = split ? (multiplicand & LOW_PART) : multiplicand;
    end else if (r >= WIDTH - PART) begin : g_high
      assign row_multiplicand = split ? (multiplicand & HIGH_PART) : multiplicand;
    end else begin : g_middle
      assign row_multiplicand = multiplicand;
    end

    assign rows[r] = ROW_W'(row_multiplicand & {WIDTH{multiplier[r]}}) << r;
  end

  // 3:2 compressor levels. Carries out of the top bit are dropped, because the
  // product fits in the row width.
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int unsigned IN_ROWS = rows_at(l);
    localparam int unsigned GROUPS = IN_ROWS / 3;
    localparam int unsigned OUT_ROWS = IN_ROWS - GROUPS;

    logic [ IN_ROWS-1:0][ROW_W-1:0] in_rows;
    logic [OUT_ROWS-1:0][ROW_W-1:0] out_rows;

    if (l == 0) begin : g_first
      assign in_rows = rows;
    end else begin : g_next
      assign in_rows = g_level[l-1].out_rows;
    end

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      logic [ROW_W-1:0] x;
      logic [ROW_W-1:0] y;
      logic [ROW_W-1:0] z;

      assign x = in_rows[3*g];
      assign y = in_rows[3*g+1];
      assign z = in_rows[3*g+2];
      assign out_rows[2*g] = x ^ y ^ z;
      assign out_rows[2*g+1] = {
        (x[ROW_W-2:0] & y[ROW_W-2:0]) | (x[ROW_W-2:0] & z[ROW_W-2:0]) | (y[ROW_W-2:0] & z[ROW_W-2:0]),
        1'b0
      };
    end

    for (genvar r = 3 * GROUPS; r < IN_ROWS; r++) begin : g_pass
      assign out_rows[r-GROUPS] = in_rows[r];
    end
  end

  assign sum_row   = g_level[LEVELS-1].out_rows[0];
  assign carry_row = g_level[LEVELS-1].out_rows[1];

endmodule
