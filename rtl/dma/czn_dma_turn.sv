// Corner turn of the transpose buffer
//
// One array of BYTES rows by BYTES bytes turns a block of up to E x E elements
// (E = BYTES >> size), taking one line and giving one line per cycle. Blocks
// alternate their orientation: a block written by rows is read by columns, and
// the next one is written into columns and read by rows, so line i of the block
// being written holds exactly the elements that the block being read gives as
// its line i. A line is written once the reader has passed it or will never
// read it, so one array holds the block being read and the next being written.
module czn_dma_turn
  import czn_dma_pkg::*;
#(
    parameter int unsigned BYTES  = 32,
    parameter int unsigned META_W = 8
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_valid,
    output logic                     in_ready,
    input  logic [      BYTES*8-1:0] in_data,
    input  logic [              1:0] in_size,
    input  logic                     in_last,
    input  logic [  $clog2(BYTES):0] in_lines_out,
    input  logic [       META_W-1:0] in_meta,
    output logic                     out_valid,
    input  logic                     out_ready,
    output logic [      BYTES*8-1:0] out_data,
    output logic                     out_last,
    output logic [$clog2(BYTES)-1:0] out_line,
    output logic [  $clog2(BYTES):0] out_lines_in,
    output logic [       META_W-1:0] out_meta,
    output logic                     idle
);

  localparam int unsigned LINE_W = $clog2(BYTES);

  // Block being written
  logic [LINE_W-1:0] write_line_q;
  logic write_columns_q;
  logic write_done_q;
  logic [1:0] write_size_q;
  logic [LINE_W:0] write_lines_out_q;
  logic [LINE_W:0] write_lines_in_q;
  logic [META_W-1:0] write_meta_q;
  logic line_free;
  logic in_fire;
  logic block_written;

  // Block being read
  logic read_valid_q;
  logic [LINE_W-1:0] read_line_q;
  logic read_rows_q;
  logic [1:0] read_size_q;
  logic [LINE_W:0] read_lines_out_q;
  logic [LINE_W:0] read_lines_in_q;
  logic [META_W-1:0] read_meta_q;
  logic out_fire;
  logic read_last;
  logic hand_over;

  logic [BYTES-1:0][BYTES*8-1:0] array;
  logic [BYTES*8-1:0] gathered;

  // Write side
  // A line may be written when the reader has passed it, never reads it, or
  // is empty. A block of another element size waits for an empty reader.
  assign line_free = !read_valid_q ||
      ((in_size == read_size_q) &&
       ((write_line_q < read_line_q[LINE_W-1:0]) ||
        ((LINE_W + 1)'(write_line_q) >= read_lines_out_q)));
  assign in_ready = !write_done_q && line_free;
  assign in_fire = in_valid && in_ready;
  assign block_written = in_fire && in_last;

  // Read side
  assign out_valid = read_valid_q;
  assign read_last = ((LINE_W + 1)'(read_line_q) == read_lines_out_q - 1'b1);
  assign out_fire = out_valid && out_ready;
  assign out_last = read_last;
  assign out_line = read_line_q;
  assign out_lines_in = read_lines_in_q;
  assign out_meta = read_meta_q;
  assign hand_over = (write_done_q || block_written) && (!read_valid_q || (out_fire && read_last));
  assign idle = !read_valid_q && !write_done_q && (write_line_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_line_q <= '0;
      write_columns_q <= 1'b0;
      write_done_q <= 1'b0;
      read_valid_q <= 1'b0;
      read_line_q <= '0;
    end else begin
      if (in_fire) begin
        write_line_q <= in_last ? '0 : write_line_q + 1'b1;
      end
      if (block_written) begin
        write_columns_q <= !write_columns_q;
      end
      if (hand_over) begin
        write_done_q <= 1'b0;
      end else if (block_written) begin
        write_done_q <= 1'b1;
      end
      if (hand_over) begin
        read_valid_q <= 1'b1;
        read_line_q  <= '0;
      end else if (out_fire) begin
        read_valid_q <= !read_last;
        read_line_q  <= read_line_q + 1'b1;
      end
    end
  end

  // Block settings
  always_ff @(posedge clk) begin
    if (block_written) begin
      write_size_q <= in_size;
      write_lines_out_q <= in_lines_out;
      write_lines_in_q <= (LINE_W + 1)'(write_line_q) + 1'b1;
      write_meta_q <= in_meta;
    end
    if (hand_over) begin
      read_rows_q <= write_done_q ? !write_columns_q : write_columns_q;
      read_size_q <= write_done_q ? write_size_q : in_size;
      read_lines_out_q <= write_done_q ? write_lines_out_q : in_lines_out;
      read_lines_in_q <= write_done_q ? write_lines_in_q : (LINE_W + 1)'(write_line_q) + 1'b1;
      read_meta_q <= write_done_q ? write_meta_q : in_meta;
    end
  end

  // Array write, one byte at a time
  for (genvar row = 0; row < BYTES; row++) begin : g_row
    for (genvar lane = 0; lane < BYTES; lane++) begin : g_lane
      logic [7:0] byte_q;
      logic [7:0] column_data;
      logic column_hit;

      // Byte and line of this lane when a block is written into columns
      always_comb begin
        column_data = in_data[lane*8+:8];
        column_hit  = 1'b0;
        for (int size = 0; size < 3; size++) begin
          if ((in_size == 2'(size)) && (row < (BYTES >> size))) begin
            column_data = in_data[((row<<size)+(lane&((1<<size)-1)))*8+:8];
            column_hit  = (write_line_q == LINE_W'(lane >> size));
          end
        end
      end

      always_ff @(posedge clk) begin
        if (in_fire && (write_columns_q ? column_hit : (write_line_q == LINE_W'(row)))) begin
          byte_q <= write_columns_q ? column_data : in_data[lane*8+:8];
        end
      end

      assign array[row][lane*8+:8] = byte_q;
    end
  end

  // Line gather
  // Elements past the lines written are zero, so no stale byte leaves the turn
  always_comb begin
    gathered = '0;
    for (int size = 0; size < 3; size++) begin
      for (int lane = 0; lane < BYTES; lane++) begin
        if ((read_size_q == 2'(size)) && ((lane >> size) < int'(read_lines_in_q))) begin
          if (read_rows_q) begin
            gathered[lane*8+:8] = array[read_line_q][lane*8+:8];
          end else begin
            gathered[lane*8+:8] = array[lane>>size][
                (((int'(read_line_q) << size) + (lane & ((1 << size) - 1))) & (BYTES - 1))*8+:8];
          end
        end
      end
    end
  end

  assign out_data = gathered;

endmodule
