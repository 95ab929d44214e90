// ============================================================================
// tb_top.sv : top-level testbench of sno_top
// ============================================================================

`timescale 1ns / 1ps

`ifndef SNO_TOP_CFG
`define SNO_TOP_CFG SNO_CFG_DEFAULT
`endif

module tb_top;
  import sno_pkg::*;
  import sno_tb_pkg::*;

  localparam sno_cfg_t CFG = `SNO_TOP_CFG;
  localparam int unsigned NUM_CTRL = int'(CFG.num_ctrl);
  localparam int unsigned PER_CTRL = int'(CFG.collars_per_ctrl);
  localparam int unsigned N = NUM_CTRL * PER_CTRL;

  // ==========================================================================
  // Clocks, resets and pins
  // ==========================================================================

  logic                 clk;
  logic                 tck;
  logic                 rst_n;
  logic                 por_run;
  sno_otp_req_t         otp_req;
  sno_otp_rsp_t         otp_rsp;
  logic                 irq;
  logic                 busy;
  logic                 error;
  logic                 repair_ready;
  sno_fn_req_t  [N-1:0] fn_req;
  sno_fn_rsp_t  [N-1:0] fn_rsp;
  logic         [N-1:0] quiesce_req;
  logic         [N-1:0] quiesce_ack;
  sno_mem_req_t [N-1:0] mem_req;
  sno_mem_rsp_t [N-1:0] mem_rsp;
  logic         [N-1:0] owned;
  longint               cycle;

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  initial begin
    tck = 1'b0;
    forever #10 tck = ~tck;
  end

  tb_apb_if  apb (.clk(clk));
  tb_jtag_if jtag (.tck(tck));

  // ==========================================================================
  // Design
  // ==========================================================================

`ifdef SNO_TB_DUT
  `SNO_TB_DUT dut (
`else
  sno_top #(
      .CFG(CFG)
  ) dut (
`endif
      .clk_i         (clk),
      .rst_n_i       (rst_n),
      .tck_i         (tck),
      .trst_n_i      (jtag.trst_n),
      .tms_i         (jtag.tms),
      .tdi_i         (jtag.tdi),
      .tdo_o         (jtag.tdo),
      .tdo_en_o      (jtag.tdo_en),
      .apb_req_i     (apb.req),
      .apb_rsp_o     (apb.rsp),
      .otp_req_o     (otp_req),
      .otp_rsp_i     (otp_rsp),
      .por_run_i     (por_run),
      .irq_o         (irq),
      .busy_o        (busy),
      .error_o       (error),
      .repair_ready_o(repair_ready),
      .fn_req_i      (fn_req),
      .fn_rsp_o      (fn_rsp),
      .quiesce_req_o (quiesce_req),
      .quiesce_ack_i (quiesce_ack),
      .mem_req_o     (mem_req),
      .mem_rsp_i     (mem_rsp)
  );

  // ==========================================================================
  // Memories, clients and OTP
  // ==========================================================================

  for (genvar g = 0; g < N; g++) begin : g_collar
    localparam int unsigned C = g / PER_CTRL;
    localparam int unsigned K = g % PER_CTRL;

`ifdef SNO_TB_PORTS_ONLY
    assign owned[g] = quiesce_req[g] && quiesce_ack[g];
`else
    assign owned[g] = dut.tbus_req[C].own && int'(dut.tbus_req[C].collar) == K &&
        dut.tbus_rsp[C].own_gnt;
`endif

    tb_macro #(
        .CFG (CFG),
        .GIDX(g)
    ) u_macro (
        .clk         (clk),
        .repair_ready(repair_ready),
        .owned       (owned[g]),
        .req         (mem_req[g]),
        .rsp         (mem_rsp[g]),
        .fn_req      (fn_req[g]),
        .fn_rsp      (fn_rsp[g])
    );

    tb_client #(
        .CFG (CFG),
        .GIDX(g)
    ) u_client (
        .clk         (clk),
        .rst_n       (rst_n),
        .repair_ready(repair_ready),
        .owned       (owned[g]),
        .fn_req      (fn_req[g]),
        .fn_rsp      (fn_rsp[g]),
        .mem_rsp     (mem_rsp[g]),
        .quiesce_req (quiesce_req[g]),
        .quiesce_ack (quiesce_ack[g])
    );
  end

  tb_otp u_otp (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (otp_req),
      .rsp  (otp_rsp)
  );

  // ==========================================================================
  // Functional access by collar index
  // ==========================================================================

  // A test names the collar with a variable, and the client of that index
  // takes the access. A constant index into g_collar would not elaborate on a
  // build with fewer collars.
  int unsigned direct_gidx;
  bit          direct_write;
  int unsigned direct_addr;
  word_t       direct_wdata;
  word_t       direct_rdata;
  bit          direct_go = 1'b0;
  bit          direct_done = 1'b0;

  for (genvar g = 0; g < N; g++) begin : g_direct
    initial begin
      forever begin
        wait (direct_go && !direct_done && direct_gidx == g);
        g_collar[g].u_client.direct_access(direct_write, direct_addr, direct_wdata, direct_rdata);
        direct_done = 1'b1;
      end
    end
  end

  task automatic client_access(int unsigned gidx, bit write, int unsigned addr, word_t wdata,
                               output word_t rdata);
    rdata = '0;
    if (gidx >= N) begin
      tb_fail($sformatf("functional access to collar %0d of a build of %0d", gidx, N));
      return;
    end
    direct_gidx  = gidx;
    direct_write = write;
    direct_addr  = addr;
    direct_wdata = wdata;
    direct_done  = 1'b0;
    direct_go    = 1'b1;
    wait (direct_done);
    direct_go = 1'b0;
    rdata     = direct_rdata;
  endtask

  // ==========================================================================
  // Sideband monitor
  // ==========================================================================

  // Each ADMIT closes with one GRANT or DENY, each GRANT with one RESULT,
  // and the weight of the granted collars stays within the budget
  longint      grant_cycle    [N];
  longint      result_cycle   [N];
  bit          admit_open     [NUM_CTRL];
  bit          grant_open     [NUM_CTRL];
  int unsigned open_collar    [NUM_CTRL];
  int unsigned weight_sum;
  int unsigned budget_model;
  int unsigned admits;
  int unsigned grants;
  int unsigned denials;
  int unsigned results;
  int unsigned dones          [NUM_CTRL];
  int unsigned starts         [NUM_CTRL];
  int unsigned aborts         [NUM_CTRL];
  bit          abort_open     [NUM_CTRL];
  longint      abort_cycle    [NUM_CTRL];
  longint      start_cycle    [NUM_CTRL];
  longint      done_cycle     [NUM_CTRL];
  sno_err_e    last_deny      [N];

  initial begin
    weight_sum   = 0;
    budget_model = int'(BUDGET_RESET);
    foreach (admit_open[c]) begin
      admit_open[c] = 1'b0;
      grant_open[c] = 1'b0;
      abort_open[c] = 1'b0;
      dones[c]      = 0;
      starts[c]     = 0;
      aborts[c]     = 0;
    end
  end

  always @(posedge clk) begin
    cycle     <= cycle + 1;
    junk_word <= {junk_word[DATA_W-2:0], junk_word[DATA_W-1] ^ junk_word[DATA_W-3] ^ 1'b1};
  end

`ifndef SNO_TB_PORTS_ONLY
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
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
        int unsigned local_index;
        int unsigned gidx;
        if (dut.sb_up[c].valid && dut.sb_up_ready[c]) begin
          local_index = int'(dut.sb_up[c].collar);
          gidx        = c * PER_CTRL + local_index;
          case (dut.sb_up[c].kind)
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
                tb_fail($sformatf("controller %0d: RESULT of collar %0d without its GRANT", c,
                                  local_index));
              end else begin
                weight_sum -= int'(CFG.collar[gidx].weight);
              end
              grant_open[c]      = 1'b0;
              result_cycle[gidx] = cycle;
              if (sb != null) sb.on_result(c, local_index, dut.sb_up[c].result);
            end
            default: begin
              dones[c]++;
              done_cycle[c] = cycle;
              abort_open[c] = 1'b0;
              if (admit_open[c] || grant_open[c]) begin
                tb_fail($sformatf("controller %0d: DONE with an admission or grant open", c));
              end
            end
          endcase
        end
        if (dut.sb_down[c].valid && dut.sb_down_ready[c]) begin
          local_index = int'(dut.sb_down[c].collar);
          gidx        = c * PER_CTRL + local_index;
          case (dut.sb_down[c].kind)
            SB_START: begin
              starts[c]++;
              start_cycle[c] = cycle;
              abort_open[c]  = 1'b0;
            end
            SB_ABORT: begin
              aborts[c]++;
              abort_open[c]  = 1'b1;
              abort_cycle[c] = cycle;
            end
            SB_GRANT: begin
              grants++;
              if (abort_open[c]) begin
                tb_fail($sformatf("controller %0d: GRANT of collar %0d %0d cycles after ABORT", c,
                                  local_index, cycle - abort_cycle[c]));
              end
              if (!admit_open[c] || open_collar[c] != local_index) begin
                tb_fail($sformatf("controller %0d: GRANT of collar %0d without its ADMIT", c,
                                  local_index));
              end
              admit_open[c]     = 1'b0;
              grant_open[c]     = 1'b1;
              weight_sum       += int'(CFG.collar[gidx].weight);
              grant_cycle[gidx] = cycle;
              if (weight_sum > budget_model) begin
                tb_fail($sformatf("granted weight %0d over the budget %0d", weight_sum, budget_model));
              end
              if (sb != null) sb.on_grant(c, local_index, dut.sb_down[c].repair);
            end
            SB_DENY: begin
              denials++;
              if (!admit_open[c] || open_collar[c] != local_index) begin
                tb_fail($sformatf("controller %0d: DENY of collar %0d without its ADMIT", c,
                                  local_index));
              end
              admit_open[c]   = 1'b0;
              last_deny[gidx] = dut.sb_down[c].reason;
              if (sb != null) sb.on_deny(c, local_index, dut.sb_down[c].reason);
            end
            SB_PAUSE, SB_RESUME, SB_ABORT_COLLAR: begin
              if (sb != null) sb.on_down(c, dut.sb_down[c].kind, local_index, dut.sb_down[c].reason, cycle);
            end
            default: ;
          endcase
          if (dut.sb_down[c].kind == SB_ABORT && sb != null) begin
            sb.on_down(c, SB_ABORT, local_index, dut.sb_down[c].reason, cycle);
          end
        end

        // Update stage the controller reads back when the collar grants
        if (dut.tbus_req[c].own && dut.tbus_rsp[c].own_gnt && sb != null) begin
          sb.on_own_gnt(c, int'(dut.tbus_req[c].collar), dut.tbus_rsp[c].repair, cycle);
        end
      end
      if (sb != null) sb.cycle = cycle;
    end
  end
`endif

  // ==========================================================================
  // Ring corruption
  // ==========================================================================

  // The whole ring_hop vector is forced for one clk edge because a part of a
  // variable cannot be forced. Only the chosen hop differs from its driver.
  bit          ring_corrupt_enable;
  int unsigned ring_corrupt_rate = 500;
  int unsigned ring_burst     [NUM_CTRL+1];
  bit          corrupt_packet [NUM_CTRL+1];
  int unsigned corrupt_flit   [NUM_CTRL+1];
  int unsigned flit_index     [NUM_CTRL+1];
  int unsigned ring_corrupted;
  longint      last_corrupt_cycle;
  longint      hop0_corrupt_cycle;
  longint      corrupt_log    [$];

  initial begin
    ring_corrupt_enable = 1'b0;
    ring_corrupted      = 0;
    last_corrupt_cycle  = -1;
    hop0_corrupt_cycle  = -1;
    foreach (ring_burst[i]) begin
      ring_burst[i]     = 0;
      corrupt_packet[i] = 1'b0;
      flit_index[i]     = 0;
    end
  end

`ifndef SNO_TB_PORTS_ONLY
  always @(negedge clk) begin
    sno_flit_t [NUM_CTRL:0] hops;
    bit                     hit;
    hops = dut.ring_hop;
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
        last_corrupt_cycle = cycle;
        corrupt_log.push_back(cycle);
        if (i == 0) hop0_corrupt_cycle = cycle;
        ring_corrupted++;
      end
      if (hops[i].valid) flit_index[i]++;
    end
    if (hit) begin
      force dut.ring_hop = hops;
      @(posedge clk);
      #0.2 release dut.ring_hop;
    end
  end
`endif

  // ==========================================================================
  // Request monitor on link 0
  // ==========================================================================

  // A first send carries the next sequence number of its node with retry
  // clear. A resend repeats the last request with retry set, and only its
  // CRC flit differs.
  bit          request_open;
  longint      request_cycle;
  bit          request_seen   [NUM_CTRL];
  logic [15:0] request_flits  [$];
  logic [15:0] last_request   [NUM_CTRL][$];
  int unsigned resends_seen;

  initial begin
    request_open = 1'b0;
    resends_seen = 0;
    foreach (request_seen[c]) request_seen[c] = 1'b0;
  end

  function automatic void check_request(logic [15:0] flits[$]);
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

`ifndef SNO_TB_PORTS_ONLY
  always @(posedge clk or negedge rst_n) begin
    sno_flit_t    flit;
    sno_pkt_hdr_t header;
    if (!rst_n) begin
      request_open = 1'b0;
      foreach (request_seen[c]) request_seen[c] = 1'b0;
    end else begin
      flit = dut.ring_hop[0];
      if (flit.valid) begin
        // Every packet on link 0 is a request of the master, whatever its
        // type field reads, so a first send whose type was damaged is not lost
        if (flit.sop) begin
          request_open  = 1'b1;
          request_cycle = cycle;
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
  end
`endif

  // ==========================================================================
  // Assertions
  // ==========================================================================

  for (genvar g = 0; g < N; g++) begin : g_assert
    // A test operation reaches the macro only one cycle after the collar
    // was owned and granted
    a_test_needs_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
        (mem_req[g].a.en && !(fn_req[g].a.req && fn_rsp[g].gnt_a)) |-> $past(owned[g]))
    else $error("collar %0d: test operation on port a without ownership", g);

    a_test_needs_grant_b :
    assert property (@(posedge clk) disable iff (!rst_n)
        (mem_req[g].b.en && !(fn_req[g].b.req && fn_rsp[g].gnt_b)) |-> $past(owned[g]))
    else $error("collar %0d: test operation on port b without ownership", g);

    a_no_functional_when_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        owned[g] |-> !((fn_req[g].a.req && fn_rsp[g].gnt_a) || (fn_req[g].b.req && fn_rsp[g].gnt_b)))
    else $error("collar %0d: functional grant while owned", g);
  end

  // ==========================================================================
  // Tests
  // ==========================================================================

  `include "tb_tests.svh"
  `include "tb_gate_tests.svh"
  `include "tb_review_tests.svh"

endmodule
