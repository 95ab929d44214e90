// ============================================================================
// tb_ring_retry_tests.svh : resends of requests damaged on link 0
// ============================================================================

`ifndef SNO_TB_PORTS_ONLY

// ============================================================================
// Type damage and link 0 record
// ============================================================================

// One bit of the type field of the next first send on link 0 is flipped, so
// node 0 drops a packet that no longer reads as a request
int unsigned type_damage_left;
int unsigned type_damage_bit;
bit          link0_record;
int unsigned link0_index;
logic [15:0] link0_headers [$];
logic [15:0] link0_offsets [$];

initial begin
  type_damage_left = 0;
  type_damage_bit  = 15;
  link0_record     = 1'b0;
  link0_index      = 0;
end

always @(negedge clk) begin
  sno_flit_t [NUM_CTRL:0] hops;
  hops = dut.ring_hop;
  if (type_damage_left != 0 && hops[0].valid && hops[0].sop && !hops[0].data[HDR_RETRY_BIT]) begin
    hops[0].data[type_damage_bit] = ~hops[0].data[type_damage_bit];
    type_damage_left--;
    hop0_corrupt_cycle = cycle;
    force dut.ring_hop = hops;
    @(posedge clk);
    #0.2 release dut.ring_hop;
  end
end

always @(posedge clk) begin
  if (link0_record && dut.ring_hop[0].valid) begin
    if (dut.ring_hop[0].sop) begin
      link0_index = 0;
      link0_headers.push_back(dut.ring_hop[0].data);
    end else begin
      link0_index++;
      if (link0_index == 1) link0_offsets.push_back(dut.ring_hop[0].data);
    end
  end
end

// ============================================================================
// Test
// ============================================================================

// Each case sends a plain read, the damaged access and another plain read to
// node 0. The resend must be the undamaged first send with retry set, and the
// sequence numbers must run on by one.
task automatic ring_retry_case(bit write, int unsigned damage_bit, logic [11:0] offset,
                               logic [31:0] value);
  logic [31:0]  data;
  logic [15:0]  undamaged;
  sno_pkt_hdr_t leading;
  sno_pkt_hdr_t resend;
  sno_pkt_hdr_t trailing;
  string        what;
  what = $sformatf("%s of %h with header bit %0d flipped", write ? "write" : "read", offset,
                   damage_bit);

  link0_headers.delete();
  link0_offsets.delete();
  link0_record = 1'b1;
  apb_regs.read(ctrl_reg(0, CTRL_MASK), data);
  type_damage_bit  = damage_bit;
  type_damage_left = 1;
  if (write) apb_regs.write(ctrl_reg(0, offset), value);
  else apb_regs.read_check(ctrl_reg(0, offset), value, what);
  tb_check(type_damage_left == 0, $sformatf("%s: no first send was damaged", what));
  type_damage_left = 0;
  apb_regs.read(ctrl_reg(0, CTRL_MASK), data);
  link0_record = 1'b0;

  if (link0_headers.size() != 4 || link0_offsets.size() != 4) begin
    tb_fail($sformatf("%s: %0d packets on link 0, expected 4", what, link0_headers.size()));
    return;
  end
  undamaged = link0_headers[1] ^ 16'(1 << damage_bit);
  leading   = sno_pkt_hdr_t'(link0_headers[0]);
  resend    = sno_pkt_hdr_t'(link0_headers[2]);
  trailing  = sno_pkt_hdr_t'(link0_headers[3]);
  tb_check(link0_headers[2] === (undamaged | 16'(1 << HDR_RETRY_BIT)),
           $sformatf("%s: resend header %h, first send %h before damage", what, link0_headers[2],
                     undamaged));
  tb_check(resend.ptype == (write ? PKT_WRITE : PKT_READ) && resend.node == '0,
           $sformatf("%s: resend header %h", what, link0_headers[2]));
  tb_check(link0_offsets[2] === link0_offsets[1] && link0_offsets[1] === 16'(offset),
           $sformatf("%s: offsets %h and %h", what, link0_offsets[1], link0_offsets[2]));
  tb_check(resend.seq == leading.seq + 4'd1 && trailing.seq == resend.seq + 4'd1,
           $sformatf("%s: sequence numbers %0d, %0d, %0d", what, leading.seq, resend.seq,
                     trailing.seq));
  tb_check(!link0_headers[0][HDR_RETRY_BIT] && !link0_headers[3][HDR_RETRY_BIT],
           $sformatf("%s: retry set on a first send", what));
endtask

task automatic test_ring_retry();
  logic [31:0] retries_before;
  logic [31:0] drops_before;
  logic [31:0] replays_before;
  logic [31:0] links_before;
  apb_regs.lock(8'h03);
  apb_regs.read(hub(HUB_NET_RETRY), retries_before);
  apb_regs.read(hub(HUB_NET_LINK), links_before);
  apb_regs.read(ctrl_reg(0, CTRL_NODE_DROP), drops_before);
  apb_regs.read(ctrl_reg(0, CTRL_NODE_REPLAY), replays_before);

  // WRITE to unknown type 6, READ to RESP, WRITE to RESP, READ to type 0
  ring_retry_case(1'b1, 15, CTRL_PAIR_BASE + 12'h4, 32'h0000_0321);
  ring_retry_case(1'b0, 14, CTRL_PAIR_BASE + 12'h4, 32'h0000_0321);
  ring_retry_case(1'b1, 13, CTRL_PAIR_BASE + 12'h8, 32'h0000_0152);
  ring_retry_case(1'b0, 13, CTRL_PAIR_BASE + 12'h8, 32'h0000_0152);

  // One resend and one node drop for each, no replay and no LINK error
  apb_regs.read_check(hub(HUB_NET_RETRY), retries_before + 4, "NET_RETRY after four damaged sends");
  apb_regs.read_check(hub(HUB_NET_LINK), links_before, "NET_LINK after four damaged sends");
  apb_regs.read_check(ctrl_reg(0, CTRL_NODE_DROP), drops_before + 4,
                      "node 0 NODE_DROP after four damaged sends");
  apb_regs.read_check(ctrl_reg(0, CTRL_NODE_REPLAY), replays_before,
                      "node 0 NODE_REPLAY after four damaged sends");
endtask

`TB_TEST(ring_retry)

`endif
