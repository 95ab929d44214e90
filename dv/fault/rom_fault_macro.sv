// ============================================================================
// rom_fault_macro.sv : ROM or RAM macro model with one fault
// ============================================================================

module rom_fault_macro
  import sno_pkg::*;
  import rom_fault_pkg::*;
#(
    parameter sno_cfg_t    CFG  = SNO_CFG_DEFAULT,
    parameter int unsigned GIDX = 0
) (
    input  logic         clk,
    input  logic         rst_n,
    input  sno_mem_req_t req,
    output sno_mem_rsp_t rsp
);

  localparam int unsigned LATENCY = int'(CFG.collar[GIDX].latency);
  localparam bit IS_ROM = CFG.collar[GIDX].port_type == PORT_ROM;

  word_t  pipe_a  [4];
  word_t  pipe_b  [4];
  bit     valid_a [4];
  bit     valid_b [4];
  longint cycle;

  initial begin
    rsp   = '0;
    cycle = 0;
    foreach (valid_a[i]) begin
      valid_a[i] = 1'b0;
      valid_b[i] = 1'b0;
    end
  end

  // Reads see the array before the writes of the same edge
  always @(posedge clk) begin
    rom_memory mem;
    mem = memories[GIDX];
    cycle++;
    for (int i = 0; i < 3; i++) begin
      pipe_a[i]  = pipe_a[i+1];
      pipe_b[i]  = pipe_b[i+1];
      valid_a[i] = valid_a[i+1];
      valid_b[i] = valid_b[i+1];
    end
    valid_a[3] = 1'b0;
    valid_b[3] = 1'b0;
    if (mem != null) begin
      if (req.a.en === 1'b1 && req.a.we !== 1'b1) begin
        pipe_a[LATENCY-1]  = mem.read(int'(req.a.addr));
        valid_a[LATENCY-1] = 1'b1;
        mem.note_read(int'(req.a.addr), cycle);
      end
      if (req.b.en === 1'b1 && req.b.we !== 1'b1) begin
        pipe_b[LATENCY-1]  = mem.words[int'(req.b.addr)%mem.geo.depth] & mem.geo.width_mask;
        valid_b[LATENCY-1] = 1'b1;
        mem.order_error($sformatf("read of address %0d on port b", req.b.addr));
      end
      if (req.a.en === 1'b1 && req.a.we === 1'b1) begin
        mem.note_write(int'(req.a.addr));
        if (!IS_ROM) mem.write(int'(req.a.addr), req.a.wdata, req.a.bwe);
      end
      if (req.b.en === 1'b1 && req.b.we === 1'b1) begin
        mem.note_write(int'(req.b.addr));
        if (!IS_ROM) mem.write(int'(req.b.addr), req.b.wdata, req.b.bwe);
      end
    end
    rsp.rdata_a <= valid_a[0] ? pipe_a[0] : '0;
    rsp.rdata_b <= valid_b[0] ? pipe_b[0] : '0;
  end

  // A ROM collar holds every pin but the reads of port a at zero
  always @(posedge clk) begin
    if (IS_ROM && rst_n === 1'b1 &&
        (req.a.we !== 1'b0 || req.a.wdata !== '0 || req.a.bwe !== '0 || req.b !== '0 ||
         req.red !== '0)) begin
      tb_fail($sformatf("ROM collar %0d drives a write, port b or a redundancy pin", GIDX));
    end
  end

endmodule
