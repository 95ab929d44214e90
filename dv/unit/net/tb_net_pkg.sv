// ============================================================================
// tb_net_pkg.sv : network testbench register model and rules
// ============================================================================

package tb_net_pkg;

  import sno_pkg::*;

  // ==========================================================================
  // Register map of the responder model
  // ==========================================================================

  localparam logic [11:0] REG_POP = CTRL_FIFO_POP;
  localparam logic [11:0] REG_BUSY = 12'h7F0;
  localparam logic [11:0] REG_ILLEGAL = 12'h7F4;
  localparam logic [11:0] REG_DECODE_BASE = 12'h800;
  localparam int unsigned REG_WORDS = 512;
  localparam int unsigned TB_NODES = 3;

  function automatic logic [31:0] pop_value(int unsigned node, int unsigned index);
    return 32'hA500_0000 + (node << 20) + index;
  endfunction

  // Response the model gives, and whether the access changes its state
  function automatic sno_acc_rsp_t reg_answer(logic [11:0] offset, logic write, logic [31:0] stored,
                                              logic [31:0] popped);
    sno_acc_rsp_t rsp;
    rsp.rdata = '0;
    if (offset >= REG_DECODE_BASE) rsp.status = ST_DECODE;
    else if (offset == REG_BUSY) rsp.status = ST_BUSY;
    else if (offset == REG_ILLEGAL) rsp.status = ST_ILLEGAL;
    else if (offset == REG_POP && write) rsp.status = ST_ILLEGAL;
    else if (offset == REG_POP) begin
      rsp.status = ST_OK;
      rsp.rdata  = popped;
    end else begin
      rsp.status = ST_OK;
      rsp.rdata  = write ? '0 : stored;
    end
    return rsp;
  endfunction

  // ==========================================================================
  // Ring rules
  // ==========================================================================

  // First place that takes a packet whose header entered node `from`:
  // a node index, or `nodes` for the master
  function automatic int unsigned claimer(logic [FLIT_W-1:0] header, int unsigned from,
                                          int unsigned nodes);
    sno_pkt_hdr_t fields;
    fields = sno_pkt_hdr_t'(header);
    for (int unsigned node = from; node < nodes; node++) begin
      if (int'(fields.node) == int'(node)) return node;
      if (int'(fields.node) >= int'(nodes) && fields.ptype != PKT_RESP) return node;
    end
    return nodes;
  endfunction

  function automatic logic [15:0] packet_crc(logic [15:0] flits[$]);
    logic [15:0] crc;
    crc = CRC_INIT;
    foreach (flits[i]) crc = crc16_flit(crc, flits[i]);
    return crc;
  endfunction

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  class net_scoreboard;
    logic        [31:0] shadow  [TB_NODES] [REG_WORDS];
    bit                 known   [TB_NODES] [REG_WORDS];
    logic        [31:0] previous[TB_NODES] [REG_WORDS];
    int unsigned        pops    [TB_NODES];
    int unsigned        errors;

    function new();
      for (int node = 0; node < int'(TB_NODES); node++) begin
        pops[node] = 0;
        for (int word = 0; word < int'(REG_WORDS); word++) begin
          shadow[node][word]   = '0;
          previous[node][word] = '0;
          known[node][word]    = 1'b1;
        end
      end
      errors = 0;
    endfunction

    function automatic int unsigned word_of(logic [11:0] offset);
      return int'(offset[10:2]);
    endfunction

    // Checks one finished access. popped_now is the number of pops the
    // responder has executed for the node after the access.
    function automatic void check(string label, int unsigned node, logic [11:0] offset, logic write,
                                  logic [31:0] wdata, sno_acc_rsp_t seen, int unsigned popped_now);
      sno_acc_rsp_t expect_rsp;
      int unsigned  word;
      word = word_of(offset);

      // LINK and NOT_READY leave open whether the request was executed
      if (seen.status == ST_LINK || seen.status == ST_NOT_READY) begin
        if (seen.rdata != '0) fail(label, $sformatf("LINK with data %h", seen.rdata));
        if (offset == REG_POP && !write) begin
          if (popped_now > pops[node] + 1) fail(label, "pop executed twice in one access");
          pops[node] = popped_now;
        end else if (write && offset < REG_DECODE_BASE && offset != REG_BUSY
                     && offset != REG_ILLEGAL && offset != REG_POP) begin
          previous[node][word] = shadow[node][word];
          shadow[node][word]   = wdata;
          known[node][word]    = 1'b0;
        end
        return;
      end

      expect_rsp = reg_answer(offset, write, shadow[node][word], pop_value(node, pops[node]));
      if (offset == REG_POP && !write) begin
        if (popped_now != pops[node] + 1) begin
          fail(label, $sformatf("pop executed %0d times", popped_now - pops[node]));
        end
        pops[node] = popped_now;
      end

      if (seen.status != expect_rsp.status) begin
        fail(label, $sformatf(
             "node %0d offset %h status %s, expected %s",
             node,
             offset,
             seen.status.name(),
             expect_rsp.status.name()
             ));
      end else if (!write && expect_rsp.status == ST_OK && offset != REG_POP
                   && !known[node][word]) begin
        // A write that ended LINK may or may not have been executed
        if (seen.rdata != shadow[node][word] && seen.rdata != previous[node][word]) begin
          fail(label, $sformatf(
               "node %0d offset %h read %h, expected %h or %h",
               node,
               offset,
               seen.rdata,
               shadow[node][word],
               previous[node][word]
               ));
        end
        shadow[node][word] = seen.rdata;
        known[node][word]  = 1'b1;
      end else if (seen.rdata != expect_rsp.rdata) begin
        fail(label, $sformatf(
             "node %0d offset %h read %h, expected %h", node, offset, seen.rdata, expect_rsp.rdata
             ));
      end

      if (write && expect_rsp.status == ST_OK) begin
        shadow[node][word] = wdata;
        known[node][word]  = 1'b1;
      end
    endfunction

    function automatic void fail(string label, string message);
      errors++;
      $error("%s: %s", label, message);
      if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failure");
    endfunction
  endclass

  // ==========================================================================
  // Random access
  // ==========================================================================

  class net_access;
    rand bit [ 1:0] node;
    rand bit [ 2:0] kind;
    rand bit [31:0] wdata;
    bit      [11:0] offset;
    bit             write;

    constraint c_node {node < TB_NODES;}

    function void post_randomize();
      write = 1'b0;
      case (kind)
        3'd0, 3'd1: offset = {3'b000, 7'($urandom_range(0, 15)), 2'b00};
        3'd2, 3'd3: begin
          offset = {3'b000, 7'($urandom_range(0, 15)), 2'b00};
          write  = 1'b1;
        end
        3'd4, 3'd5: offset = REG_POP;
        3'd6: offset = REG_DECODE_BASE + 12'($urandom_range(0, 255) * 4);
        default: begin
          offset = $urandom_range(0, 1) ? REG_BUSY : REG_ILLEGAL;
          write  = 1'($urandom_range(0, 1));
        end
      endcase
    endfunction
  endclass

endpackage
