// ============================================================================
// tb_net_regs.sv : controller register responder model
// ============================================================================

module tb_net_regs #(
    parameter int unsigned IDX = 0
) (
    input  logic                  clk_i,
    input  logic                  rst_n_i,
    input  logic                  reg_req_valid_i,
    input  sno_pkg::sno_reg_req_t reg_req_i,
    output logic                  reg_rsp_valid_o,
    output sno_pkg::sno_acc_rsp_t reg_rsp_o,
    output int unsigned           exec_count_o,
    output int unsigned           pop_count_o
);

  import sno_pkg::*;
  import tb_net_pkg::*;

  logic         [31:0] memory  [REG_WORDS];
  int unsigned         delay;
  bit                  busy;
  sno_reg_req_t        request;

  initial begin
    foreach (memory[i]) memory[i] = '0;
    exec_count_o    = 0;
    pop_count_o     = 0;
    busy            = 1'b0;
    reg_rsp_valid_o = 1'b0;
    reg_rsp_o       = '0;
  end

  // Answer 1 to REG_RSP_MAX-1 cycles after the request
  always @(posedge clk_i) begin
    sno_acc_rsp_t answer;
    int unsigned  word;
    reg_rsp_valid_o <= 1'b0;
    if (reg_req_valid_i) begin
      if (busy) $error("regs %0d: request while the previous one is open", IDX);
      request = reg_req_i;
      delay   = $urandom_range(1, REG_RSP_MAX - 1);
    end else if (busy) begin
      delay = delay - 1;
    end
    if ((reg_req_valid_i || busy) && delay == 1) begin
      word = int'(request.offset[10:2]);
      answer = reg_answer(request.offset, request.write, memory[word], pop_value(IDX, pop_count_o));
      exec_count_o <= exec_count_o + 1;
      if (answer.status == ST_OK && request.offset == REG_POP) pop_count_o <= pop_count_o + 1;
      else if (answer.status == ST_OK && request.write) memory[word] <= request.wdata;
      reg_rsp_valid_o <= 1'b1;
      reg_rsp_o       <= answer;
      busy = 1'b0;
    end else if (reg_req_valid_i) begin
      busy = 1'b1;
    end
  end

  // Node resets happen only while idle
  always @(negedge rst_n_i) begin
    if (busy) $error("regs %0d: node reset while a request is open", IDX);
  end

endmodule
