// Assertions for czn_acc: credits, tile FIFO, result stream and write-back
module czn_acc_chk
  import czn_acc_pkg::*;
#(
    parameter  czn_pkg::czn_build_e BUILD = czn_pkg::CZN_BUILD_SMALL,
    localparam int unsigned         GRID  = czn_pkg::build_grid(BUILD),
    localparam int unsigned         WORDS = czn_pkg::build_wide_port_words(BUILD)
) (
    input logic clk,
    input logic rst_n,
    input czn_pkg::dpe_result_t [GRID-1:0][GRID-1:0][1:0] dpe_acc_result,
    input logic opf_acc_tile_valid,
    input logic acc_opf_tile_ready,
    input czn_pkg::acc_tile_t opf_acc_tile,
    input logic [czn_pkg::TILE_COLS_MAX-1:0][31:0] opf_acc_tile_bias,
    input logic acc_opf_credit,
    input logic acc_wr_spm_req_valid,
    input logic spm_acc_wr_req_ready,
    input logic spm_acc_wr_grant,
    input czn_pkg::spm_cmd_t acc_wr_spm_req,
    input logic [WORDS-1:0] acc_wr_spm_req_word_en,
    input czn_pkg::spm_word_t [WORDS-1:0] acc_wr_spm_req_wdata,
    input czn_pkg::spm_mask_t [WORDS-1:0] acc_wr_spm_req_wmask,
    input logic acc_cmd_done_valid,
    input logic cmd_acc_done_ready,
    input czn_pkg::job_done_t acc_cmd_done,
    input logic acc_busy,
    // Internal state
    input czn_acc_pkg::tile_state_e [TILE_BUFFERS-1:0] tile_state_q,
    input czn_pkg::acc_tile_t [TILE_BUFFERS-1:0] tile_desc_q,
    input logic writeback_push,
    input logic writeback_job_end,
    input logic writeback_row_done,
    input logic writeback_tile_last_row,
    input czn_acc_pkg::tile_tag_t writeback_tile_tag
);

  localparam int unsigned WORD_BYTES = czn_pkg::SPM_WORD_BYTES;
  localparam int unsigned ADDR_W = czn_pkg::SPM_ADDR_W;

  logic settled_q;
  logic checks_off;
  logic tile_accept;
  logic [1:0] tiles_held_q;

  assign tile_accept = opf_acc_tile_valid && acc_opf_tile_ready;

  // Multi-cycle properties also end at the first edge after a reset, because a gated
  // clock can stop for the whole reset and Verilator tests disable iff at edges only
  assign checks_off  = !rst_n || !settled_q;

  // Tiles held between acceptance and the credit that returns them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= 1'b0;
      tiles_held_q <= '0;
    end else begin
      settled_q <= 1'b1;
      tiles_held_q <= tiles_held_q + 2'(tile_accept) - 2'(acc_opf_credit);
    end
  end

  a_quiet_in_reset :
  assert property (@(posedge clk) !settled_q |-> !acc_opf_tile_ready && !acc_wr_spm_req_valid
      && !acc_cmd_done_valid && !acc_opf_credit)
  else $error("czn_acc: handshake active in reset or in the cycle it is released");

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) tiles_held_q <= 2'd2)
  else $error("czn_acc: more than two tiles held, opf would exceed its credits");

  a_credit_has_tile :
  assert property (@(posedge clk) disable iff (!rst_n) acc_opf_credit |-> tiles_held_q != '0
      || tile_accept)
  else $error("czn_acc: credit returned with no tile held");

  // Tile FIFO
  a_tile_held :
  assert property (@(posedge clk) disable iff (checks_off) opf_acc_tile_valid && !acc_opf_tile_ready
      |=> opf_acc_tile_valid && $stable(
      opf_acc_tile
  ) && $stable(
      opf_acc_tile_bias
  ))
  else $error("czn_acc: tile FIFO entry changed or withdrawn before acceptance");

  a_tile_shape :
  assert property (@(posedge clk) disable iff (!rst_n) tile_accept |-> opf_acc_tile.rows != '0
      && opf_acc_tile.cols != '0 && !(opf_acc_tile.dual && opf_acc_tile.sparse)
      && 32'(opf_acc_tile.cols) <= (opf_acc_tile.sparse ? 4 * GRID : 2 * GRID)
      && 32'(opf_acc_tile.rows) <= (opf_acc_tile.dual ? 4 * GRID : 2 * GRID))
  else
    $error(
        "czn_acc: tile of %0d x %0d outside the grid (dual %0d, sparse %0d)",
        opf_acc_tile.rows,
        opf_acc_tile.cols,
        opf_acc_tile.dual,
        opf_acc_tile.sparse
    );

  // Result stream: every engine pipe in step with engine (0, 0) pipe 0. Only
  // the control fields of a result are checked here.
  /* verilator lint_off UNUSEDSIGNAL */
  czn_pkg::dpe_result_t lead;
  /* verilator lint_on UNUSEDSIGNAL */
  assign lead = dpe_acc_result[0][0][0];

  for (genvar row = 0; row < GRID; row++) begin : g_row
    for (genvar column = 0; column < GRID; column++) begin : g_column
      /* verilator lint_off UNUSEDSIGNAL */
      czn_pkg::dpe_result_t result0;
      czn_pkg::dpe_result_t result1;
      /* verilator lint_on UNUSEDSIGNAL */
      assign result0 = dpe_acc_result[row][column][0];
      assign result1 = dpe_acc_result[row][column][1];

      a_lockstep :
      assert property (@(posedge clk) disable iff (!rst_n) result0.valid == lead.valid
          && (!lead.valid || (result0.slot == lead.slot && result0.first == lead.first
          && result0.last == lead.last && result0.tile == lead.tile)))
      else $error("czn_acc: engine (%0d, %0d) out of step with engine (0, 0)", row, column);

      a_second_pipe :
      assert property (@(posedge clk) disable iff (!rst_n) result1.valid == (lead.valid
          && (tile_desc_q[lead.tile].dual || tile_desc_q[lead.tile].sparse))
          && (!result1.valid || (result1.slot == lead.slot && result1.first == lead.first
          && result1.last == lead.last && result1.tile == lead.tile)))
      else
        $error(
            "czn_acc: engine (%0d, %0d) pipe 1 valid outside a dual or sparse tile, or missing",
            row,
            column
        );
    end
  end

  a_result_has_tile :
  assert property (@(posedge clk) disable iff (!rst_n) lead.valid
      |-> tile_state_q[lead.tile] == TILE_FILL)
  else $error("czn_acc: result for tile buffer %0d, which is not filling", lead.tile);

  // Slots 0 to 3 in order, one per cycle at most, so a slot comes back no
  // sooner than four cycles later
  logic            seen_q;
  logic      [1:0] slot_q;
  logic            first_q;
  logic            last_q;
  tile_tag_t       tile_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q  <= 1'b0;
      slot_q  <= 2'd3;
      first_q <= 1'b0;
      last_q  <= 1'b1;
      tile_q  <= '1;
    end else if (lead.valid) begin
      seen_q  <= 1'b1;
      slot_q  <= lead.slot;
      first_q <= lead.first;
      last_q  <= lead.last;
      tile_q  <= lead.tile;
    end
  end

  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n) lead.valid |-> lead.slot == slot_q + 2'd1)
  else $error("czn_acc: slot %0d after slot %0d", lead.slot, slot_q);

  a_block_fields :
  assert property (@(posedge clk) disable iff (!rst_n) lead.valid && lead.slot != 2'd0
      |-> lead.first == first_q && lead.last == last_q && lead.tile == tile_q)
  else $error("czn_acc: first, last or tile changed inside a block");

  a_tile_order :
  assert property (@(posedge clk) disable iff (!rst_n) lead.valid && lead.slot == 2'd0
      |-> (last_q ? (lead.first && lead.tile == tile_q + 1'b1)
      : (!lead.first && lead.tile == tile_q)))
  else $error("czn_acc: tile sequence broken (seen %0d)", seen_q);

  // Write-back: the request, and its row position, stay put until granted
  a_request_held :
  assert property (@(posedge clk) disable iff (checks_off) acc_wr_spm_req_valid
      && !spm_acc_wr_req_ready |=> acc_wr_spm_req_valid && $stable(
      acc_wr_spm_req
  ) && $stable(
      acc_wr_spm_req_word_en
  ) && $stable(
      acc_wr_spm_req_wdata
  ) && $stable(
      acc_wr_spm_req_wmask
  ))
  else $error("czn_acc: scratchpad request changed before its grant");

  a_request_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) acc_wr_spm_req_valid
      |-> acc_wr_spm_req.write && (32'(acc_wr_spm_req.addr) % WORDS == 0))
  else $error("czn_acc: write request at word %0h not aligned to the port", acc_wr_spm_req.addr);

  a_request_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) acc_wr_spm_req_valid
      |-> acc_wr_spm_req_word_en != '0)
  else $error("czn_acc: write request with no bytes");

  // Bytes only inside the current row of the tile. The row is counted here
  // from the row ends the write-back reports.
  tile_row_t row_q;
  /* verilator lint_off UNUSEDSIGNAL */
  czn_pkg::acc_tile_t write_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ADDR_W-1:0] row_start;
  logic [7:0] row_bytes;
  logic [WORDS-1:0][WORD_BYTES-1:0] byte_inside;

  assign write_desc = tile_desc_q[writeback_tile_tag];
  assign row_start = ADDR_W'(write_desc.c_addr) + ADDR_W'(write_desc.c_stride * 32'(row_q));
  assign row_bytes = write_desc.out_bf16 ? {1'b0, write_desc.cols, 1'b0} : {write_desc.cols, 2'b00};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q <= '0;
    end else if (writeback_row_done) begin
      row_q <= writeback_tile_last_row ? '0 : row_q + 1'b1;
    end
  end

  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      for (int byte_index = 0; byte_index < WORD_BYTES; byte_index++) begin
        logic [ADDR_W-1:0] address;
        logic [ADDR_W-1:0] offset;
        address = {acc_wr_spm_req.addr, 5'd0} + ADDR_W'(WORD_BYTES * word + byte_index);
        offset = address - row_start;
        byte_inside[word][byte_index] = !acc_wr_spm_req_wmask[word][byte_index]
            || (acc_wr_spm_req_word_en[word] && offset < ADDR_W'(row_bytes));
      end
    end
  end

  a_bytes_inside_tile :
  assert property (@(posedge clk) disable iff (!rst_n) acc_wr_spm_req_valid
      |-> tile_state_q[writeback_tile_tag] == TILE_WRITE && (&byte_inside))
  else $error("czn_acc: write outside row %0d of tile buffer %0d", row_q, writeback_tile_tag);

  a_last_row_matches :
  assert property (@(posedge clk) disable iff (!rst_n) writeback_row_done
      |-> writeback_tile_last_row == (32'(row_q) + 1 == 32'(write_desc.rows)))
  else $error("czn_acc: tile ended after %0d rows, expected %0d", row_q + 1, write_desc.rows);

  // Pushes and grant pulses. A push is counted only in a cycle with valid and ready high.
  logic       push;
  logic [2:0] ungranted_q;
  logic [2:0] end_owed_q;
  logic       end_pushed_q;
  logic       done_seen_q;
  logic       done_rise;

  assign push = acc_wr_spm_req_valid && spm_acc_wr_req_ready;
  assign done_rise = acc_cmd_done_valid && !done_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ungranted_q  <= '0;
      end_owed_q   <= '0;
      end_pushed_q <= 1'b0;
      done_seen_q  <= 1'b0;
    end else begin
      ungranted_q <= ungranted_q + 3'(push) - 3'(spm_acc_wr_grant);
      if (writeback_job_end) begin
        end_owed_q <= ungranted_q + 3'd1 - 3'(spm_acc_wr_grant);
      end else if (spm_acc_wr_grant && end_owed_q != '0) begin
        end_owed_q <= end_owed_q - 3'd1;
      end
      if (writeback_job_end) begin
        end_pushed_q <= 1'b1;
      end else if (done_rise) begin
        end_pushed_q <= 1'b0;
      end
      done_seen_q <= acc_cmd_done_valid && !cmd_acc_done_ready;
    end
  end

  a_push_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) writeback_push == push)
  else $error("czn_acc: push counted without valid and ready, or a push not counted");

  a_job_end_pushed :
  assert property (@(posedge clk) disable iff (!rst_n) writeback_job_end |-> writeback_push)
  else $error("czn_acc: job's last write marked without a push");

  a_grant_has_push :
  assert property (@(posedge clk) disable iff (!rst_n) spm_acc_wr_grant |-> ungranted_q != '0)
  else $error("czn_acc: grant pulse with no write waiting for it");

  a_ungranted_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ungranted_q <= 3'd3)
  else
    $error(
        "czn_acc: %0d writes without a grant pulse, more than the queue and pulse hold", ungranted_q
    );

  a_done_after_last_grant :
  assert property (@(posedge clk) disable iff (checks_off) done_rise
      |-> end_pushed_q && end_owed_q == '0 && $past(
      spm_acc_wr_grant
  ))
  else $error("czn_acc: done before the grant pulse of the job's last write");

  a_busy_ungranted :
  assert property (@(posedge clk) disable iff (!rst_n) (ungranted_q != '0) |-> acc_busy)
  else $error("czn_acc: idle while a write waits for its grant pulse");

  // Done
  a_done_held :
  assert property (@(posedge clk) disable iff (checks_off) acc_cmd_done_valid && !cmd_acc_done_ready
      |=> acc_cmd_done_valid && $stable(
      acc_cmd_done
  ))
  else $error("czn_acc: done withdrawn or changed before taken");

  a_done_ok :
  assert property (@(posedge clk) disable iff (!rst_n) acc_cmd_done_valid
      |-> acc_cmd_done.status == czn_pkg::STATUS_OK)
  else $error("czn_acc: done with status %0h", acc_cmd_done.status);

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (tiles_held_q != '0) |-> acc_busy)
  else $error("czn_acc: idle while holding a tile");

  // Reached
  logic row_middle_q;
  logic last_sparse_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_middle_q  <= 1'b0;
      last_sparse_q <= 1'b0;
    end else begin
      if (push) begin
        row_middle_q <= !writeback_row_done;
      end
      if (tile_accept) begin
        last_sparse_q <= opf_acc_tile.sparse;
      end
    end
  end

  c_second_request :
  cover property (@(posedge clk) disable iff (!rst_n) acc_wr_spm_req_valid
      && !writeback_row_done && spm_acc_wr_req_ready);
  c_three_request_row :
  cover property (@(posedge clk) disable iff (!rst_n) push && row_middle_q && !writeback_row_done);
  c_sparse_after_dense_held :
  cover property (@(posedge clk) disable iff (!rst_n) tile_accept && opf_acc_tile.sparse
      && !last_sparse_q && tiles_held_q != '0);
  c_dense_after_sparse_held :
  cover property (@(posedge clk) disable iff (!rst_n) tile_accept && !opf_acc_tile.sparse
      && last_sparse_q && tiles_held_q != '0);
  c_both_buffers_held :
  cover property (@(posedge clk) disable iff (!rst_n) tiles_held_q == 2'd2 && opf_acc_tile_valid);

endmodule
