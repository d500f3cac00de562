// Leading-zero count in two levels of eight-bit groups
module czn_acc_lzc #(
    parameter  int unsigned WIDTH   = 74,
    localparam int unsigned COUNT_W = $clog2(WIDTH + 1)
) (
    input  logic [  WIDTH-1:0] value,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned GROUPS = (WIDTH + 7) / 8;
  localparam int unsigned PADDED_W = GROUPS * 8;

  logic [PADDED_W-1:0] padded;
  logic [GROUPS-1:0] group_zero;
  logic [GROUPS-1:0][2:0] group_count;

  // Pad below the value so that the top group starts at bit WIDTH-1
  if (PADDED_W > WIDTH) begin : g_pad
    assign padded = {value, {(PADDED_W - WIDTH) {1'b0}}};
  end else begin : g_no_pad
    assign padded = value;
  end

  // Groups, group 0 on top
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    logic [7:0] bits;
    assign bits = padded[PADDED_W-1-8*group-:8];
    assign group_zero[group] = (bits == 8'd0);

    always_comb begin
      group_count[group] = 3'd7;
      for (int bit_index = 0; bit_index < 7; bit_index++) begin
        if (bits[7-bit_index] && group_count[group] == 3'd7) begin
          group_count[group] = 3'(bit_index);
        end
      end
    end
  end

  // First nonzero group
  always_comb begin
    logic found;
    found = 1'b0;
    count = COUNT_W'(WIDTH);
    for (int group = 0; group < GROUPS; group++) begin
      if (!found && !group_zero[group]) begin
        found = 1'b1;
        count = COUNT_W'(8 * group) + COUNT_W'(group_count[group]);
      end
    end
  end

endmodule
