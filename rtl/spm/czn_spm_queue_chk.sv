// Assertions for one scratchpad request queue
module czn_spm_queue_chk #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = czn_pkg::SPM_QUEUE_DEPTH,
    parameter int unsigned HEAD_WAIT = czn_pkg::SPM_HEAD_WAIT,
    parameter int unsigned PUSH_WAIT = czn_pkg::SPM_PUSH_WAIT
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  client_queue_valid,
    input logic                                  queue_client_ready,
    input logic [          WIDTH-1:0]            client_queue_data,
    input logic                                  queue_arb_valid,
    input logic [          WIDTH-1:0]            queue_arb_data,
    input logic                                  arb_queue_pop,
    input logic [          DEPTH-1:0][WIDTH-1:0] entry_data,
    input logic [  $clog2(DEPTH)-1:0]            read_pointer,
    input logic [  $clog2(DEPTH)-1:0]            write_pointer,
    input logic [$clog2(DEPTH+1)-1:0]            entry_count
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned AGE_W = $clog2(PUSH_WAIT + 2);
  localparam logic [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};

  logic settled_q;
  logic push;
  logic [COUNT_W-1:0] count_q;
  logic [WIDTH-1:0] model_q[DEPTH];
  logic [AGE_W-1:0] age_q[DEPTH];
  logic [AGE_W-1:0] wait_q;
  logic ready_wrong;
  logic loud_in_reset;
  logic push_when_full;
  logic head_wrong;
  logic pop_without_head;
  logic over_head_wait;
  logic over_push_wait;
  logic behind_too_old;
  logic head_too_old;

  // The ages below hold for a queue of two entries
  if (DEPTH != 2) begin : g_depth
    $error("czn_spm_queue_chk: the age properties are written for two entries");
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

  assign push = client_queue_valid && queue_client_ready;

  // Reference queue: pushed entries in order, and the cycles since each push
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        age_q[i] <= '0;
      end
    end else begin
      if (arb_queue_pop && count_q != '0) begin
        for (int unsigned i = 0; i + 1 < DEPTH; i++) begin
          model_q[i] <= model_q[i+1];
          age_q[i]   <= (age_q[i+1] == AGE_MAX) ? AGE_MAX : age_q[i+1] + 1'b1;
        end
      end else begin
        for (int unsigned i = 0; i < DEPTH; i++) begin
          age_q[i] <= (age_q[i] == AGE_MAX) ? AGE_MAX : age_q[i] + 1'b1;
        end
      end
      if (push && count_q < COUNT_W'(DEPTH)) begin
        model_q[int'(count_q)-int'(arb_queue_pop&&count_q!='0)] <= client_queue_data;
        age_q[int'(count_q)-int'(arb_queue_pop&&count_q!='0)]   <= AGE_W'(1);
      end
      count_q <= count_q + COUNT_W'(push && count_q < COUNT_W'(DEPTH)) -
          COUNT_W'(arb_queue_pop && count_q != '0);
    end
  end

  // Cycles the head has waited
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (queue_arb_valid && !arb_queue_pop) begin
      if (wait_q != AGE_MAX) begin
        wait_q <= wait_q + 1'b1;
      end
    end else begin
      wait_q <= '0;
    end
  end

  // Queue behaviour
  assign ready_wrong = queue_client_ready != (settled_q && count_q < COUNT_W'(DEPTH));
  assign loud_in_reset = !settled_q && (queue_client_ready || queue_arb_valid);
  assign push_when_full = push && count_q >= COUNT_W'(DEPTH);
  // The stored entries, from the read pointer on, are the reference queue
  always_comb begin
    head_wrong = count_q > COUNT_W'(DEPTH) || entry_count != count_q ||
        queue_arb_valid != (count_q != '0) ||
        (count_q != '0 && queue_arb_data !== entry_data[read_pointer]) ||
        write_pointer != read_pointer + $clog2(DEPTH)'(count_q);
    // Clients may leave unused payload fields unknown, so the data compare is exact on x
    for (int unsigned i = 0; i < DEPTH; i++) begin
      head_wrong |= count_q > COUNT_W'(i) &&
          entry_data[read_pointer+$clog2(DEPTH)'(i)] !== model_q[i];
    end
  end

  assign pop_without_head = arb_queue_pop && !queue_arb_valid;

  // Waits from the head and from the push. The entry behind the head was pushed
  // while the head already waited, and a head's age exceeds its wait by at most
  // the wait of the entry in front of it and the cycle in which it moved up.
  assign over_head_wait = queue_arb_valid && wait_q > AGE_W'(HEAD_WAIT);
  assign over_push_wait = arb_queue_pop && queue_arb_valid && age_q[0] > AGE_W'(PUSH_WAIT);
  assign behind_too_old = count_q == COUNT_W'(DEPTH) && age_q[DEPTH-1] > wait_q;
  assign head_too_old = queue_arb_valid && int'(age_q[0]) > int'(wait_q) + HEAD_WAIT + 1;

`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (!ready_wrong);
      assert (!loud_in_reset);
      assert (!push_when_full);
      assert (!head_wrong);
      assert (!pop_without_head);
      assert (!over_head_wait);
      assert (!over_push_wait);
      assert (!behind_too_old);
      assert (!head_too_old);
    end
  end
`else
  a_ready_registered :
  assert property (@(posedge clk) disable iff (!rst_n) !ready_wrong)
  else $error("czn_spm_queue: ready is not the queue's room");

  a_quiet_in_reset :
  assert property (@(posedge clk) !loud_in_reset)
  else $error("czn_spm_queue: ready or a head in reset or in the cycle it is released");

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) !push_when_full)
  else $error("czn_spm_queue: push into a full queue");

  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) !head_wrong)
  else $error("czn_spm_queue: head is not the oldest request pushed since reset");

  a_pop_needs_head :
  assert property (@(posedge clk) disable iff (!rst_n) !pop_without_head)
  else $error("czn_spm_queue: grant of an empty queue");

  a_head_wait :
  assert property (@(posedge clk) disable iff (!rst_n) !over_head_wait)
  else $error("czn_spm_queue: head waited more than %0d cycles", HEAD_WAIT);

  a_push_wait :
  assert property (@(posedge clk) disable iff (!rst_n) !over_push_wait)
  else $error("czn_spm_queue: request granted more than %0d cycles after its push", PUSH_WAIT);

  a_behind_age :
  assert property (@(posedge clk) disable iff (!rst_n) !behind_too_old)
  else $error("czn_spm_queue: the entry behind the head is older than the head's wait");

  a_head_age :
  assert property (@(posedge clk) disable iff (!rst_n) !head_too_old)
  else $error("czn_spm_queue: head older than its wait allows");

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) count_q == COUNT_W'(DEPTH) && arb_queue_pop);
`endif

endmodule
