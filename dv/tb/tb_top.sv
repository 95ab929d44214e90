// ============================================================================
// tb_top.sv : top-level testbench of sno_top
// ============================================================================

`timescale 1ns / 1ps

module tb_top;
  import sno_pkg::*;
  import sno_tb_pkg::*;
  import tb_cfg_pkg::*;
  import tb_top_pkg::*;

  // ==========================================================================
  // Clocks and pins
  // ==========================================================================

  logic clk;
  logic tck;

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  initial begin
    tck = 1'b0;
    forever #10 tck = ~tck;
  end

  tb_apb_if apb (.clk(clk));
  tb_jtag_if jtag (.tck(tck));
  tb_top_if top (
      .clk(clk),
      .tck(tck)
  );

  // ==========================================================================
  // Design
  // ==========================================================================

  localparam int unsigned NUM_MEM = mem_slots(CFG);
  localparam int unsigned NUM_CAM = cam_slots(CFG);

  sno_fn_req_t     [NUM_MEM-1:0] mem_fn_req;
  sno_fn_rsp_t     [NUM_MEM-1:0] mem_fn_rsp;
  sno_mem_req_t    [NUM_MEM-1:0] mem_req;
  sno_mem_rsp_t    [NUM_MEM-1:0] mem_rsp;
`ifdef SNO_CAM_PORTS
  sno_cam_req_t    [NUM_CAM-1:0] cam_fn_req;
  sno_cam_fn_rsp_t [NUM_CAM-1:0] cam_fn_rsp;
  sno_cam_req_t    [NUM_CAM-1:0] cam_req;
  sno_cam_rsp_t    [NUM_CAM-1:0] cam_rsp;
