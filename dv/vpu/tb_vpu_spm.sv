// Behavioural scratchpad for the vector unit bench: queued ports with random grants at the heads
module tb_vpu_spm #(
    parameter int unsigned ELEM_WORDS = 8192
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  int unsigned                                      read_grant_percent,
    input  int unsigned                                      write_grant_percent,
    input  int unsigned                                      read_hold,
    input  int unsigned                                      write_hold,
    input  int unsigned                                      seed,
    // Read port
    input  logic                                             vpu_rd_spm_req_valid,
    output logic                                             spm_vpu_rd_req_ready,
    input  czn_pkg::spm_cmd_t                                vpu_rd_spm_req,
    input  logic               [czn_pkg::VPU_PORT_WORDS-1:0] vpu_rd_spm_req_word_en,
    output logic                                             spm_vpu_rd_grant,
    output logic                                             spm_vpu_rd_rsp_valid,
    output czn_pkg::spm_word_t [czn_pkg::VPU_PORT_WORDS-1:0] spm_vpu_rd_rsp_rdata,
    // Write port
    input  logic                                             vpu_wr_spm_req_valid,
    output logic                                             spm_vpu_wr_req_ready,
    input  czn_pkg::spm_cmd_t                                vpu_wr_spm_req,
    input  logic               [czn_pkg::VPU_PORT_WORDS-1:0] vpu_wr_spm_req_word_en,
    input  czn_pkg::spm_word_t [czn_pkg::VPU_PORT_WORDS-1:0] vpu_wr_spm_req_wdata,
    input  czn_pkg::spm_mask_t [czn_pkg::VPU_PORT_WORDS-1:0] vpu_wr_spm_req_wmask,
    output logic                                             spm_vpu_wr_grant
);

  localparam int unsigned WORDS = czn_pkg::VPU_PORT_WORDS;
  localparam int unsigned LATENCY = czn_pkg::SPM_RD_LATENCY;
  localparam int unsigned QUEUE_DEPTH = 2;

  typedef struct {
    czn_pkg::spm_cmd_t              cmd;
    logic [WORDS-1:0]               word_en;
    czn_pkg::spm_word_t [WORDS-1:0] wdata;
    czn_pkg::spm_mask_t [WORDS-1:0] wmask;
  } request_t;

  czn_pkg::spm_word_t memory[int unsigned];
  bit written[int unsigned];
  int unsigned protocol_errors;
  int unsigned read_grants;
  int unsigned write_grants;
  int unsigned read_held_grants;
  int unsigned write_held_grants;

  request_t read_queue[$];
  request_t write_queue[$];
  int unsigned read_head_wait;
  int unsigned write_head_wait;
  logic [LATENCY-1:0] rsp_valid_q;
  czn_pkg::spm_word_t [LATENCY-1:0][WORDS-1:0] rsp_data_q;
  logic read_ready_q;
  logic write_ready_q;
  logic read_grant_q;
  logic write_grant_q;
  int unsigned random_state;

  function automatic czn_pkg::spm_word_t peek(int unsigned word);
    return memory.exists(word) ? memory[word] : '0;
  endfunction

  function automatic void poke(int unsigned word, czn_pkg::spm_word_t data);
    memory[word] = data;
  endfunction

  function automatic void clear();
    memory.delete();
    written.delete();
  endfunction

  // Word address checks of one pushed request
  function automatic void check_request(string port, czn_pkg::spm_cmd_t request,
                                        logic [WORDS-1:0] word_en);
    if (request.addr[1:0] != 2'b00) begin
      $error("tb_vpu_spm: %s request at word %0h is not aligned to four words", port, request.addr);
      protocol_errors++;
    end
    if (word_en == '0) begin
      $error("tb_vpu_spm: %s request at word %0h enables no word", port, request.addr);
      protocol_errors++;
    end
    if (32'(request.addr) + WORDS > ELEM_WORDS) begin
      $error("tb_vpu_spm: %s request at word %0h leaves the element store", port, request.addr);
      protocol_errors++;
    end
  endfunction

  // Writes take effect at the grant, byte by byte
  function automatic void perform_write(request_t request);
    for (int unsigned i = 0; i < WORDS; i++) begin
      if (request.word_en[i]) begin
        int unsigned word;
        czn_pkg::spm_word_t data;
        word = 32'(request.cmd.addr) + i;
        data = peek(word);
        for (int unsigned b = 0; b < czn_pkg::SPM_WORD_BYTES; b++) begin
          if (request.wmask[i][b]) begin
            data[8*b+:8] = request.wdata[i][8*b+:8];
          end
        end
        memory[word]  = data;
        written[word] = 1'b1;
      end
    end
  endfunction

  // One cycle of both ports. A head is granted only after it has waited the port's hold at
  // the head, and then in the given percentage of cycles, drawn from a generator seeded in
  // reset. Only requests queued before this cycle are heads, so nothing is granted in its
  // push cycle. Ready is a register, high when the queue will have room in the next cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_queue.delete();
      write_queue.delete();
      read_head_wait <= 0;
      write_head_wait <= 0;
      read_ready_q <= 1'b0;
      write_ready_q <= 1'b0;
      read_grant_q <= 1'b0;
      write_grant_q <= 1'b0;
      rsp_valid_q <= '0;
      random_state <= seed * 32'd2654435761 + 32'd1;
    end else begin
      bit read_grant;
      bit write_grant;
      random_state <= random_state * 32'd1103515245 + 32'd12345;
      read_grant = (read_queue.size() != 0) && (read_head_wait >= read_hold) &&
          (((random_state >> 8) % 100) < read_grant_percent);
      write_grant = (write_queue.size() != 0) && (write_head_wait >= write_hold) &&
          (((random_state >> 20) % 100) < write_grant_percent);

      // Reads: data sampled at the grant, returned LATENCY cycles later
      rsp_valid_q <= {rsp_valid_q[LATENCY-2:0], read_grant};
      for (int unsigned s = 1; s < LATENCY; s++) begin
        rsp_data_q[s] <= rsp_data_q[s-1];
      end
      if (read_grant) begin
        request_t request;
        request = read_queue.pop_front();
        read_grants++;
        if (read_hold != 0) read_held_grants++;
        for (int unsigned i = 0; i < WORDS; i++) begin
          rsp_data_q[0][i] <= request.word_en[i] ?
              peek(32'(request.cmd.addr) + i) : {8{32'hBADBAD00 + i}};
        end
      end
      if (write_grant) begin
        write_grants++;
        if (write_hold != 0) write_held_grants++;
        perform_write(write_queue.pop_front());
      end
      read_grant_q <= read_grant;
      write_grant_q <= write_grant;
      read_head_wait <= (read_grant || read_queue.size() == 0) ? 0 : read_head_wait + 1;
      write_head_wait <= (write_grant || write_queue.size() == 0) ? 0 : write_head_wait + 1;

      // Pushes
      if (vpu_rd_spm_req_valid && read_ready_q) begin
        request_t request;
        check_request("read", vpu_rd_spm_req, vpu_rd_spm_req_word_en);
        if (vpu_rd_spm_req.write) begin
          $error("tb_vpu_spm: write flag on the read port");
          protocol_errors++;
        end
        request = '{cmd: vpu_rd_spm_req, word_en: vpu_rd_spm_req_word_en, default: '0};
        read_queue.push_back(request);
      end
      if (vpu_wr_spm_req_valid && write_ready_q) begin
        check_request("write", vpu_wr_spm_req, vpu_wr_spm_req_word_en);
        write_queue.push_back('{cmd: vpu_wr_spm_req, word_en: vpu_wr_spm_req_word_en,
                              wdata: vpu_wr_spm_req_wdata, wmask: vpu_wr_spm_req_wmask});
      end
      read_ready_q  <= read_queue.size() < QUEUE_DEPTH;
      write_ready_q <= write_queue.size() < QUEUE_DEPTH;
    end
  end

  assign spm_vpu_rd_req_ready = read_ready_q;
  assign spm_vpu_wr_req_ready = write_ready_q;
  assign spm_vpu_rd_grant = read_grant_q;
  assign spm_vpu_wr_grant = write_grant_q;
  assign spm_vpu_rd_rsp_valid = rsp_valid_q[LATENCY-1];
  assign spm_vpu_rd_rsp_rdata = rsp_data_q[LATENCY-1];

  // Requests hold until pushed
  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      vpu_rd_spm_req_valid && !spm_vpu_rd_req_ready |=> vpu_rd_spm_req_valid &&
      $stable(
      vpu_rd_spm_req
  ) && $stable(
      vpu_rd_spm_req_word_en
  ))
  else $error("tb_vpu_spm: read request changed before its push");

  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      vpu_wr_spm_req_valid && !spm_vpu_wr_req_ready |=> vpu_wr_spm_req_valid &&
      $stable(
      vpu_wr_spm_req
  ) && $stable(
      vpu_wr_spm_req_word_en
  ) && $stable(
      vpu_wr_spm_req_wdata
  ) && $stable(
      vpu_wr_spm_req_wmask
  ))
  else $error("tb_vpu_spm: write request changed before its push");

endmodule
