// Assertions for czn_qnt_rows: metadata words leave before pruned rows overwrite them
module czn_qnt_rows_chk
  import czn_pkg::*;
  import czn_qnt_pkg::*;
#(
    parameter int unsigned OWED_W = 3,
    parameter int unsigned WORD_SEL_W = 2
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  block_valid,
    input logic                  block_prune,
    input logic                  block_tile_end,
    input index_t                block_row,
    input logic                  meta_push,
    input logic [    OWED_W-1:0] owed,
    input logic [    OWED_W-1:0] words_left,
    input logic [WORD_SEL_W-1:0] word
);

  assert_owed_range :
  assert property (@(posedge clk) disable iff (!rst_n) owed <= OWED_W'(META_WORDS));

  assert_words_left_range :
  assert property (@(posedge clk) disable iff (!rst_n) words_left <= OWED_W'(META_WORDS));

  assert_meta_push_alone :
  assert property (@(posedge clk) disable iff (!rst_n) meta_push |-> !block_valid);

  // A tile's last row opens its words only once the tile before has sent all of its own
  assert_tile_after_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      (block_valid && block_prune && block_tile_end) |-> (words_left == '0));

  // A row of the next tile files its word only after the word of the same rows has left
  assert_row_after_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      (block_valid && block_prune && (words_left != '0)) |->
      (WORD_SEL_W'(block_row >> $clog2(META_ROWS_PER_WORD)) < word));

endmodule
