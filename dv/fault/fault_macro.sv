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

  // ==========================================================================
  // Words of the fault list
  // ==========================================================================

  // Every fault of the model acts only on the word of its victim cell and
  // on the word of its aggressor. Any other word is read and written
  // directly, which gives what the model gives while no spare is enabled
  // and no write enable is faulty. The list is taken again whenever the
  // model or its last fault changes, because add_fault makes a new object.
  macro_model  listed_mem;
  mem_fault    listed_last;
  int unsigned listed_count;
  bit          listed_main;
  bit          fault_word [];

  function automatic void list_fault_words(macro_model mem);
    pair_fault pair;
    listed_mem   = mem;
    listed_count = mem.faults.size();
    listed_last  = listed_count == 0 ? null : mem.faults[listed_count-1];
    listed_main  = 1'b1;
    fault_word   = new[mem.geo.depth];
    foreach (mem.faults[i]) begin
      if (mem.faults[i].where.site != SITE_MAIN) listed_main = 1'b0;
      if (mem.faults[i].addr < mem.geo.depth) fault_word[mem.faults[i].addr] = 1'b1;
      if ($cast(pair, mem.faults[i]) && pair.aggressor_addr < mem.geo.depth) begin
        fault_word[pair.aggressor_addr] = 1'b1;
      end
    end
  endfunction

  function automatic bit direct_word(macro_model mem, int unsigned addr);
    return addr < mem.geo.depth && !fault_word[addr];
  endfunction

  function automatic word_t read_port(macro_model mem, bit direct, int unsigned addr, bit port_b);
    word_t data;
    if (!direct || !direct_word(mem, addr)) return mem.read(addr, port_b);
    data              = mem.words[addr] & mem.geo.width_mask;
    mem.sense[port_b] = data;
    return data;
  endfunction

  // The model's write takes the enables of port A unless told otherwise
  function automatic void write_port(macro_model mem, bit direct, int unsigned addr, word_t data,
                                     word_t enables);
    if (!direct || !direct_word(mem, addr)) mem.write(addr, data, enables);
    else mem.words[addr] = ((mem.words[addr] & ~enables) | (data & enables)) & mem.geo.width_mask;
  endfunction

  // ==========================================================================
  // Ports
  // ==========================================================================

  // Reads see the array before the writes of the same edge
  always @(posedge clk) begin
    macro_model mem;
    bit         direct;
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
      if (mem != listed_mem || mem.faults.size() != listed_count ||
          (listed_count != 0 && mem.faults[listed_count-1] != listed_last)) begin
        list_fault_words(mem);
      end
      direct = listed_main && mem.red == '0 && !mem.has_mask_fault();
      if (req.a.en === 1'b1 && req.a.we !== 1'b1) begin
        pipe_a[LATENCY-1]  = read_port(mem, direct, int'(req.a.addr), 1'b0);
        valid_a[LATENCY-1] = 1'b1;
        if (read_logging[GIDX]) read_log[GIDX].push_back(pipe_a[LATENCY-1]);
      end
      if (req.b.en === 1'b1 && req.b.we !== 1'b1) begin
        pipe_b[LATENCY-1]  = read_port(mem, direct, int'(req.b.addr), 1'b1);
        valid_b[LATENCY-1] = 1'b1;
        if (read_logging[GIDX]) read_log[GIDX].push_back(pipe_b[LATENCY-1]);
      end
      if (req.a.en === 1'b1 && req.a.we === 1'b1) begin
        write_port(mem, direct, int'(req.a.addr), req.a.wdata, req.a.bwe);
      end
      if (req.b.en === 1'b1 && req.b.we === 1'b1) begin
        write_port(mem, direct, int'(req.b.addr), req.b.wdata, req.b.bwe);
      end
    end
    rsp.rdata_a <= valid_a[0] ? pipe_a[0] : '0;
    rsp.rdata_b <= valid_b[0] ? pipe_b[0] : '0;
  end

endmodule
