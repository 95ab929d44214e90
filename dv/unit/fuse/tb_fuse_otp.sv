// ============================================================================
// tb_fuse_otp.sv : OTP word model with weak and stuck bits
// ============================================================================

// Blank words read zero and programming ORs data in. Bits set in stuck[addr]
// never program, which the read-back then finds. The contents survive reset.
module tb_fuse_otp
  import sno_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  sno_otp_req_t req,
    output sno_otp_rsp_t rsp
);

  localparam int unsigned WORDS = 1 << OTP_ADDR_W;

  logic        [OTP_DATA_W-1:0] words    [WORDS];
  logic        [OTP_DATA_W-1:0] stuck    [WORDS];
  int unsigned                  programs [WORDS];
  int unsigned                  latency;
  int unsigned                  counter;
  int unsigned                  reads;
  bit                           random_latency;

  task automatic clear();
    foreach (words[i]) begin
      words[i]    = '0;
      stuck[i]    = '0;
      programs[i] = 0;
    end
    reads = 0;
  endtask

  initial begin
    clear();
    latency        = 4;
    random_latency = 1'b0;
    rsp            = '0;
    counter        = 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp     <= '0;
      counter <= 0;
    end else begin
      rsp.ack <= 1'b0;
      if (req.req === 1'b1 && !rsp.ack) begin
        if (counter + 1 < latency) begin
          counter <= counter + 1;
        end else begin
          counter <= 0;
          rsp.ack <= 1'b1;
          if (req.prog) begin
            words[req.addr] = words[req.addr] | (req.wdata & ~stuck[req.addr]);
            programs[req.addr]++;
            rsp.rdata <= '0;
          end else begin
            reads++;
            rsp.rdata <= words[req.addr];
          end
          if (random_latency) latency = 1 + ($urandom % 8);
        end
      end else begin
        counter <= 0;
      end
    end
  end

endmodule
