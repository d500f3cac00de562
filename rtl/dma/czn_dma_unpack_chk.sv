// Assertions on the unpacker: the registered step and emit test match the level
module czn_dma_unpack_chk #(
    parameter int unsigned LEVEL_W = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic               xform_valid,
    input logic [LEVEL_W-1:0] step,
    input logic [LEVEL_W-1:0] need,
    input logic [LEVEL_W-1:0] level,
    input logic [LEVEL_W-1:0] level_shifted,
    input logic               level_full
);

`ifdef FORMAL
  formal_level_shifted :
  assert property (@(posedge clk) !rst_n || !xform_valid ||
      (level_shifted == ((level > step) ? level - step : '0)));

  formal_level_full :
  assert property (@(posedge clk) !rst_n || !xform_valid || (level_full == (level >= need)));

  formal_empty_between_jobs :
  assert property (@(posedge clk) !rst_n || xform_valid ||
      ((level == '0) && (level_shifted == '0) && !level_full));
`else
  a_level_shifted :
  assert property (@(posedge clk) disable iff (!rst_n)
      xform_valid |-> (level_shifted == ((level > step) ? level - step : '0)))
  else $error("czn_dma: unpacker level after a step disagrees with its level");

  a_level_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      xform_valid |-> (level_full == (level >= need)))
  else $error("czn_dma: unpacker emit test disagrees with its level");

  // Settings change only between jobs, which must leave the buffer empty
  a_empty_between_jobs :
  assert property (@(posedge clk) disable iff (!rst_n)
      !xform_valid |-> (level == '0) && (level_shifted == '0) && !level_full)
  else $error("czn_dma: unpacker holds bytes without settings");
`endif

endmodule
