// ============================================================================
// fault_macro.sv : faulty macro model on one collar's port
// ============================================================================

module fault_macro
  import sno_pkg::*;
  import fault_pkg::*;
#(
    parameter sno_cfg_t    CFG  = SNO_CFG_DEFAULT,
    parameter int unsigned GIDX = 0
) (
    input  logic         clk,
    input  sno_mem_req_t req,
    output sno_mem_rsp_t rsp
);

  localparam int unsigned LATENCY = int'(CFG.collar[GIDX].latency);

  word_t pipe_a  [4];
  word_t pipe_b  [4];
  bit    valid_a [4];
  bit    valid_b [4];

  initial begin
    rsp = '0;
    foreach (valid_a[i]) begin
      valid_a[i] = 1'b0;
      valid_b[i] = 1'b0;
    end
  end

  // Reads see the array before the writes of the same edge
  always @(posedge clk) begin
    macro_model mem;
    mem = memories[GIDX];
    for (int i = 0; i < 3; i++) begin
      pipe_a[i]  = pipe_a[i+1];
      pipe_b[i]  = pipe_b[i+1];
      valid_a[i] = valid_a[i+1];
      valid_b[i] = valid_b[i+1];
    end
    valid_a[3] = 1'b0;
    valid_b[3] = 1'b0;
    if (mem != null) begin
      mem.red = req.red;
      if (req.a.en === 1'b1 && req.a.we !== 1'b1) begin
        pipe_a[LATENCY-1]  = mem.read(int'(req.a.addr), 1'b0);
        valid_a[LATENCY-1] = 1'b1;
        if (read_logging[GIDX]) read_log[GIDX].push_back(pipe_a[LATENCY-1]);
      end
      if (req.b.en === 1'b1 && req.b.we !== 1'b1) begin
        pipe_b[LATENCY-1]  = mem.read(int'(req.b.addr), 1'b1);
        valid_b[LATENCY-1] = 1'b1;
        if (read_logging[GIDX]) read_log[GIDX].push_back(pipe_b[LATENCY-1]);
      end
      if (req.a.en === 1'b1 && req.a.we === 1'b1) mem.write(int'(req.a.addr), req.a.wdata, req.a.bwe);
      if (req.b.en === 1'b1 && req.b.we === 1'b1) mem.write(int'(req.b.addr), req.b.wdata, req.b.bwe);
    end
    rsp.rdata_a <= valid_a[0] ? pipe_a[0] : '0;
    rsp.rdata_b <= valid_b[0] ? pipe_b[0] : '0;
  end

endmodule