`endif

`ifdef SNO_TB_DUT
  `SNO_TB_DUT dut (
`else
  sno_top #(
      .CFG(CFG)
  ) dut (
`endif
      .clk_i         (clk),
      .rst_n_i       (top.rst_n),
      .tck_i         (tck),
      .trst_n_i      (jtag.trst_n),
      .tms_i         (jtag.tms),
      .tdi_i         (jtag.tdi),
      .tdo_o         (jtag.tdo),
      .tdo_en_o      (jtag.tdo_en),
      .apb_req_i     (apb.req),
      .apb_rsp_o     (apb.rsp),
      .otp_req_o     (top.otp_req),
      .otp_rsp_i     (top.otp_rsp),
      .por_run_i     (top.por_run),
      .irq_o         (top.irq),
      .busy_o        (top.busy),
      .error_o       (top.error),
      .repair_ready_o(top.repair_ready),
      .quiesce_req_o (top.quiesce_req),
      .quiesce_ack_i (top.quiesce_ack),
`ifdef SNO_CAM_PORTS
      .cam_fn_req_i  (cam_fn_req),
      .cam_fn_rsp_o  (cam_fn_rsp),
      .cam_req_o     (cam_req),
      .cam_rsp_i     (cam_rsp),
`endif
      .fn_req_i      (mem_fn_req),
      .fn_rsp_o      (mem_fn_rsp),
      .mem_req_o     (mem_req),
      .mem_rsp_i     (mem_rsp)
  );

  // Slot ports onto the per-collar view
  for (genvar g = 0; g < N; g++) begin : g_view
    localparam int unsigned SLOT = slot_of(CFG, g);

    if (cam_kind(CFG, g)) begin : g_cam
`ifdef SNO_CAM_PORTS
      assign cam_fn_req[SLOT] = top.fn_req[g].cam;
      assign top.fn_rsp[g]    = cam_fn_rsp_view(cam_fn_rsp[SLOT]);
      assign top.mem_req[g]   = cam_req_view(cam_req[SLOT]);
      assign cam_rsp[SLOT]    = top.mem_rsp[g].cam;
`else
      $fatal(1, "collar %0d is a CAM, but SNO_CAM_PORTS is not defined", g);
`endif
    end else begin : g_mem
      assign mem_fn_req[SLOT] = mem_fn_req_pins(top.fn_req[g]);
      assign top.fn_rsp[g]    = mem_fn_rsp_view(mem_fn_rsp[SLOT]);
      assign top.mem_req[g]   = mem_req_view(mem_req[SLOT]);
      assign mem_rsp[SLOT]    = mem_rsp_pins(top.mem_rsp[g]);
    end
  end

`ifndef SNO_TB_PORTS_ONLY
  assign top.ring_hop      = dut.ring_hop;
  assign top.sb_down       = dut.sb_down;
  assign top.sb_down_ready = dut.sb_down_ready;
  assign top.sb_up         = dut.sb_up;
  assign top.sb_up_ready   = dut.sb_up_ready;
  assign top.tbus_req      = dut.tbus_req;
  assign top.tbus_rsp      = dut.tbus_rsp;
`endif

  // ==========================================================================
  // Memories, clients and OTP
  // ==========================================================================

  for (genvar g = 0; g < N; g++) begin : g_collar
    localparam int unsigned C = g / PER_CTRL;
    localparam int unsigned K = g % PER_CTRL;

`ifdef SNO_TB_PORTS_ONLY
    assign top.owned[g] = top.quiesce_req[g] && top.quiesce_ack[g];
`else
    assign top.owned[g] = dut.tbus_req[C].own && int'(dut.tbus_req[C].collar) == K &&
        dut.tbus_rsp[C].own_gnt;
`endif

    tb_macro #(
        .CFG(CFG)
    ) u_macro (
        .gidx        (g),
        .clk         (clk),
        .repair_ready(top.repair_ready),
        .owned       (top.owned[g]),
        .req         (top.mem_req[g]),
        .rsp         (top.mem_rsp[g]),
        .fn_req      (top.fn_req[g]),
        .fn_rsp      (top.fn_rsp[g])
    );

    tb_client #(
        .CFG(CFG)
    ) u_client (
        .gidx        (g),
        .clk         (clk),
        .rst_n       (top.rst_n),
        .repair_ready(top.repair_ready),
        .owned       (top.owned[g]),
        .fn_req      (top.fn_req[g]),
        .fn_rsp      (top.fn_rsp[g]),
        .mem_rsp     (top.mem_rsp[g]),
        .quiesce_req (top.quiesce_req[g]),
        .quiesce_ack (top.quiesce_ack[g])
    );
  end

  tb_otp u_otp (
      .clk  (clk),
      .rst_n(top.rst_n),
      .req  (top.otp_req),
      .rsp  (top.otp_rsp)
  );

  // Read data outside the valid cycle
  // New words are drawn at every edge from the seed of the run, so a collar
  // that samples a cycle early or late sees data that differs from the read.
  localparam int unsigned JUNK_DRAWS = (DATA_W + 31) / 32;

  function automatic word_t junk_draw();
    logic [32*JUNK_DRAWS-1:0] bits;
    for (int i = 0; i < int'(JUNK_DRAWS); i++) bits[32*i+:32] = $urandom;
    return bits[DATA_W-1:0];
  endfunction

  initial begin
    junk_word   <= junk_draw();
    junk_word_b <= junk_draw();
  end

  always @(posedge clk) begin
    junk_word   <= junk_draw();
    junk_word_b <= junk_draw();
  end

  // ==========================================================================
  // Requests of the tests
  // ==========================================================================

  // Functional access and own-data mode of the client of one collar. A test
  // names the collar with a variable, because a constant index into g_collar
  // would not elaborate on a build with fewer collars.
  for (genvar g = 0; g < N; g++) begin : g_request
    initial begin
      forever begin
        wait (top.direct_go && !top.direct_done && top.direct_gidx == g);
        g_collar[g].u_client.direct_access(top.direct_write, top.direct_addr, top.direct_wdata,
                                           top.direct_rdata);
        top.direct_done = 1'b1;
      end
    end

    initial begin
      forever begin
        wait (top.keep_go && !top.keep_ack && top.keep_gidx == g);
        if (top.keep_mode >= 0) g_collar[g].u_client.own_data_mode(top.keep_mode);
        top.keep_done   = g_collar[g].u_client.own_done;
        top.keep_errors = g_collar[g].u_client.own_errors;
        top.keep_reads  = g_collar[g].u_client.own_reads;
        top.keep_writes = g_collar[g].u_client.own_writes;
        top.keep_ack    = 1'b1;
      end
    end

    always @(top.ack_force_count) begin
      if (top.ack_force[g]) force g_collar[g].u_client.quiesce_ack = top.ack_force_value[g];
      else release g_collar[g].u_client.quiesce_ack;
    end

`ifndef SNO_TB_PORTS_ONLY
    // The whole update stage is forced, because not every simulator forces a
    // bit of a variable. ROM and CAM collars have none. RAM collars are
    // placed by memory slot.
    if (!norepair_collars(CFG)[g]) begin : g_update
      localparam int unsigned SLOT = slot_of(CFG, g);

      always @(top.update_flip_count) begin
        if (top.update_flip[g]) force dut.g_collar[SLOT].u_collar.g_ram.u_repair.update_q = top.update_flip_value[g];
        else release dut.g_collar[SLOT].u_collar.g_ram.u_repair.update_q;
      end
    end
`endif
  end

`ifndef SNO_TB_PORTS_ONLY
  // The ring hop vector for one clk edge
  always @(top.ring_force_count) begin
    force dut.ring_hop = top.ring_force_value;
    @(posedge clk);
    #0.2 release dut.ring_hop;
  end

  // Repair chain output stuck, or one link broken
  localparam int unsigned BROKEN_LINK = N / 2;

  always @(top.chain_fault_count) begin
    case (top.chain_fault_kind)
      1:       force dut.chain[N] = 1'b0;
      2:       force dut.chain[N] = 1'b1;
      3:       force dut.chain[BROKEN_LINK] = 1'b1;
      default: begin
        release dut.chain[N];
        release dut.chain[BROKEN_LINK];
      end
    endcase
  end
`endif

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Each rule is one assertion over every collar, on per-collar terms that
  // change only with the pins, because an assertion per collar cost more
  // than the rest of the testbench. A term is set where the per-collar
  // property would have matched on it, so an unknown value fails as before.
  // The action block runs after the edge, so it takes sampled values.
  logic [N-1:0] test_op_a;
  logic [N-1:0] test_op_b;
  logic [N-1:0] owned_known;
  logic [N-1:0] fn_grant_seen;

  for (genvar g = 0; g < N; g++) begin : g_rule_terms
    assign test_op_a[g] = (top.mem_req[g].a.en &&
                           !(top.fn_req[g].a.req && top.fn_rsp[g].gnt_a)) === 1'b1;
    assign test_op_b[g] = (top.mem_req[g].b.en &&
                           !(top.fn_req[g].b.req && top.fn_rsp[g].gnt_b)) === 1'b1;
    assign owned_known[g] = top.owned[g] === 1'b1;
    assign fn_grant_seen[g] = ((top.fn_req[g].a.req && top.fn_rsp[g].gnt_a) ||
                               (top.fn_req[g].b.req && top.fn_rsp[g].gnt_b)) !== 1'b0;
  end

  function automatic void report_collars(logic [N-1:0] failing, string what);
    for (int g = 0; g < N; g++) if (failing[g]) $error("collar %0d: %s", g, what);
  endfunction

  // A test operation reaches the macro only one cycle after the collar was
  // owned and granted
  a_test_needs_grant :
  assert property (@(posedge clk) disable iff (!top.rst_n)
      (test_op_a & ~$past(owned_known)) == '0)
  else
    report_collars($sampled(test_op_a) & ~$past(owned_known),
                   "test operation on port a without ownership");

  a_test_needs_grant_b :
  assert property (@(posedge clk) disable iff (!top.rst_n)
      (test_op_b & ~$past(owned_known)) == '0)
  else
    report_collars($sampled(test_op_b) & ~$past(owned_known),
                   "test operation on port b without ownership");

  a_no_functional_when_owned :
  assert property (@(posedge clk) disable iff (!top.rst_n) (owned_known & fn_grant_seen) == '0)
  else
    report_collars($sampled(owned_known) & $sampled(fn_grant_seen),
                   "functional grant while owned");

  // A CAM collar passes the search outputs to its client as they come and
  // never grants a RAM request. Its test operations need the grant as on the
  // RAM pins. A RAM request of a CAM client stays in the view and has no pin,
  // so a_no_ram_grant finds a write or search grant given without its request.
  for (genvar g = 0; g < N; g++) begin : g_cam_rules
    if (CFG.collar[g].port_type == PORT_CAM) begin : g_cam
      logic fn_write;
      logic fn_search;
      logic test_op;
      assign fn_write  = top.fn_req[g].cam.we && top.fn_rsp[g].gnt_a;
      assign fn_search = top.fn_req[g].cam.se && top.fn_rsp[g].gnt_b;
      assign test_op   = (top.mem_req[g].cam.we && !fn_write) || (top.mem_req[g].cam.se && !fn_search);

      a_search_outputs :
      assert property (@(posedge clk) disable iff (!top.rst_n) top.fn_rsp[g].cam == top.mem_rsp[g].cam)
      else $error("collar %0d: functional search outputs differ from the macro's", g);

      a_no_ram_grant :
      assert property (@(posedge clk) disable iff (!top.rst_n)
          !(top.fn_req[g].a.req && top.fn_rsp[g].gnt_a && !top.fn_req[g].cam.we) &&
          !(top.fn_req[g].b.req && top.fn_rsp[g].gnt_b && !top.fn_req[g].cam.se))
      else $error("collar %0d: RAM request granted on a CAM collar", g);

      a_test_needs_grant :
      assert property (@(posedge clk) disable iff (!top.rst_n) test_op |-> $past(top.owned[g]) === 1'b1)
      else $error("collar %0d: CAM test operation without ownership", g);

      a_no_functional_when_owned :
      assert property (@(posedge clk) disable iff (!top.rst_n)
          top.owned[g] |-> !(fn_write || fn_search))
      else $error("collar %0d: functional CAM grant while owned", g);
    end
  end

  // ==========================================================================
  // Test
  // ==========================================================================

  // The test named by +test=NAME is made and run
  initial begin
    tb_env test;
    string name;
    if (!$value$plusargs("test=%s", name)) name = "jtag_mats";
    test = create_test(name);
    if (test == null) begin
      tb_fail($sformatf("unknown test %s", name));
      $display("FAIL: %s", name);
      $error("unknown test");
      $finish;
    end else begin
      test.run(name, top, jtag, apb);
    end
  end

endmodule
