// ============================================================================
// tb_net_ring.sv : ring harness, fault injection and tests
// ============================================================================

module tb_net_ring #(
    parameter int unsigned STAGES   = 1,
    parameter int unsigned ACCESSES = 400
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o
);

  import sno_pkg::*;
  import tb_net_pkg::*;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  localparam int unsigned NODES = TB_NODES;
  localparam int unsigned HOPS = NODES + 1;
  localparam int unsigned WINDOW = 8;
  localparam int unsigned SETTLE = 2 * HOPS * (STAGES + 1) + 16;
  localparam int unsigned ACCESS_LIMIT = 4 * (RING_TIMEOUT + 200);

  function automatic sno_cfg_t ring_cfg();
    sno_cfg_t cfg;
    cfg             = SNO_CFG_DEFAULT;
    cfg.num_ctrl    = 4'(NODES);
    cfg.ring_stages = 2'(STAGES);
    return cfg;
  endfunction

  localparam sno_cfg_t CFG = ring_cfg();

  string name;
  initial name = $sformatf("net stages %0d", STAGES);

  // ==========================================================================
  // Ring
  // ==========================================================================

  logic                       rst_n;
  logic         [  NODES-1:0] node_rst_n;
  logic                       req_valid;
  sno_net_req_t               req;
  logic                       req_ready;
  logic                       rsp_valid;
  sno_acc_rsp_t               rsp;
  logic         [COUNT_W-1:0] retry_count;
  logic         [COUNT_W-1:0] link_count;
  logic         [COUNT_W-1:0] drop_count;
  logic                       link_error;

  sno_flit_t                  link_in     [ HOPS];
  sno_flit_t                  hop_raw     [ HOPS];
  sno_flit_t                  hop         [ HOPS];

  logic         [COUNT_W-1:0] node_drop   [NODES];
  logic         [COUNT_W-1:0] node_stale  [NODES];
  logic         [COUNT_W-1:0] node_replay [NODES];
  int unsigned                exec_count  [NODES];
  int unsigned                pop_count   [NODES];

  sno_net_master #(
      .CFG(CFG)
  ) u_master (
      .clk_i        (clk_i),
      .rst_n_i      (rst_n),
      .req_valid_i  (req_valid),
      .req_i        (req),
      .req_ready_o  (req_ready),
      .rsp_valid_o  (rsp_valid),
      .rsp_o        (rsp),
      .ring_o       (link_in[0]),
      .ring_i       (hop[NODES]),
      .retry_count_o(retry_count),
      .link_count_o (link_count),
      .drop_count_o (drop_count),
      .link_error_o (link_error)
  );

  for (genvar h = 0; h < HOPS; h++) begin : g_link
    sno_net_link #(
        .STAGES(STAGES)
    ) u_link (
        .clk_i  (clk_i),
        .rst_n_i(rst_n),
        .in_i   (link_in[h]),
        .out_o  (hop_raw[h])
    );
  end

  for (genvar n = 0; n < NODES; n++) begin : g_node
    logic         reg_req_valid;
    sno_reg_req_t reg_req;
    logic         reg_rsp_valid;
    sno_acc_rsp_t reg_rsp;
    logic         rst_node_n;

    assign rst_node_n = rst_n && node_rst_n[n];

    sno_net_node #(
        .CFG(CFG),
        .IDX(n)
    ) u_node (
        .clk_i          (clk_i),
        .rst_n_i        (rst_node_n),
        .ring_i         (hop[n]),
        .ring_o         (link_in[n+1]),
        .reg_req_valid_o(reg_req_valid),
        .reg_req_o      (reg_req),
        .reg_rsp_valid_i(reg_rsp_valid),
        .reg_rsp_i      (reg_rsp),
        .drop_count_o   (node_drop[n]),
        .stale_count_o  (node_stale[n]),
        .replay_count_o (node_replay[n])
    );

    tb_net_regs #(
        .IDX(n)
    ) u_regs (
        .clk_i          (clk_i),
        .rst_n_i        (rst_node_n),
        .reg_req_valid_i(reg_req_valid),
        .reg_req_i      (reg_req),
        .reg_rsp_valid_o(reg_rsp_valid),
        .reg_rsp_o      (reg_rsp),
        .exec_count_o   (exec_count[n]),
        .pop_count_o    (pop_count[n])
    );
  end

  // ==========================================================================
  // Fault injection
  // ==========================================================================

  // Each armed shot XORs masks onto the flits of the next packet of the given
  // type on the hop, from its header cycle on for WINDOW cycles.
  sno_flit_t         inject_mask  [  HOPS] [WINDOW];
  logic        [2:0] inject_type  [  HOPS];
  int unsigned       inject_armed [  HOPS];
  int unsigned       inject_fired [  HOPS];
  int unsigned       inject_offset[  HOPS];
  sno_flit_t         pending      [WINDOW];
  int unsigned       stale_armed  [ NODES];
  int unsigned       stale_fired  [ NODES];
  int unsigned       stale_left   [ NODES];
  localparam int unsigned STALE_RUN = 6;
  localparam sno_flit_t STALE_FLIT = '{valid: 1'b1, sop: 1'b0, eop: 1'b0, data: 16'h4C5A};
  sno_flit_t stale_flit;
  assign stale_flit = STALE_FLIT;

  for (genvar h = 0; h < HOPS; h++) begin : g_inject
    logic      trigger;
    logic      active;
    sno_flit_t mask;
    sno_flit_t injected;

    assign trigger = inject_armed[h] != inject_fired[h] && hop_raw[h].valid && hop_raw[h].sop
        && (inject_type[h] == '0 || hop_raw[h].data[15:13] == inject_type[h]);
    assign active = trigger || inject_offset[h] != 0;
    assign mask = trigger ? inject_mask[h][0] : inject_mask[h][inject_offset[h]];
    assign injected = active ? sno_flit_t'(hop_raw[h] ^ mask) : hop_raw[h];

    // Stale flits: a run of flits with no sop from the header cycle of the
    // node's own response on
    if (h < NODES) begin : g_stale
      logic stale_trigger;
      assign stale_trigger = stale_armed[h] != stale_fired[h] && link_in[h+1].valid
          && link_in[h+1].sop && link_in[h+1].data[15:13] == PKT_RESP;
      assign hop[h] = (stale_trigger || stale_left[h] != 0) ? stale_flit : injected;

      always @(posedge clk_i) begin
        if (stale_trigger) begin
          stale_fired[h] <= stale_fired[h] + 1;
          stale_left[h]  <= STALE_RUN - 1;
        end else if (stale_left[h] != 0) begin
          stale_left[h] <= stale_left[h] - 1;
        end
      end
    end else begin : g_master
      assign hop[h] = injected;
    end

    always @(posedge clk_i) begin
      if (trigger) begin
        inject_fired[h]  <= inject_fired[h] + 1;
        inject_offset[h] <= 1;
      end else if (inject_offset[h] != 0) begin
        inject_offset[h] <= (inject_offset[h] == WINDOW - 1) ? 0 : inject_offset[h] + 1;
      end
    end
  end

  initial begin
    for (int h = 0; h < int'(HOPS); h++) begin
      inject_armed[h]  = 0;
      inject_fired[h]  = 0;
      inject_offset[h] = 0;
      inject_type[h]   = '0;
      for (int i = 0; i < int'(WINDOW); i++) inject_mask[h][i] = '0;
    end
    for (int i = 0; i < int'(WINDOW); i++) pending[i] = '0;
    for (int n = 0; n < int'(NODES); n++) begin
      stale_armed[n] = 0;
      stale_fired[n] = 0;
      stale_left[n]  = 0;
    end
  end

  function automatic void clear_pending();
    for (int i = 0; i < int'(WINDOW); i++) pending[i] = '0;
  endfunction

  // A lost packet: valid cleared on every flit
  function automatic void lose_pending(int unsigned length);
    clear_pending();
    for (int i = 0; i < int'(length); i++) pending[i].valid = 1'b1;
  endfunction

  task automatic arm(int unsigned hop_index, logic [2:0] ptype, int unsigned shots);
    wait (inject_armed[hop_index] == inject_fired[hop_index] && inject_offset[hop_index] == 0);
    for (int i = 0; i < int'(WINDOW); i++) inject_mask[hop_index][i] = pending[i];
    inject_type[hop_index]  = ptype;
    inject_armed[hop_index] = inject_armed[hop_index] + shots;
  endtask

  function automatic bit injector_idle();
    for (int h = 0; h < int'(HOPS); h++) begin
      if (inject_armed[h] != inject_fired[h] || inject_offset[h] != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  net_scoreboard board;
  int unsigned   access_cycles;
  initial board = new();

  // A bad-CRC response for the awaited access is resent at once, every other
  // fault waits for the timeout
  task automatic check_resend_time(string label, bit immediate);
    if (immediate && access_cycles >= RING_TIMEOUT) begin
      fail($sformatf(
           "%s: resend took %0d cycles, expected an immediate resend", label, access_cycles));
    end else if (!immediate && access_cycles < RING_TIMEOUT) begin
      fail($sformatf("%s: access took %0d cycles, expected a timeout", label, access_cycles));
    end
  endtask

  // ==========================================================================
  // Monitors
  // ==========================================================================

  // Every request packet the master sends must carry the expected number
  logic        [SEQ_W-1:0] expect_seq      [NODES];
  int unsigned             request_packets;
  int unsigned             link_pulses;
  int unsigned             errors;
  bit                      first_send;
  bit                      monitor_on = 1'b0;

  // Checking starts once the first reset has been released. Before it, rst_n
  // is high on purpose and the master may start from any state, and whether
  // the clock's first fall at time zero is seen depends on process order.
  always @(negedge clk_i) begin
    if (monitor_on && rst_n && link_in[0].valid && link_in[0].sop) begin
      sno_pkt_hdr_t header;
      header = sno_pkt_hdr_t'(link_in[0].data);
      request_packets++;
      if (int'(header.node) >= int'(NODES)) begin
        fail($sformatf("request to node %0d", header.node));
      end else if (header.seq != expect_seq[header.node]) begin
        fail($sformatf(
             "node %0d request seq %0d, expected %0d",
             header.node,
             header.seq,
             expect_seq[header.node]
             ));
      end
      if (header.reserved[HDR_RETRY_BIT] == first_send) begin
        fail($sformatf(
             "node %0d retry bit %0d on the %s send",
             header.node,
             header.reserved[HDR_RETRY_BIT],
             first_send ? "first" : "next"
             ));
      end
      first_send = 1'b0;
    end
    if (rst_n && link_error) link_pulses++;
  end

  function automatic void fail(string message);
    errors++;
    $error("%s: %s", name, message);
    if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failure");
  endfunction

  always @(negedge clk_i) errors_o <= errors + board.errors;

  // ==========================================================================
  // Access driver
  // ==========================================================================

  task automatic access (int unsigned node, logic [11:0] offset, logic write, logic [31:0] wdata,
                         output sno_acc_rsp_t result, input bit now = 1'b0);
    int unsigned cycles;
    if (!now) @(negedge clk_i);
    req_valid  = 1'b1;
    first_send = 1'b1;
    req.node   = CTRL_W'(node);
    req.offset = offset;
    req.write  = write;
    req.wdata  = wdata;
    while (!req_ready) @(negedge clk_i);
    @(negedge clk_i);
    req_valid = 1'b0;
    req       = '0;
    cycles    = 0;
    while (!rsp_valid) begin
      @(negedge clk_i);
      cycles++;
      if (cycles > ACCESS_LIMIT) $fatal(1, "%s: no response from node %0d", name, node);
    end
    result           = rsp;
    access_cycles    = cycles;
    expect_seq[node] = expect_seq[node] + SEQ_W'(1);
  endtask

  // Access checked against the scoreboard once the ring has settled
  task automatic checked(string label, int unsigned node, logic [11:0] offset, logic write,
                         logic [31:0] wdata, output sno_acc_rsp_t result);
    access (node, offset, write, wdata, result);
    settle();
    board.check($sformatf("%s %s", name, label), node, offset, write, wdata, result,
                pop_count[node]);
  endtask

  task automatic settle();
    repeat (SETTLE) @(negedge clk_i);
  endtask

  // ==========================================================================
  // Counter checks
  // ==========================================================================

  int unsigned base_retry;
  int unsigned base_link;
  int unsigned base_drop;
  int unsigned base_pulses;
  int unsigned base_requests;
  int unsigned base_node_drop  [NODES];
  int unsigned base_node_stale [NODES];
  int unsigned base_node_replay[NODES];
  int unsigned base_exec       [NODES];

  int unsigned want_retry;
  int unsigned want_link;
  int unsigned want_drop       [ HOPS];
  int unsigned want_replay     [NODES];
  int unsigned want_stale      [NODES];
  int unsigned want_exec       [NODES];

  task automatic snapshot();
    base_retry    = retry_count;
    base_link     = link_count;
    base_drop     = drop_count;
    base_pulses   = link_pulses;
    base_requests = request_packets;
    want_retry    = 0;
    want_link     = 0;
    for (int n = 0; n < int'(NODES); n++) begin
      base_node_drop[n]   = node_drop[n];
      base_node_stale[n]  = node_stale[n];
      base_node_replay[n] = node_replay[n];
      base_exec[n]        = exec_count[n];
      want_replay[n]      = 0;
      want_stale[n]       = 0;
      want_exec[n]        = 0;
    end
    for (int h = 0; h < int'(HOPS); h++) want_drop[h] = 0;
  endtask

  task automatic check_counters(string label);
    if (retry_count - base_retry != want_retry) begin
      fail($sformatf("%s: retries %0d, expected %0d", label, retry_count - base_retry, want_retry));
    end
    if (link_count - base_link != want_link || link_pulses - base_pulses != want_link) begin
      fail($sformatf(
           "%s: link count %0d and %0d pulses, expected %0d",
           label,
           link_count - base_link,
           link_pulses - base_pulses,
           want_link
           ));
    end
    if (drop_count - base_drop != want_drop[NODES]) begin
      fail($sformatf(
           "%s: master drops %0d, expected %0d", label, drop_count - base_drop, want_drop[NODES]));
    end
    for (int n = 0; n < int'(NODES); n++) begin
      if (node_drop[n] - base_node_drop[n] != want_drop[n]) begin
        fail($sformatf(
             "%s: node %0d drops %0d, expected %0d",
             label,
             n,
             node_drop[n] - base_node_drop[n],
             want_drop[n]
             ));
      end
      if (node_stale[n] - base_node_stale[n] != want_stale[n]) begin
        fail($sformatf(
             "%s: node %0d stale flits %0d, expected %0d",
             label,
             n,
             node_stale[n] - base_node_stale[n],
             want_stale[n]
             ));
      end
      if (node_replay[n] - base_node_replay[n] != want_replay[n]) begin
        fail($sformatf(
             "%s: node %0d replays %0d, expected %0d",
             label,
             n,
             node_replay[n] - base_node_replay[n],
             want_replay[n]
             ));
      end
      if (exec_count[n] - base_exec[n] != want_exec[n]) begin
        fail($sformatf(
             "%s: node %0d executed %0d, expected %0d",
             label,
             n,
             exec_count[n] - base_exec[n],
             want_exec[n]
             ));
      end
    end
  endtask

  // ==========================================================================
  // Packet builder
  // ==========================================================================

  // The flits a correct master sends, built from the packet format
  function automatic void request_flits(int unsigned node, logic [11:0] offset, logic write,
                                        logic [31:0] wdata, ref logic [15:0] flits[$]);
    sno_pkt_hdr_t header;
    header.ptype    = write ? PKT_WRITE : PKT_READ;
    header.node     = CTRL_W'(node);
    header.seq      = expect_seq[node];
    header.len      = write ? LEN_WRITE : LEN_READ;
    header.reserved = '0;
    flits           = {};
    flits.push_back(header);
    flits.push_back({4'h0, offset});
    if (write) begin
      flits.push_back(wdata[15:0]);
      flits.push_back(wdata[31:16]);
    end
    flits.push_back(packet_crc(flits));
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================

  int unsigned errors_before;

  task automatic begin_test();
    errors_before = errors + board.errors;
  endtask

  task automatic end_test(string test);
    if (errors + board.errors == errors_before) $display("PASS %s %s", name, test);
    else $display("FAIL %s %s", name, test);
  endtask

  // Clean reads and writes to every node, every status
  task automatic test_clean();
    sno_acc_rsp_t result;
    logic [31:0] value;
    begin_test();
    snapshot();
    for (int n = 0; n < int'(NODES); n++) begin
      for (int word = 0; word < 4; word++) begin
        value = $urandom();
        checked("clean write", n, 12'(word * 4), 1'b1, value, result);
        checked("clean read", n, 12'(word * 4), 1'b0, '0, result);
      end
      checked("clean pop", n, REG_POP, 1'b0, '0, result);
      checked("clean pop", n, REG_POP, 1'b0, '0, result);
      checked("clean pop write", n, REG_POP, 1'b1, 32'h1, result);
      checked("clean decode", n, REG_DECODE_BASE + 12'h10, 1'b0, '0, result);
      checked("clean busy", n, REG_BUSY, 1'b1, 32'h5, result);
      checked("clean illegal", n, REG_ILLEGAL, 1'b0, '0, result);
      want_exec[n] = 14;
    end
    check_counters("clean");
    end_test("clean reads and writes");
  endtask

  // One corrupted request or response, then the resend completes the access
  typedef enum int {
    FAULT_DATA,
    FAULT_VALID_DROP,
    FAULT_VALID_INSERT,
    FAULT_SOP_CLEAR,
    FAULT_SOP_SET,
    FAULT_EOP_CLEAR,
    FAULT_EOP_SET
  } fault_e;

  // Drops caused at the place that sees the damaged framing first, for a
  // packet of `length` flits
  function automatic int unsigned framing_drops(fault_e fault, int unsigned index,
                                                int unsigned length);
    case (fault)
      FAULT_VALID_DROP:   return index == 0 ? length - 1 : length - index;
      FAULT_VALID_INSERT: return 1;
      FAULT_SOP_CLEAR:    return length;
      FAULT_EOP_CLEAR:    return 1;
      FAULT_EOP_SET:      return index == 0 ? length : length - index;
      default:            return 1;
    endcase
  endfunction

  task automatic one_fault(string label, int unsigned node, logic [11:0] offset, logic write,
                           bit on_response, fault_e fault, int unsigned index,
                           logic [15:0] data_mask);
    sno_acc_rsp_t result;
    logic [15:0] flits[$];
    int unsigned length;
    int unsigned place;
    logic [31:0] wdata;

    wdata = $urandom();
    request_flits(node, offset, write, wdata, flits);
    length = on_response ? LEN_RESP + 2 : flits.size();

    clear_pending();
    case (fault)
      FAULT_DATA:         pending[index].data = data_mask;
      FAULT_VALID_DROP:   pending[index].valid = 1'b1;
      FAULT_VALID_INSERT: pending[length].valid = 1'b1;
      FAULT_SOP_CLEAR:    pending[0].sop = 1'b1;
      FAULT_SOP_SET:      pending[index].sop = 1'b1;
      FAULT_EOP_CLEAR:    pending[length-1].eop = 1'b1;
      FAULT_EOP_SET:      pending[index].eop = 1'b1;
      default:            ;
    endcase

    snapshot();
    want_exec[node] = 1;
    if (fault != FAULT_VALID_INSERT) want_retry = 1;
    if (on_response) begin
      arm(NODES, PKT_RESP, 1);
      want_drop[NODES] = framing_drops(fault, index, length);
      if (fault == FAULT_SOP_SET) want_drop[NODES] = 2;
      if (fault != FAULT_VALID_INSERT) want_replay[node] = 1;
    end else begin
      arm(node, write ? PKT_WRITE : PKT_READ, 1);
      if (fault == FAULT_DATA && index == 0) begin
        place = claimer(flits[0] ^ data_mask, node, NODES);
        want_drop[place] = 1;
      end else if (fault == FAULT_SOP_SET) begin
        want_drop[node] = 1;
        place = claimer(flits[index], node, NODES);
        want_drop[place] += 1;
      end else begin
        want_drop[node] = framing_drops(fault, index, length);
      end
    end

    checked(label, node, offset, write, wdata, result);
    if (result.status == ST_LINK) fail($sformatf("%s: ended LINK", label));
    if (want_retry != 0) check_resend_time(label, on_response && fault == FAULT_DATA && index != 0);
    if (!injector_idle()) fail($sformatf("%s: fault was never injected", label));
    check_counters(label);
  endtask

  // Header fields, payload and CRC flits, and every framing bit
  task automatic test_faults(bit on_response);
    string              side;
    int unsigned        node;
    logic        [15:0] header_masks[$];
    int unsigned        length;
    begin_test();
    side = on_response ? "response" : "request";
    // type, node, seq, len and reserved fields
    header_masks = '{
        16'h2000,
        16'h4000,
        16'h8000,
        16'hE000,
        16'h0400,
        16'h0800,
        16'h1000,
        16'h1C00,
        16'h0040,
        16'h0200,
        16'h03C0,
        16'h0008,
        16'h0020,
        16'h0038,
        16'h0001,
        16'h0004
    };
    node = 0;
    for (int pass = 0; pass < 2; pass++) begin
      logic        write;
      logic [11:0] offset;
      write  = pass == 1;
      offset = write ? 12'h010 : REG_POP;
      length = on_response ? LEN_RESP + 2 : (write ? LEN_WRITE + 2 : LEN_READ + 2);
      foreach (header_masks[i]) begin
        one_fault($sformatf("%s header mask %h", side, header_masks[i]), node, offset, write,
                  on_response, FAULT_DATA, 0, header_masks[i]);
        node = (node + 1) % NODES;
      end
      for (int flit = 1; flit < int'(length); flit++) begin
        one_fault($sformatf("%s flit %0d data", side, flit), node, offset, write, on_response,
                  FAULT_DATA, flit, 16'h8001 << (flit - 1));
        node = (node + 1) % NODES;
      end
      for (int flit = 0; flit < int'(length); flit++) begin
        one_fault($sformatf("%s flit %0d valid dropped", side, flit), node, offset, write,
                  on_response, FAULT_VALID_DROP, flit, '0);
        node = (node + 1) % NODES;
        if (flit > 0) begin
          one_fault($sformatf("%s flit %0d sop set", side, flit), node, offset, write, on_response,
                    FAULT_SOP_SET, flit, '0);
          node = (node + 1) % NODES;
        end
        if (flit < int'(length) - 1) begin
          one_fault($sformatf("%s flit %0d eop set", side, flit), node, offset, write, on_response,
                    FAULT_EOP_SET, flit, '0);
          node = (node + 1) % NODES;
        end
      end
      one_fault($sformatf("%s valid inserted", side), node, offset, write, on_response,
                FAULT_VALID_INSERT, 0, '0);
      one_fault($sformatf("%s sop cleared", side), node, offset, write, on_response,
                FAULT_SOP_CLEAR, 0, '0);
      one_fault($sformatf("%s eop cleared", side), node, offset, write, on_response,
                FAULT_EOP_CLEAR, 0, '0);
    end
    end_test($sformatf("%s field and framing faults", side));
  endtask

  // Bursts of 1 to 16 bits within one packet's data
  task automatic test_bursts(bit on_response, int unsigned count);
    string side;
    side = on_response ? "response" : "request";
    begin_test();
    for (int shot = 0; shot < int'(count); shot++) begin
      sno_acc_rsp_t        result;
      logic         [15:0] flits  [$];
      int unsigned         node;
      int unsigned         length;
      int unsigned         span;
      int unsigned         first;
      logic                write;
      logic         [11:0] offset;
      logic         [31:0] wdata;

      node   = $urandom_range(0, NODES - 1);
      write  = 1'($urandom_range(0, 1));
      offset = write ? 12'h020 : REG_POP;
      wdata  = $urandom();
      request_flits(node, offset, write, wdata, flits);
      length = on_response ? LEN_RESP + 2 : flits.size();
      span   = $urandom_range(1, 16);
      first  = $urandom_range(0, length * FLIT_W - span);

      // Bits are counted in transmission order, most significant bit of
      // each flit first. The first and last bit of the burst always flip.
      clear_pending();
      for (int b = 0; b < int'(span); b++) begin
        if (b == 0 || b == int'(span) - 1 || $urandom_range(0, 1) == 1) begin
          pending[(first+b)/FLIT_W].data[FLIT_W-1-((first+b)%FLIT_W)] = 1'b1;
        end
      end

      snapshot();
      want_exec[node] = 1;
      want_retry      = 1;
      if (on_response) begin
        arm(NODES, PKT_RESP, 1);
        want_drop[NODES]  = 1;
        want_replay[node] = 1;
      end else begin
        arm(node, write ? PKT_WRITE : PKT_READ, 1);
        want_drop[claimer(flits[0]^pending[0].data, node, NODES)] = 1;
      end
      checked($sformatf("%s burst %0d bits at %0d", side, span, first), node, offset, write, wdata,
              result);
      check_resend_time($sformatf("%s burst %0d bits at %0d", side, span, first),
                        on_response && pending[0].data == '0);
      check_counters($sformatf("%s burst %0d bits at %0d", side, span, first));
    end
    end_test($sformatf("%s bursts of 1 to 16 bits", side));
  endtask

  // Every attempt corrupted: LINK, then the next access uses the next number
  task automatic test_link(bit on_response);
    sno_acc_rsp_t result;
    string        side;
    int unsigned  node;
    side = on_response ? "response" : "request";
    begin_test();
    for (node = 0; node < NODES; node++) begin
      clear_pending();
      pending[on_response?LEN_RESP+1 : LEN_READ+1].data = 16'h0100;
      snapshot();
      want_retry = RING_RETRY_LIMIT;
      want_link  = 1;
      if (on_response) begin
        arm(NODES, PKT_RESP, RING_RETRY_LIMIT + 1);
        want_drop[NODES]  = RING_RETRY_LIMIT + 1;
        want_exec[node]   = 1;
        want_replay[node] = RING_RETRY_LIMIT;
      end else begin
        arm(node, PKT_READ, RING_RETRY_LIMIT + 1);
        want_drop[node] = RING_RETRY_LIMIT + 1;
      end
      checked($sformatf("%s link node %0d", side, node), node, REG_POP, 1'b0, '0, result);
      if (result.status != ST_LINK)
        fail($sformatf("%s link: status %s", side, result.status.name()));
      check_counters($sformatf("%s link node %0d", side, node));

      snapshot();
      want_exec[node] = 1;
      checked($sformatf("%s after link node %0d", side, node), node, REG_POP, 1'b0, '0, result);
      if (result.status != ST_OK)
        fail($sformatf("%s after link: status %s", side, result.status.name()));
      check_counters($sformatf("%s after link node %0d", side, node));
    end
    end_test($sformatf("%s retries exhausted", side));
  endtask

  // Two lost sends in a row, then the second resend completes the access
  task automatic test_two_resends();
    sno_acc_rsp_t result;
    logic [31:0]  wdata;
    bit           write;
    string        label;
    begin_test();
    for (int node = 0; node < int'(NODES); node++) begin
      for (int kind = 0; kind < 2; kind++) begin
        write = kind == 1;
        wdata = $urandom();
        label = $sformatf("two resends %s node %0d", write ? "write" : "read", node);
        clear_pending();
        pending[(write ? LEN_WRITE : LEN_READ) + 1].data = 16'h0100;
        snapshot();
        want_retry      = 2;
        want_drop[node] = 2;
        want_exec[node] = 1;
        arm(node, write ? PKT_WRITE : PKT_READ, 2);
        checked(label, node, 12'h0, write, wdata, result);
        if (result.status != ST_OK) fail($sformatf("%s: status %s", label, result.status.name()));
        if (!injector_idle()) fail($sformatf("%s: faults were never injected", label));
        check_counters(label);
      end
    end
    end_test("two resends then success");
  endtask

  // Reset of one node while idle, timed so the master's next number equals
  // the reset value of the node's cached number
  task automatic test_node_reset();
    sno_acc_rsp_t result;
    begin_test();
    for (int node = 0; node < int'(NODES); node++) begin
      while (expect_seq[node] != '0) begin
        checked("fill", node, 12'h030, 1'b1, $urandom(), result);
      end
      @(negedge clk_i);
      node_rst_n[node] = 1'b0;
      repeat (3) @(negedge clk_i);
      node_rst_n[node] = 1'b1;
      snapshot();
      want_exec[node] = 1;
      checked($sformatf("pop after reset of node %0d", node), node, REG_POP, 1'b0, '0, result);
      if (node_replay[node] != 0) fail("replay count survived the node reset");
      check_counters($sformatf("node %0d reset", node));
    end
    end_test("node reset while idle");
  endtask

  // A resend that finds the cache of a reset node empty is refused
  task automatic test_refused_resend();
    sno_acc_rsp_t result;
    int unsigned  popped;
    begin_test();
    for (int node = 0; node < int'(NODES); node++) begin
      snapshot();
      want_exec[node] = 1;
      want_retry      = 1;
      lose_pending(LEN_RESP + 2);
      arm(NODES, PKT_RESP, 1);
      popped = pop_count[node];
      fork
        access (node, REG_POP, 1'b0, '0, result);
        begin
          wait (pop_count[node] != popped);
          settle();
          @(negedge clk_i);
          node_rst_n[node] = 1'b0;
          @(negedge clk_i);
          node_rst_n[node] = 1'b1;
        end
      join
      settle();
      if (result.status != ST_NOT_READY) begin
        fail($sformatf("refused resend node %0d: status %s", node, result.status.name()));
      end
      board.check($sformatf("%s refused resend node %0d", name, node), node, REG_POP, 1'b0, '0,
                  result, pop_count[node]);
      check_counters($sformatf("refused resend node %0d", node));
    end
    end_test("resend to a reset node refused");
  endtask

  // First send lost after a core reset: the resend must not execute
  task automatic test_lost_first_send();
    sno_acc_rsp_t result;
    begin_test();
    core_reset();
    snapshot();
    want_retry = 1;
    lose_pending(LEN_READ + 2);
    arm(0, PKT_READ, 1);
    checked("lost first send after reset", 0, REG_POP, 1'b0, '0, result);
    if (result.status != ST_NOT_READY)
      fail($sformatf("lost first send: status %s", result.status.name()));
    check_counters("lost first send after reset");
    end_test("first send lost after a core reset");
  endtask

  // The write's responses are all lost, then the next read must get read data
  task automatic test_link_then_read();
    sno_acc_rsp_t result;
    logic [31:0] value;
    begin_test();
    value = $urandom();
    snapshot();
    want_exec[1]   = 1;
    want_replay[1] = RING_RETRY_LIMIT;
    want_retry     = RING_RETRY_LIMIT;
    want_link      = 1;
    lose_pending(LEN_RESP + 2);
    arm(NODES, PKT_RESP, RING_RETRY_LIMIT + 1);
    checked("write with lost responses", 1, 12'h024, 1'b1, value, result);
    if (result.status != ST_LINK) fail("write with lost responses did not end LINK");
    check_counters("write with lost responses");

    snapshot();
    want_exec[1] = 1;
    want_retry   = 1;
    lose_pending(LEN_READ + 2);
    arm(1, PKT_READ, 1);
    checked("read after link", 1, 12'h024, 1'b0, '0, result);
    if (result.status != ST_OK || result.rdata != value) begin
      fail($sformatf(
           "read after link: %s %h, expected OK %h", result.status.name(), result.rdata, value));
    end
    check_counters("read after link");
    end_test("read after a write that ended LINK");
  endtask

  // RING_DOWN_LIMIT accesses in a row end LINK, then the node is down
  task automatic test_down();
    sno_acc_rsp_t result;
    int unsigned  packets;
    begin_test();

    // A completed access in between clears the run of LINK errors
    for (int phase = 0; phase < 2; phase++) begin
      int unsigned losses;
      losses = phase == 0 ? RING_DOWN_LIMIT - 1 : RING_DOWN_LIMIT;
      snapshot();
      want_retry = losses * RING_RETRY_LIMIT;
      want_link  = losses;
      lose_pending(LEN_READ + 2);
      arm(0, PKT_READ, losses * (RING_RETRY_LIMIT + 1));
      for (int i = 0; i < int'(losses); i++) begin
        packets = request_packets;
        checked($sformatf("lost access %0d", i), 0, 12'h008, 1'b0, '0, result);
        if (result.status != ST_LINK || request_packets - packets != RING_RETRY_LIMIT + 1) begin
          fail($sformatf(
               "lost access %0d: status %s after %0d packets",
               i,
               result.status.name(),
               request_packets - packets
               ));
        end
      end
      if (phase == 0) checked("access between the runs", 0, 12'h008, 1'b0, '0, result);
      if (phase == 0) want_exec[0] = 1;
      check_counters($sformatf("run of %0d LINK errors", losses));
    end

    snapshot();
    want_link = 1;
    packets   = request_packets;
    checked("access to a down node", 0, 12'h008, 1'b0, '0, result);
    if (result.status != ST_LINK) fail("access to a down node did not end LINK");
    if (request_packets != packets) fail("access to a down node sent a packet");
    if (access_cycles > 4) fail($sformatf("access to a down node took %0d cycles", access_cycles));
    check_counters("node down");

    // Other nodes are unaffected, and a core reset brings the node back
    snapshot();
    want_exec[1] = 1;
    checked("other node while node 0 is down", 1, 12'h008, 1'b0, '0, result);
    check_counters("other node while node 0 is down");
    core_reset();
    snapshot();
    want_exec[0] = 1;
    checked("down node after core reset", 0, 12'h008, 1'b0, '0, result);
    if (result.status != ST_OK) fail("down node after core reset");
    check_counters("down node after core reset");
    end_test("node marked down after consecutive LINK");
  endtask

  task automatic core_reset();
    @(negedge clk_i);
    rst_n = 1'b0;
    repeat (4) @(negedge clk_i);
    for (int n = 0; n < int'(NODES); n++) expect_seq[n] = '0;
    link_pulses     = 0;
    request_packets = 0;
    rst_n           = 1'b1;
  endtask

  // Core reset, then an access in the first cycle after it
  task automatic test_core_reset();
    sno_acc_rsp_t result;
    begin_test();
    core_reset();
    if (retry_count != 0 || link_count != 0 || drop_count != 0) fail("master counters not reset");
    snapshot();

    // The request is raised in the same cycle as the reset release
    want_exec[0] = 1;
    access (0, REG_POP, 1'b0, '0, result, 1'b1);
    settle();
    board.check($sformatf("%s access at reset release", name), 0, REG_POP, 1'b0, '0, result,
                pop_count[0]);
    for (int n = 0; n < int'(NODES); n++) begin
      if (node_drop[n] != 0 || node_stale[n] != 0 || node_replay[n] != 0) begin
        fail($sformatf("node %0d counters not reset", n));
      end
      want_exec[n] += 1;
      checked($sformatf("pop after core reset node %0d", n), n, REG_POP, 1'b0, '0, result);
    end
    check_counters("core reset");
    end_test("core reset then first access");
  endtask

  // Flits that arrive while a node sends its response
  task automatic test_stale();
    sno_acc_rsp_t result;
    begin_test();
    for (int node = 0; node < int'(NODES); node++) begin
      snapshot();
      want_exec[node]  = 1;
      want_stale[node] = STALE_RUN;
      stale_armed[node]++;
      checked($sformatf("stale flits at node %0d", node), node, REG_POP, 1'b0, '0, result);
      if (stale_armed[node] != stale_fired[node]) fail("stale flits were never injected");
      check_counters($sformatf("stale flits at node %0d", node));
    end
    end_test("stale flits during a response");
  endtask

  // Random traffic with about 1 packet in 50 corrupted
  task automatic test_stress(int unsigned count);
    net_access    item;
    sno_acc_rsp_t result;
    int unsigned  shots;
    int unsigned  links;
    int unsigned  base_requests_local;
    int unsigned  base_retry_local;
    int unsigned  base_link_local;
    int unsigned  base_pulses_local;
    begin_test();
    item                = new();
    shots               = 0;
    links               = 0;
    base_requests_local = request_packets;
    base_retry_local    = retry_count;
    base_link_local     = link_count;
    base_pulses_local   = link_pulses;
    for (int i = 0; i < int'(count); i++) begin
      if (!item.randomize()) $fatal(1, "%s: randomize failed", name);
      if ($urandom_range(0, 24) == 0) begin
        int unsigned hop_index;
        int unsigned flit;
        hop_index = $urandom_range(0, HOPS - 1);
        flit      = $urandom_range(0, 4);
        clear_pending();
        case ($urandom_range(
            0, 3
        ))
          0: pending[flit].data = 16'($urandom_range(1, 16'hFFFF));
          1: pending[flit].valid = 1'b1;
          2: pending[flit].sop = 1'b1;
          default: pending[flit].eop = 1'b1;
        endcase
        if (injector_idle()) begin
          arm(hop_index, '0, 1);
          shots++;
        end
      end
      access (item.node, item.offset, item.write, item.wdata, result);
      settle();
      board.check($sformatf("%s stress %0d", name, i), item.node, item.offset, item.write,
                  item.wdata, result, pop_count[item.node]);
      if (result.status == ST_LINK) links++;
    end
    if (retry_count - base_retry_local != request_packets - base_requests_local - count) begin
      fail($sformatf(
           "stress: %0d retries counted, %0d resends seen",
           retry_count - base_retry_local,
           request_packets - base_requests_local - count
           ));
    end
    if (link_count - base_link_local != links || link_pulses - base_pulses_local != links) begin
      fail($sformatf(
           "stress: link count %0d, pulses %0d, LINK responses %0d",
           link_count - base_link_local,
           link_pulses - base_pulses_local,
           links
           ));
    end
    $display("%s stress: %0d accesses, %0d faults armed, %0d resends, %0d LINK", name, count,
             shots, retry_count - base_retry_local, links);
    end_test("random stress");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    done_o          = 1'b0;
    errors          = 0;
    link_pulses     = 0;
    request_packets = 0;
    // Reset falls after time zero so that a random start state sees the edge
    rst_n           = 1'b1;
    node_rst_n      = '1;
    #1 rst_n = 1'b0;
    req_valid = 1'b0;
    req       = '0;
    for (int n = 0; n < int'(NODES); n++) expect_seq[n] = '0;
    // Separate random streams for the rings
    void'($urandom($urandom() + STAGES * 7919));
    repeat (5) @(negedge clk_i);
    rst_n      = 1'b1;
    monitor_on = 1'b1;

    test_clean();
    test_faults(1'b0);
    test_faults(1'b1);
    test_bursts(1'b0, 40);
    test_bursts(1'b1, 40);
    test_link(1'b0);
    test_link(1'b1);
    test_two_resends();
    test_stale();
    test_node_reset();
    test_refused_resend();
    test_link_then_read();
    test_core_reset();
    test_lost_first_send();
    test_down();
    test_stress(ACCESSES);

    settle();
    done_o = 1'b1;
  end

endmodule
