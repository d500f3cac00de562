// Behavioural scratchpad for the vector unit bench: two ports, random grants, fixed read latency
module tb_vpu_spm #(
    parameter int unsigned ELEM_WORDS = 8192
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  int unsigned                                      read_grant_percent,
    input  int unsigned                                      write_grant_percent,
    input  int unsigned                                      seed,
    // Read port
    input  logic                                             vpu_rd_spm_req_valid,
    output logic                                             spm_vpu_rd_req_ready,
    input  czn_pkg::spm_cmd_t                                vpu_rd_spm_req,
    input  logic               [czn_pkg::VPU_PORT_WORDS-1:0] vpu_rd_spm_req_word_en,
    output logic                                             spm_vpu_rd_rsp_valid,
    output czn_pkg::spm_word_t [czn_pkg::VPU_PORT_WORDS-1:0] spm_vpu_rd_rsp_rdata,
    // Write port
    input  logic                                             vpu_wr_spm_req_valid,
    output logic                                             spm_vpu_wr_req_ready,
    input  czn_pkg::spm_cmd_t                                vpu_wr_spm_req,
    input  logic               [czn_pkg::VPU_PORT_WORDS-1:0] vpu_wr_spm_req_word_en,
    input  czn_pkg::spm_word_t [czn_pkg::VPU_PORT_WORDS-1:0] vpu_wr_spm_req_wdata,
    input  czn_pkg::spm_mask_t [czn_pkg::VPU_PORT_WORDS-1:0] vpu_wr_spm_req_wmask
);

  localparam int unsigned WORDS = czn_pkg::VPU_PORT_WORDS;
  localparam int unsigned LATENCY = czn_pkg::SPM_RD_LATENCY;

  czn_pkg::spm_word_t memory[int unsigned];
  bit written[int unsigned];
  int unsigned protocol_errors;
  int unsigned read_grants;
  int unsigned write_grants;

  logic [LATENCY-1:0] rsp_valid_q;
  czn_pkg::spm_word_t [LATENCY-1:0][WORDS-1:0] rsp_data_q;
  logic read_ready_q;
  logic write_ready_q;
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

  // Grants are drawn a cycle ahead from a generator seeded in reset, so ready does not
  // depend on valid
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ready_q  <= 1'b0;
      write_ready_q <= 1'b0;
      random_state  <= seed * 32'd2654435761 + 32'd1;
    end else begin
      random_state  <= random_state * 32'd1103515245 + 32'd12345;
      read_ready_q  <= ((random_state >> 8) % 100) < read_grant_percent;
      write_ready_q <= ((random_state >> 20) % 100) < write_grant_percent;
    end
  end

  assign spm_vpu_rd_req_ready = read_ready_q;
  assign spm_vpu_wr_req_ready = write_ready_q;

  // Word address checks of one granted request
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

  // Reads: data sampled at the grant, returned LATENCY cycles later
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= '0;
    end else begin
      rsp_valid_q <= {rsp_valid_q[LATENCY-2:0], 1'b0};
      if (vpu_rd_spm_req_valid && spm_vpu_rd_req_ready) begin
        check_request("read", vpu_rd_spm_req, vpu_rd_spm_req_word_en);
        if (vpu_rd_spm_req.write) begin
          $error("tb_vpu_spm: write flag on the read port");
          protocol_errors++;
        end
        read_grants++;
        rsp_valid_q[0] <= 1'b1;
        for (int unsigned i = 0; i < WORDS; i++) begin
          rsp_data_q[0][i] <= vpu_rd_spm_req_word_en[i] ?
              peek(32'(vpu_rd_spm_req.addr) + i) : {8{32'hBADBAD00 + i}};
        end
      end
      for (int unsigned s = 1; s < LATENCY; s++) begin
        rsp_data_q[s] <= rsp_data_q[s-1];
      end
    end
  end

  assign spm_vpu_rd_rsp_valid = rsp_valid_q[LATENCY-1];
  assign spm_vpu_rd_rsp_rdata = rsp_data_q[LATENCY-1];

  // Writes take effect at the grant, byte by byte
  always @(posedge clk) begin
    if (rst_n && vpu_wr_spm_req_valid && spm_vpu_wr_req_ready) begin
      check_request("write", vpu_wr_spm_req, vpu_wr_spm_req_word_en);
      write_grants++;
      for (int unsigned i = 0; i < WORDS; i++) begin
        if (vpu_wr_spm_req_word_en[i]) begin
          int unsigned word;
          czn_pkg::spm_word_t data;
          word = 32'(vpu_wr_spm_req.addr) + i;
          data = peek(word);
          for (int unsigned b = 0; b < czn_pkg::SPM_WORD_BYTES; b++) begin
            if (vpu_wr_spm_req_wmask[i][b]) begin
              data[8*b+:8] = vpu_wr_spm_req_wdata[i][8*b+:8];
            end
          end
          memory[word]  = data;
          written[word] = 1'b1;
        end
      end
    end
  end

  // Requests hold until granted
  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      vpu_rd_spm_req_valid && !spm_vpu_rd_req_ready |=> vpu_rd_spm_req_valid &&
      $stable(
      vpu_rd_spm_req
  ) && $stable(
      vpu_rd_spm_req_word_en
  ))
  else $error("tb_vpu_spm: read request changed before its grant");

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
  else $error("tb_vpu_spm: write request changed before its grant");

endmodule
