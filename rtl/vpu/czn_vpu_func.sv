// Function unit: VEXP2, VRCP and VRSQRT on eight fully pipelined lanes. An instruction's
// source is captured whole when it is taken and fed to the lanes in four groups of eight on
// consecutive cycles, so a new instruction can be taken every fourth cycle. The results of the
// first three groups wait in a gather register and leave with the fourth group as one write.
module czn_vpu_func
  import czn_vpu_pkg::*;
  import czn_vpu_func_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  logic     issue_func_valid,
    output logic     func_issue_ready,
    input  func_op_e issue_func_op,
    input  reg_idx_t issue_func_rd,
    input  lanes_t   issue_func_data,
    output logic     func_write_valid,
    output reg_idx_t func_write_rd,
    output lanes_t   func_write_data,
    output logic     func_busy
);

  typedef logic [FUNC_PIPES-1:0][31:0] group_t;

  typedef struct packed {
    func_op_e                       op;
    reg_idx_t                       rd;
    logic [$clog2(FUNC_GROUPS)-1:0] group;
  } func_tag_t;

  localparam int unsigned GROUP_W = $clog2(FUNC_GROUPS);
  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(FUNC_GROUPS - 1);

  // Capture and feed
  logic issue_accept;
  lanes_t capture_data_q;
  logic feed_valid_q;
  func_tag_t feed_tag_q;
  logic feed_last;
  group_t feed_group;

  assign issue_accept = issue_func_valid && func_issue_ready;
  assign feed_last = feed_tag_q.group == LAST_GROUP;
  assign func_issue_ready = !feed_valid_q || feed_last;

  // The data is loaded whenever a new instruction could be taken, because the handshake comes
  // late in the cycle and the data is already stable.
  always_ff @(posedge clk) begin
    if (func_issue_ready) begin
      capture_data_q <= issue_func_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_valid_q <= 1'b0;
    end else if (issue_accept || (feed_valid_q && feed_last)) begin
      feed_valid_q <= issue_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_accept) begin
      feed_tag_q <= '{op: issue_func_op, rd: issue_func_rd, group: '0};
    end else if (feed_valid_q) begin
      feed_tag_q.group <= feed_tag_q.group + GROUP_W'(1);
    end
  end

  assign feed_group = capture_data_q[feed_tag_q.group*FUNC_PIPES+:FUNC_PIPES];

  // Stage valids and tags
  logic [FUNC_STAGES-1:0] stage_valid_q;
  func_tag_t [FUNC_STAGES-1:0] stage_tag_q;
  logic [FUNC_STAGES-1:0] stage_enable;

  assign stage_enable = {stage_valid_q[FUNC_STAGES-2:0], feed_valid_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= stage_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (feed_valid_q) begin
      stage_tag_q[0] <= feed_tag_q;
    end
    for (int stage = 1; stage < FUNC_STAGES; stage++) begin
      if (stage_valid_q[stage-1]) begin
        stage_tag_q[stage] <= stage_tag_q[stage-1];
      end
    end
  end

  // Lanes
  group_t lane_result;

  for (genvar lane = 0; lane < FUNC_PIPES; lane++) begin : g_lane
    czn_vpu_func_lane u_lane (
        .clk         (clk),
        .stage_enable(stage_enable),
        .lane_op     (feed_tag_q.op),
        .lane_operand(feed_group[lane]),
        .lane_result (lane_result[lane])
    );
  end

  // Gather and write
  logic out_valid;
  reg_idx_t out_rd;
  logic [GROUP_W-1:0] out_group;
  group_t [FUNC_GROUPS-2:0] gather_q;

  assign out_valid = stage_valid_q[FUNC_STAGES-1];
  assign out_rd = stage_tag_q[FUNC_STAGES-1].rd;
  assign out_group = stage_tag_q[FUNC_STAGES-1].group;

  for (genvar group = 0; group < FUNC_GROUPS - 1; group++) begin : g_gather
    always_ff @(posedge clk) begin
      if (out_valid && (out_group == GROUP_W'(group))) begin
        gather_q[group] <= lane_result;
      end
    end
  end

  assign func_write_valid = out_valid && (out_group == LAST_GROUP);
  assign func_write_rd = out_rd;
  assign func_write_data = {lane_result, gather_q};

  assign func_busy = feed_valid_q || (|stage_valid_q);

endmodule
