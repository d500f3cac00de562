// Double-buffered tile of FP32 results. Every engine pipe writes its own
// entries when a slot's last block leaves the loop, and write-back reads one
// tile row at a time. Row m is pipe m / 2G, engine row (m mod 2G) / 2 and
// slot row m mod 2 in columns 0 to 2G - 1. Columns 2G to 4G - 1 of the same
// row come from pipe 1 of the same engine row, which is where a sparse tile
// keeps them.
module czn_acc_tile_buffer
  import czn_acc_pkg::*;
#(
    parameter int unsigned GRID = 4
) (
    input  logic                                                       clk,
    input  logic                     [  GRID-1:0][GRID-1:0][PIPES-1:0] loop_buffer_valid_l4,
    input  czn_acc_pkg::acc_result_t [  GRID-1:0][GRID-1:0][PIPES-1:0] loop_buffer_result_l4,
    input  czn_acc_pkg::tile_tag_t                                     writeback_buffer_tag,
    input  czn_acc_pkg::tile_row_t                                     writeback_buffer_row,
    output logic                     [4*GRID-1:0][    31:0]            buffer_writeback_row
);

  localparam int unsigned GRID_W = $clog2(GRID);

  logic [TILE_BUFFERS-1:0][PIPES-1:0][GRID-1:0][GRID-1:0][SLOTS-1:0][31:0] entry_q;

  // Results in
  for (genvar tag = 0; tag < TILE_BUFFERS; tag++) begin : g_tag
    for (genvar pipe = 0; pipe < PIPES; pipe++) begin : g_pipe
      for (genvar row = 0; row < GRID; row++) begin : g_row
        for (genvar column = 0; column < GRID; column++) begin : g_column
          acc_result_t result;
          assign result = loop_buffer_result_l4[row][column][pipe];

          always_ff @(posedge clk) begin
            for (int slot = 0; slot < SLOTS; slot++) begin
              if (loop_buffer_valid_l4[row][column][pipe] && result.ctrl.last && result.ctrl.tile == tile_tag_t'(tag)
                  && result.ctrl.slot == 2'(slot)) begin
                entry_q[tag][pipe][row][column][slot] <= result.value;
              end
            end
          end
        end
      end
    end
  end

  // Row out
  logic              read_pipe;
  logic [GRID_W-1:0] read_engine_row;
  logic              read_slot_row;

  assign read_pipe = writeback_buffer_row[GRID_W+1];
  assign read_engine_row = writeback_buffer_row[GRID_W:1];
  assign read_slot_row = writeback_buffer_row[0];

  // The upper half is only written back for a sparse tile, whose rows never
  // reach 2G, so it can read pipe 1 without looking at the mode.
  for (genvar column = 0; column < GRID; column++) begin : g_read
    for (genvar slot_column = 0; slot_column < 2; slot_column++) begin : g_slot_column
      assign buffer_writeback_row[2*column+slot_column] =
          entry_q[writeback_buffer_tag][read_pipe][read_engine_row][column]
                 [{
        read_slot_row, 1'(slot_column)
      }];
      assign buffer_writeback_row[2*GRID+2*column+slot_column] =
          entry_q[writeback_buffer_tag][1][read_engine_row][column]
                 [{
        read_slot_row, 1'(slot_column)
      }];
    end
  end

endmodule
