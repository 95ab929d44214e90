// ============================================================================
// tb_env_monitors.svh : sideband, ring and port monitors
// ============================================================================

// ============================================================================
// Sideband monitor
// ============================================================================

task watch_sideband();
  forever begin
    @(posedge vif.clk or negedge vif.rst_n);
    if (!vif.rst_n) begin
      if (sb != null) sb.reset();
      foreach (admit_open[c]) begin
        admit_open[c] = 1'b0;
        grant_open[c] = 1'b0;
        abort_open[c] = 1'b0;
      end
      weight_sum   = 0;
      budget_model = int'(BUDGET_RESET);
    end else begin
      for (int c = 0; c < NUM_CTRL; c++) begin
        if (vif.sb_up[c].valid !== 1'b0) watch_sideband_up(c);
        if (vif.sb_down[c].valid !== 1'b0) watch_sideband_down(c);

        // Update stage the controller reads back when the collar grants
        if (vif.tbus_req[c].own && vif.tbus_rsp[c].own_gnt && sb != null) begin
          sb.on_own_gnt(c, int'(vif.tbus_req[c].collar), vif.tbus_rsp[c].repair, vif.cycle);
        end
      end
      if (sb != null) sb.cycle = vif.cycle;
    end
  end
endtask

function void watch_sideband_up(int unsigned c);
  int unsigned local_index;
  int unsigned gidx;
  if (!(vif.sb_up[c].valid && vif.sb_up_ready[c])) return;
  local_index = int'(vif.sb_up[c].collar);
  gidx        = c * PER_CTRL + local_index;
  case (vif.sb_up[c].kind)
    SB_ADMIT: begin
      admits++;
      if (admit_open[c] || grant_open[c]) begin
        tb_fail($sformatf("controller %0d: ADMIT while an admission or grant is open", c));
      end
      admit_open[c]  = 1'b1;
      open_collar[c] = local_index;
    end
    SB_RESULT: begin
      results++;
      if (!grant_open[c] || open_collar[c] != local_index) begin
        tb_fail($sformatf("controller %0d: RESULT of collar %0d without its GRANT", c, local_index));
      end else begin
        weight_sum -= int'(CFG.collar[gidx].weight);
      end
      grant_open[c]      = 1'b0;
      result_cycle[gidx] = vif.cycle;
      if (sb != null) sb.on_result(c, local_index, vif.sb_up[c].result);
    end
    default: begin
      dones[c]++;
      done_cycle[c] = vif.cycle;
      abort_open[c] = 1'b0;
      if (admit_open[c] || grant_open[c]) begin
        tb_fail($sformatf("controller %0d: DONE with an admission or grant open", c));
      end
    end
  endcase
endfunction

function void watch_sideband_down(int unsigned c);
  int unsigned local_index;
  int unsigned gidx;
  if (!(vif.sb_down[c].valid && vif.sb_down_ready[c])) return;
  local_index = int'(vif.sb_down[c].collar);
  gidx        = c * PER_CTRL + local_index;
  case (vif.sb_down[c].kind)
    SB_START: begin
      starts[c]++;
      start_cycle[c] = vif.cycle;
      abort_open[c]  = 1'b0;
    end
    SB_ABORT: begin
      aborts[c]++;
      abort_open[c]  = 1'b1;
      abort_cycle[c] = vif.cycle;
    end
    SB_GRANT: begin
      grants++;
      if (abort_open[c]) begin
        tb_fail($sformatf("controller %0d: GRANT of collar %0d %0d cycles after ABORT", c,
                          local_index, vif.cycle - abort_cycle[c]));
      end
      if (!admit_open[c] || open_collar[c] != local_index) begin
        tb_fail($sformatf("controller %0d: GRANT of collar %0d without its ADMIT", c, local_index));
      end
      admit_open[c]     = 1'b0;
      grant_open[c]     = 1'b1;
      weight_sum       += int'(CFG.collar[gidx].weight);
      grant_cycle[gidx] = vif.cycle;
      if (weight_sum > budget_model) begin
        tb_fail($sformatf("granted weight %0d over the budget %0d", weight_sum, budget_model));
      end
      if (sb != null) sb.on_grant(c, local_index, vif.sb_down[c].repair);
    end
    SB_DENY: begin
      denials++;
      if (!admit_open[c] || open_collar[c] != local_index) begin
        tb_fail($sformatf("controller %0d: DENY of collar %0d without its ADMIT", c, local_index));
      end
      admit_open[c]   = 1'b0;
      last_deny[gidx] = vif.sb_down[c].reason;
      if (sb != null) sb.on_deny(c, local_index, vif.sb_down[c].reason);
    end
    SB_PAUSE, SB_RESUME, SB_ABORT_COLLAR: begin
      if (sb != null) sb.on_down(c, vif.sb_down[c].kind, local_index, vif.sb_down[c].reason, vif.cycle);
    end
    default: ;
  endcase
  if (vif.sb_down[c].kind == SB_ABORT && sb != null) begin
    sb.on_down(c, SB_ABORT, local_index, vif.sb_down[c].reason, vif.cycle);
  end
endfunction

// ============================================================================
// Ring corruption
// ============================================================================

// The whole hop vector is forced for one clk edge, because a part of a
// variable cannot be forced. Only the chosen hop differs from its driver.
task force_ring(sno_flit_t [NUM_CTRL:0] hops);
  vif.ring_force_value = hops;
  vif.ring_force_count++;
endtask

task watch_ring();
  sno_flit_t [NUM_CTRL:0] hops;
  bit                     hit;
  forever begin
    @(negedge vif.clk);
    hops = vif.ring_hop;
    hit  = 1'b0;
    for (int i = 0; i <= NUM_CTRL; i++) begin
      if (hops[i].valid && hops[i].sop) begin
        flit_index[i] = 0;
        if (ring_burst[i] != 0) begin
          ring_burst[i]--;
          corrupt_packet[i] = 1'b1;
        end else begin
          corrupt_packet[i] = ring_corrupt_enable && $urandom_range(ring_corrupt_rate - 1) == 0;
        end
        corrupt_flit[i] = $urandom_range(2);
      end
      if (hops[i].valid && corrupt_packet[i] && flit_index[i] == corrupt_flit[i]) begin
        hops[i].data       = hops[i].data ^ 16'(1 << $urandom_range(15));
        corrupt_packet[i]  = 1'b0;
        hit                = 1'b1;
        last_corrupt_cycle = vif.cycle;
        corrupt_log.push_back(vif.cycle);
        if (i == 0) hop0_corrupt_cycle = vif.cycle;
        ring_corrupted++;
      end
      if (hops[i].valid) flit_index[i]++;
    end
    if (hit) force_ring(hops);

    // Idle ring
    if (vif.ring_valid === '0) @(vif.ring_valid);
  end
endtask

// ============================================================================
// Request monitor on link 0
// ============================================================================

// A first send carries the next sequence number of its node with retry
// clear. A resend repeats the last request with retry set, and only its
// CRC flit differs.
function void check_request(logic [15:0] flits[$]);
  sno_pkt_hdr_t header;
  int unsigned  node;
  sno_pkt_hdr_t previous;
  header = sno_pkt_hdr_t'(flits[0]);
  node   = int'(header.node);
  if (node >= NUM_CTRL) return;
  if (flits[0][HDR_RETRY_BIT]) begin
    resends_seen++;
    if (!request_seen[node]) return;
    if (flits.size() != last_request[node].size()) begin
      tb_fail($sformatf("node %0d: resend %h without a matching first send", node, flits[0]));
      return;
    end
    for (int i = 0; i < flits.size() - 1; i++) begin
      if (flits[i] !== (last_request[node][i] | (i == 0 ? 16'(1 << HDR_RETRY_BIT) : 16'h0))) begin
        tb_fail($sformatf("node %0d: resend flit %0d is %h, first send had %h", node, i, flits[i],
                          last_request[node][i]));
      end
    end
    return;
  end
  if (request_seen[node]) begin
    previous = sno_pkt_hdr_t'(last_request[node][0]);
    if (header.seq != previous.seq + 4'd1) begin
      tb_fail($sformatf("node %0d: first send with sequence number %0d after %0d", node, header.seq,
                        previous.seq));
    end
  end
  request_seen[node] = 1'b1;
  last_request[node] = flits;
endfunction

function void link0_reset();
  request_open = 1'b0;
  foreach (request_seen[c]) request_seen[c] = 1'b0;
endfunction

task watch_link0();
  sno_flit_t    flit;
  sno_pkt_hdr_t header;
  forever begin
    @(posedge vif.clk or negedge vif.rst_n);
    if (!vif.rst_n) link0_reset();
    else begin
      flit = vif.ring_hop[0];
      if (flit.valid) begin
        // Every packet on link 0 is a request of the master, whatever its
        // type field reads, so a first send whose type was damaged is not lost
        if (flit.sop) begin
          request_open  = 1'b1;
          request_cycle = vif.cycle;
          request_flits.delete();
        end
        if (request_open) request_flits.push_back(flit.data);
        if (flit.eop && request_open) begin
          request_open = 1'b0;
          header       = sno_pkt_hdr_t'(request_flits[0]);
          // A request damaged on link 0 hides its node, so every node starts over
          if (hop0_corrupt_cycle >= request_cycle) begin
            foreach (request_seen[c]) request_seen[c] = 1'b0;
          end else if (header.ptype != PKT_READ && header.ptype != PKT_WRITE) begin
            tb_fail($sformatf("master sent packet %h that is not a request", request_flits[0]));
          end else if (request_flits.size() >= 3) begin
            check_request(request_flits);
          end
        end
      end
    end

    // Idle link
    if (vif.rst_n === 1'b1 && vif.ring_hop[0].valid === 1'b0) begin
      @(vif.ring_hop[0].valid or negedge vif.rst_n);
      if (vif.rst_n !== 1'b1) link0_reset();
    end
  end
endtask

// ============================================================================
// Outputs after reset in ports-only builds
// ============================================================================

task watch_outputs();
  int unsigned errors_before;
  @(negedge vif.rst_n);
  @(posedge vif.rst_n);
  repeat (PORT_SETTLE_CYCLES) @(posedge vif.clk);
  errors_before = tb_errors;
  port_check_outputs("after reset");
  if (tb_errors == errors_before) begin
    $display("INFO: every output known %0d cycles after reset", PORT_SETTLE_CYCLES);
  end
endtask

// ============================================================================
// Functional access by collar index
// ============================================================================

// The client of the named collar takes the access in the testbench module
task client_access(int unsigned gidx, bit write, int unsigned addr, word_t wdata,
                   output word_t rdata);
  rdata = '0;
  if (gidx >= N) begin
    tb_fail($sformatf("functional access to collar %0d of a build of %0d", gidx, N));
    return;
  end
  vif.direct_gidx  = gidx;
  vif.direct_write = write;
  vif.direct_addr  = addr;
  vif.direct_wdata = wdata;
  vif.direct_done  = 1'b0;
  vif.direct_go    = 1'b1;
  wait (vif.direct_done);
  vif.direct_go = 1'b0;
  rdata         = vif.direct_rdata;
endtask
