// ============================================================================
// tb_otp.sv : OTP word macro model
// ============================================================================

// ============================================================================
// Word store
// ============================================================================

// The words sit in an object, so that the tests reach them through a handle
package tb_otp_pkg;
  import sno_pkg::*;

  class otp_store;
    logic [OTP_DATA_W-1:0] words[1 << OTP_ADDR_W];
    int unsigned           programs;
    int unsigned           reads;

    function new();
      foreach (words[i]) words[i] = '0;
      programs = 0;
      reads    = 0;
    endfunction
  endclass

  otp_store otp;

endpackage

// ============================================================================
// Macro
// ============================================================================

// A blank word reads all zeros, and programming can only set bits, as in an
// antifuse array. A request is held until its one-cycle acknowledge.
module tb_otp
  import sno_pkg::*;
  import tb_otp_pkg::*;
#(
    parameter int unsigned LATENCY = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  sno_otp_req_t req,
    output sno_otp_rsp_t rsp
);

  int unsigned counter;

  initial begin
    if (otp == null) otp = new();
    rsp     = '0;
    counter = 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp     <= '0;
      counter <= 0;
    end else begin
      rsp.ack <= 1'b0;
      if (req.req === 1'b1 && !rsp.ack) begin
        if (counter + 1 < LATENCY) counter <= counter + 1;
        else begin
          counter <= 0;
          rsp.ack <= 1'b1;
          if (req.prog) begin
            otp.words[req.addr] = otp.words[req.addr] | req.wdata;
            otp.programs++;
          end else otp.reads++;
          rsp.rdata <= otp.words[req.addr];
        end
      end else counter <= 0;
    end
  end

endmodule
