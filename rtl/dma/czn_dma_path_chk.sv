// Assertions on a realigner: the stream's row framing must match the row walk
module czn_dma_path_chk
  import czn_dma_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           row_valid,
    input dma_row_t       row,
    input logic           chunk_fire,
    input dma_chunk_tag_t chunk_tag,
    input logic           last_chunk
);

  logic unused_fields;
  assign unused_fields = ^{row.addr, row.bytes, row.words, row.chunks, row.tile_last,
                           chunk_tag.bytes, chunk_tag.tile_last, chunk_tag.poison};

`ifdef FORMAL
  formal_row_framing :
  assert property (@(posedge clk) !rst_n || !chunk_fire || (chunk_tag.row_last == last_chunk));
`else
  // Every chunk arrives with its row in place
  a_chunk_has_row :
  assert property (@(posedge clk) disable iff (!rst_n) chunk_fire |-> row_valid)
  else $error("czn_dma: data chunk without a destination row");

  // The transform ends each row where the walk does
  a_row_framing :
  assert property (@(posedge clk) disable iff (!rst_n)
      chunk_fire |-> (chunk_tag.row_last == last_chunk))
  else
    $error("czn_dma: row_last %0d where the row walk has last %0d", chunk_tag.row_last, last_chunk);

  a_job_framing :
  assert property (@(posedge clk) disable iff (!rst_n)
      chunk_fire && last_chunk |-> (chunk_tag.job_last == row.job_last) &&
      (chunk_tag.slot == row.slot))
  else $error("czn_dma: job end or slot of the data disagrees with the row walk");
`endif

endmodule
