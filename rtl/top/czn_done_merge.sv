// Two job-done streams into one, first input first
module czn_done_merge (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               first_merge_done_valid,
    output logic               merge_first_done_ready,
    input  czn_pkg::job_done_t first_merge_done,
    input  logic               second_merge_done_valid,
    output logic               merge_second_done_ready,
    input  czn_pkg::job_done_t second_merge_done,
    output logic               merge_cmd_done_valid,
    input  logic               cmd_merge_done_ready,
    output czn_pkg::job_done_t merge_cmd_done
);

  logic               out_valid;
  logic               out_ready;
  czn_pkg::job_done_t out_done;

  // Selection
  assign out_valid = first_merge_done_valid || second_merge_done_valid;
  assign out_done = first_merge_done_valid ? first_merge_done : second_merge_done;
  assign merge_first_done_ready = out_ready;
  assign merge_second_done_ready = out_ready && !first_merge_done_valid;

  // Output slice
  czn_skid #(
      .WIDTH($bits(czn_pkg::job_done_t))
  ) u_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_valid),
      .in_ready (out_ready),
      .in_data  (out_done),
      .out_valid(merge_cmd_done_valid),
      .out_ready(cmd_merge_done_ready),
      .out_data (merge_cmd_done)
  );

endmodule
