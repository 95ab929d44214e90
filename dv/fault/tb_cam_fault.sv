// ============================================================================
// tb_cam_fault.sv : CAM fault detection through CAM-ML
// ============================================================================

`timescale 1ns / 1ps

`ifndef SNO_TOP_CFG
`define SNO_TOP_CFG SNO_CFG_CAM
`endif

module tb_cam_fault;
  import sno_pkg::*;
  import tb_cam_pkg::*;
  import cam_fault_pkg::*;

  localparam sno_cfg_t CFG = `SNO_TOP_CFG;
  localparam int unsigned NUM_CTRL = int'(CFG.num_ctrl);
  localparam int unsigned PER_CTRL = int'(CFG.collars_per_ctrl);
  localparam int unsigned N = NUM_CTRL * PER_CTRL;

  // ==========================================================================
  // Clocks, resets and pins
  // ==========================================================================

  localparam int unsigned NUM_MEM = mem_slots(CFG);
  localparam int unsigned NUM_CAM = cam_slots(CFG);

  logic                          clk;
  logic                          rst_n;
  sno_otp_req_t                  otp_req;
  sno_otp_rsp_t                  otp_rsp;
  logic                          irq;
  logic                          busy;
  logic                          error;
  logic                          repair_ready;
  logic                          tdo;
  logic                          tdo_en;
  sno_fn_req_t     [NUM_MEM-1:0] fn_req;
  sno_fn_rsp_t     [NUM_MEM-1:0] fn_rsp;
  logic            [      N-1:0] quiesce_req;
  logic            [      N-1:0] quiesce_ack;
  sno_mem_req_t    [NUM_MEM-1:0] mem_req;
  sno_mem_rsp_t    [NUM_MEM-1:0] mem_rsp;
  sno_cam_req_t    [NUM_CAM-1:0] cam_fn_req;
  sno_cam_fn_rsp_t [NUM_CAM-1:0] cam_fn_rsp;
  sno_cam_req_t    [NUM_CAM-1:0] cam_req;
  sno_cam_rsp_t    [NUM_CAM-1:0] cam_rsp;
  tb_mem_req_t     [      N-1:0] collar_req;
  tb_mem_rsp_t     [      N-1:0] collar_rsp;
  longint                        cycle;

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  tb_apb_if apb (.clk(clk));

  assign fn_req     = '0;
  assign cam_fn_req = '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) quiesce_ack <= '0;
    else quiesce_ack <= quiesce_req;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Design, macros and OTP
  // ==========================================================================

  sno_top #(
      .CFG(CFG)
  ) dut (
      .clk_i         (clk),
      .rst_n_i       (rst_n),
      .tck_i         (1'b0),
      .trst_n_i      (1'b0),
      .tms_i         (1'b1),
      .tdi_i         (1'b0),
      .tdo_o         (tdo),
      .tdo_en_o      (tdo_en),
      .apb_req_i     (apb.req),
      .apb_rsp_o     (apb.rsp),
      .otp_req_o     (otp_req),
      .otp_rsp_i     (otp_rsp),
      .por_run_i     (1'b0),
      .irq_o         (irq),
      .busy_o        (busy),
      .error_o       (error),
      .repair_ready_o(repair_ready),
      .quiesce_req_o (quiesce_req),
      .quiesce_ack_i (quiesce_ack),
      .cam_fn_req_i  (cam_fn_req),
      .cam_fn_rsp_o  (cam_fn_rsp),
      .cam_req_o     (cam_req),
      .cam_rsp_i     (cam_rsp),
      .fn_req_i      (fn_req),
      .fn_rsp_o      (fn_rsp),
      .mem_req_o     (mem_req),
      .mem_rsp_i     (mem_rsp)
  );

  // Slot ports onto the per-collar view
  for (genvar g = 0; g < N; g++) begin : g_collar
    localparam int unsigned SLOT = slot_of(CFG, g);

    if (cam_kind(CFG, g)) begin : g_cam
      assign collar_req[g] = cam_req_view(cam_req[SLOT]);
      assign cam_rsp[SLOT] = collar_rsp[g].cam;
    end else begin : g_mem
      assign collar_req[g] = mem_req_view(mem_req[SLOT]);
      assign mem_rsp[SLOT] = mem_rsp_pins(collar_rsp[g]);
    end

    cam_fault_macro #(
        .CFG (CFG),
        .GIDX(g)
    ) u_macro (
        .clk  (clk),
        .rst_n(rst_n),
        .req  (collar_req[g]),
        .rsp  (collar_rsp[g])
    );
  end

  tb_otp u_otp (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (otp_req),
      .rsp  (otp_rsp)
  );

  // ==========================================================================
  // Register access
  // ==========================================================================

  // The controller threads share the one APB port
  class shared_apb extends apb_driver;
    bit in_use;

    function new(virtual tb_apb_if vif);
      super.new(vif);
      in_use = 1'b0;
    endfunction

    virtual task access(bit write, logic [15:0] addr, logic [31:0] wdata,
                        output sno_status_e status, output logic [31:0] rdata);
      while (in_use) @(posedge vif.clk);
      in_use = 1'b1;
      super.access(write, addr, wdata, status, rdata);
      in_use = 1'b0;
    endtask
  endclass

  shared_apb apb_port;
  reg_layer  regs;

  function automatic logic [15:0] ctrl_reg(int unsigned ctrl, logic [11:0] offset);
    return reg_layer::ctrl_addr(ctrl, offset);
  endfunction

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  function automatic string padded(string text, int unsigned width);
    while (text.len() < int'(width)) text = {text, " "};
    return text;
  endfunction

  function automatic bit is_cam(int unsigned gidx);
    return CFG.collar[gidx].port_type == PORT_CAM;
  endfunction

  // ==========================================================================
  // Fault plan
  // ==========================================================================

  typedef struct {
    int unsigned gidx;
    cam_fault    fault;
    bit          run;
    bit          failed;
    bit          credited;
    int unsigned records;
    string       seen;
  } cam_case_t;

  cam_case_t   cases [$];
  int unsigned queue [N][$];
  int unsigned fault_target;

  // Faults drawn before the first clock edge. Each CAM collar takes an even
  // share and deals the classes in turn from where the last collar stopped.
  function automatic void draw_plan();
    int unsigned cams  [$];
    int unsigned order [$];
    int unsigned quota;
    int unsigned rotation;
    cam_case_t   entry;
    for (int g = 0; g < int'(N); g++) if (is_cam(g)) cams.push_back(g);
    if (cams.size() == 0) begin
      tb_fail("the build has no CAM collar");
      return;
    end
    rotation = 0;
    foreach (cams[i]) begin
      quota = (fault_target + i) / cams.size();
      order.delete();
      for (int j = 0; j < int'(quota); j++) begin
        entry.gidx     = cams[i];
        entry.fault    = cam_fault::draw(int'(CFG.collar[cams[i]].depth),
                                         int'(CFG.collar[cams[i]].width),
                                         cam_fault_kind_e'((rotation + j) % CAM_KINDS));
        entry.run      = 1'b0;
        entry.failed   = 1'b0;
        entry.credited = 1'b0;
        entry.records  = 0;
        entry.seen     = "";
        order.push_back(cases.size());
        cases.push_back(entry);
      end
      rotation += quota;
      order.shuffle();
      queue[cams[i]] = order;
    end
    tb_check(cases.size() == fault_target, $sformatf("%0d faults drawn, %0d wanted", cases.size(),
                                                     fault_target));
  endfunction

  function automatic int unsigned plan_digest();
    int unsigned digest;
    digest = 0;
    foreach (cases[i]) begin
      digest = digest * 16777619 ^ (cases[i].gidx << 24) ^ (cases[i].fault.kind << 19) ^
          (cases[i].fault.entry << 12) ^ (cases[i].fault.other << 5) ^ cases[i].fault.index;
    end
    return digest;
  endfunction

  // ==========================================================================
  // One session
  // ==========================================================================

  typedef struct {
    int unsigned collar;
    bit          cam;
    int unsigned first_bit;
    int unsigned last_bit;
  } popped_t;

  int unsigned sessions;
  int unsigned mask_now [NUM_CTRL];

  // Runs CAM-ML on the CAM collars of the mask, each holding the fault of
  // its case (taken < 0 for none), and checks the operations at the macros,
  // the results, the counters, every record against the model and the
  // content left behind. Returns the verdict field and the records popped.
  task automatic run_session(int unsigned ctrl, bit in_mask[], int taken[], string what,
                             output int unsigned verdict[], output popped_t popped[$]);
    cam_record_t owed [$];
    cam_record_t expected;
    int          owner [$];
    int unsigned mask;
    int unsigned bound;
    int unsigned gidx;
    int unsigned stored;
    int unsigned depth;
    logic [31:0] data;
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] want_low;
    logic [31:0] want_high;
    logic [31:0] want_result;
    cam_port     port;
    cam_word_t   word;
    bit          valid;
    bit          excused;
    int unsigned left_valid;
    longint      start;
    bit          done;
    popped_t     record;

    verdict = new[PER_CTRL];
    popped.delete();
    mask  = 0;
    bound = 0;
    for (int k = 0; k < int'(PER_CTRL); k++) begin
      gidx       = ctrl * PER_CTRL + k;
      verdict[k] = 0;
      if (!is_cam(gidx)) continue;
      port = ports[gidx];
      port.start(in_mask[k]);
      if (!in_mask[k]) continue;
      mask |= 1 << k;
      bound += cam_ml_cost(port.model.entries, port.model.width) + 32;
    end
    if (mask_now[ctrl] != mask) begin
      regs.write(ctrl_reg(ctrl, CTRL_MASK), mask);
      mask_now[ctrl] = mask;
    end

    start = cycle;
    regs.write({4'h0, HUB_RUN_START}, 32'(1) << ctrl);
    sessions++;
    wait_cycles(bound);
    done = 1'b0;
    while (!done) begin
      regs.read({4'h0, HUB_RUN_STATUS}, data);
      done = data[8+ctrl] && !data[ctrl];
      if (done) break;
      if (cycle - start > 4 * bound + 20000) begin
        tb_fail($sformatf("%s: session not done after %0d cycles, RUN_STATUS %h", what,
                          cycle - start, data));
        return;
      end
      wait_cycles(64);
    end
    tb_check(!data[16+ctrl], $sformatf("%s: session error, RUN_STATUS %h", what, data));

    // Operations at the macros, and the records they owe
    for (int k = 0; k < int'(PER_CTRL); k++) begin
      gidx = ctrl * PER_CTRL + k;
      if (!is_cam(gidx)) continue;
      port       = ports[gidx];
      port.watch = 1'b0;
      tb_check(port.errors == 0, $sformatf("%s: collar %0d, %0d wrong macro operations, first: %s",
                                           what, k, port.errors, port.first_error));
      tb_check(port.next == port.expected.size(),
               $sformatf("%s: collar %0d saw %0d of %0d CAM-ML operations", what, k, port.next,
                         port.expected.size()));
      foreach (port.records[r]) begin
        owed.push_back(port.records[r]);
        owner.push_back(k);
      end
    end

    // Results
    for (int k = 0; k < int'(PER_CTRL); k++) begin
      gidx = ctrl * PER_CTRL + k;
      regs.read(ctrl_reg(ctrl, CTRL_RESULT_BASE + 12'(4 * k)), data);
      verdict[k]  = data[2:0];
      want_result = '0;
      if (in_mask[k]) begin
        want_result[2:0] = ports[gidx].records.size() != 0 ? 3'(VERDICT_FAIL) : 3'(VERDICT_PASS);
      end
      tb_check(data[14:0] == want_result[14:0],
               $sformatf("%s: collar %0d RESULT %h, expected %h", what, k, data, want_result));
    end

    // Counters and records, in collar order
    stored = owed.size() < FIFO_DEPTH ? owed.size() : FIFO_DEPTH;
    regs.read(ctrl_reg(ctrl, CTRL_FAIL_COUNT), data);
    tb_check(data == owed.size(), $sformatf("%s: FAIL_COUNT %0d, expected %0d", what, data,
                                            owed.size()));
    regs.read(ctrl_reg(ctrl, CTRL_OVERFLOW_COUNT), data);
    tb_check(data == owed.size() - stored, $sformatf("%s: OVERFLOW_COUNT %0d, expected %0d", what,
                                                     data, owed.size() - stored));
    regs.read(ctrl_reg(ctrl, CTRL_FIFO_COUNT), data);
    tb_check(data == stored, $sformatf("%s: FIFO_COUNT %0d, expected %0d", what, data, stored));
    for (int r = 0; r < int'(stored); r++) begin
      regs.read(ctrl_reg(ctrl, CTRL_FIFO_POP), low);
      regs.read(ctrl_reg(ctrl, CTRL_FIFO_HIGH), high);
      if (!high[31]) begin
        tb_fail($sformatf("%s: FIFO empty after %0d of %0d records", what, r, stored));
        break;
      end
      record.collar    = high[11:8];
      record.cam       = high[29];
      record.first_bit = low[23:16];
      record.last_bit  = low[31:24];
      popped.push_back(record);
      expected  = owed[r];
      want_low  = {8'(expected.diff.last_bit), 8'(expected.diff.first_bit), 4'd0,
                   12'(expected.op.addr)};
      want_high = {1'b1, 1'b0, 1'b1, 3'b000, 3'(expected.op.bg), 4'(expected.op.run),
                   3'(expected.op.op), 4'(expected.op.element), 4'(owner[r]),
                   8'(expected.diff.bit_count)};
      tb_check(low == want_low && high == want_high,
               $sformatf("%s: record %0d is %h %h, expected %h %h (collar %0d, M%0d op %0d, word %0d, index %0d)",
                         what, r, low, high, want_low, want_high, owner[r],
                         expected.op.element + 1, expected.op.op, expected.op.run,
                         expected.op.addr));
    end
    regs.read(ctrl_reg(ctrl, CTRL_FIFO_COUNT), data);
    tb_check(data == 0, $sformatf("%s: %0d records left after the expected ones", what, data));

    // Content: CAM-ML leaves every entry invalid, except those its fault
    // keeps from being written or holds valid
    for (int k = 0; k < int'(PER_CTRL); k++) begin
      gidx = ctrl * PER_CTRL + k;
      if (!in_mask[k]) continue;
      port       = ports[gidx];
      depth      = port.model.entries;
      left_valid = 0;
      for (int e = 0; e < int'(depth); e++) begin
        port.model.peek(e, word, valid);
        excused = taken[k] >= 0 && cases[taken[k]].fault.names(e);
        if (valid && !excused) left_valid++;
      end
      tb_check(left_valid == 0, $sformatf("%s: collar %0d has %0d valid entries after CAM-ML",
                                          what, k, left_valid));
    end
  endtask

  // ==========================================================================
  // Fault sessions
  // ==========================================================================

  // Records of a collar are only seen when the collars before it in the
  // session leave room in the FIFO, so a collar behind a full FIFO takes a
  // shared fault, which needs the verdict alone.
  function automatic int pick(int unsigned gidx, bit shared_only);
    for (int i = 0; i < queue[gidx].size(); i++) begin
      int unsigned index;
      index = queue[gidx][i];
      if (!shared_only || cases[index].fault.shared()) begin
        queue[gidx].delete(i);
        return index;
      end
    end
    return -1;
  endfunction

  task automatic fault_thread(int unsigned ctrl);
    bit          in_mask [];
    int          taken   [];
    int unsigned verdict [];
    popped_t     popped  [$];
    cam_record_t predicted [$];
    int unsigned ahead;
    int unsigned gidx;
    int unsigned later;
    bit          any;
    string       what;
    cam_port     port;
    cam_model    twin;
    in_mask = new[PER_CTRL];
    taken   = new[PER_CTRL];
    forever begin
      any   = 1'b0;
      ahead = 0;
      what  = $sformatf("controller %0d session %0d:", ctrl, sessions);
      for (int k = 0; k < int'(PER_CTRL); k++) begin
        gidx       = ctrl * PER_CTRL + k;
        in_mask[k] = 1'b0;
        taken[k]   = -1;
        if (!is_cam(gidx)) continue;
        port = ports[gidx];
        port.model.clear_faults();
        port.model.randomize_contents();
        taken[k] = pick(gidx, ahead >= FIFO_DEPTH);
        if (taken[k] < 0) continue;
        port.model.add_fault(cases[taken[k]].fault);
        in_mask[k] = 1'b1;
        any        = 1'b1;
        what       = $sformatf("%s collar %0d %s", what, k, cases[taken[k]].fault.describe());
        later      = 0;
        for (int j = k + 1; j < int'(PER_CTRL); j++) later += is_cam(ctrl * PER_CTRL + j);
        if (later != 0) begin
          twin = port.model.copy();
          cam_ml_run(twin, predicted);
          ahead += predicted.size();
        end
      end
      if (!any) break;
      run_session(ctrl, in_mask, taken, what, verdict, popped);
      for (int k = 0; k < int'(PER_CTRL); k++) begin
        cam_case_t item;
        if (taken[k] < 0) continue;
        item         = cases[taken[k]];
        item.run     = 1'b1;
        item.failed  = verdict[k] == VERDICT_FAIL;
        item.records = 0;
        item.seen    = "";
        foreach (popped[r]) begin
          if (popped[r].collar != k || !popped[r].cam) continue;
          item.records++;
          if (item.seen == "")
            item.seen = $sformatf("first record bits %0d to %0d", popped[r].first_bit,
                                  popped[r].last_bit);
          if ((popped[r].first_bit < ports[ctrl*PER_CTRL+k].model.entries &&
               item.fault.names(popped[r].first_bit)) ||
              (popped[r].last_bit < ports[ctrl*PER_CTRL+k].model.entries &&
               item.fault.names(popped[r].last_bit)))
            item.credited = 1'b1;
        end
        if (item.fault.shared()) item.credited = item.failed;
        cases[taken[k]] = item;
        ports[ctrl*PER_CTRL+k].model.clear_faults();
      end
    end
  endtask

  int unsigned clean_passes [NUM_CTRL];
  int unsigned clean_cams   [NUM_CTRL];

  // Every CAM collar of the controller with no fault must pass
  task automatic clean_session(int unsigned ctrl, string when);
    bit          in_mask [];
    int          taken   [];
    int unsigned verdict [];
    popped_t     popped  [$];
    int unsigned gidx;
    in_mask = new[PER_CTRL];
    taken   = new[PER_CTRL];
    for (int k = 0; k < int'(PER_CTRL); k++) begin
      gidx       = ctrl * PER_CTRL + k;
      in_mask[k] = is_cam(gidx);
      taken[k]   = -1;
      if (!in_mask[k]) continue;
      ports[gidx].model.clear_faults();
      ports[gidx].model.randomize_contents();
    end
    if (clean_cams[ctrl] == 0) return;
    run_session(ctrl, in_mask, taken, $sformatf("controller %0d fault-free session %s", ctrl, when),
                verdict, popped);
    for (int k = 0; k < int'(PER_CTRL); k++) begin
      if (in_mask[k] && verdict[k] == VERDICT_PASS) clean_passes[ctrl]++;
    end
  endtask

  task automatic campaign();
    int unsigned drawn    [CAM_KINDS];
    int unsigned failed   [CAM_KINDS];
    int unsigned found    [CAM_KINDS];
    int unsigned per_collar_found [N];
    int unsigned per_collar_drawn [N];
    int unsigned detected;
    int unsigned misses;
    int unsigned not_run;
    longint      start;

    for (int c = 0; c < int'(NUM_CTRL); c++) begin
      clean_passes[c] = 0;
      clean_cams[c]   = 0;
      for (int k = 0; k < int'(PER_CTRL); k++) clean_cams[c] += is_cam(c * PER_CTRL + k);
    end
    start = cycle;
    for (int c = 0; c < int'(NUM_CTRL); c++) begin
      fork
        automatic int unsigned ctrl = c;
        begin
          clean_session(ctrl, "before the faults");
          fault_thread(ctrl);
          clean_session(ctrl, "after the faults");
        end
      join_none
    end
    wait fork;

    // Tally in plan order
    foreach (drawn[i]) begin
      drawn[i]  = 0;
      failed[i] = 0;
      found[i]  = 0;
    end
    foreach (per_collar_found[g]) begin
      per_collar_found[g] = 0;
      per_collar_drawn[g] = 0;
    end
    detected = 0;
    misses   = 0;
    not_run  = 0;
    foreach (cases[i]) begin
      cam_fault_kind_e kind;
      kind = cases[i].fault.kind;
      drawn[kind]++;
      per_collar_drawn[cases[i].gidx]++;
      if (cases[i].failed) failed[kind]++;
      if (!cases[i].run) not_run++;
      if (cases[i].credited) begin
        found[kind]++;
        detected++;
        per_collar_found[cases[i].gidx]++;
      end else begin
        misses++;
        $display("INFO: miss: collar %0d %s: %s", cases[i].gidx, cases[i].fault.describe(),
                 !cases[i].run ? "never run" :
                 !cases[i].failed ? "collar passed" :
                 cases[i].fault.shared() ? "collar failed" :
                 $sformatf("%0d records of the collar name none of its entries, %s",
                           cases[i].records, cases[i].seen));
      end
    end
    $display("INFO:   class              drawn  failed  credited");
    for (int i = 0; i < int'(CAM_KINDS); i++) begin
      $display("INFO:   %s %6d %7d %9d", padded(cam_kind_name(cam_fault_kind_e'(i)), 17),
               drawn[i], failed[i], found[i]);
    end
    $display("INFO:   collar  entries  width  SL  faults  detected");
    for (int g = 0; g < int'(N); g++) begin
      if (per_collar_drawn[g] == 0) continue;
      $display("INFO:   %6d %8d %6d %3d %7d %9d", g, CFG.collar[g].depth, CFG.collar[g].width,
               CFG.collar[g].latency, per_collar_drawn[g], per_collar_found[g]);
    end
    for (int c = 0; c < int'(NUM_CTRL); c++) begin
      if (clean_cams[c] == 0) continue;
      $display("INFO: controller %0d: %0d of %0d fault-free CAM collar runs passed", c,
               clean_passes[c], 2 * clean_cams[c]);
      tb_check(clean_passes[c] == 2 * clean_cams[c],
               $sformatf("controller %0d: %0d of %0d fault-free CAM collar runs passed", c,
                         clean_passes[c], 2 * clean_cams[c]));
    end
    $display("INFO: %0d misses, %0d faults never run, %0d sessions, %0d clk cycles", misses,
             not_run, sessions, cycle - start);
    $display("CAM fault detection: %0d of %0d drawn faults detected (%0.2f%%), target 99%%",
             detected, cases.size(), 100.0 * detected / (cases.size() == 0 ? 1 : cases.size()));
    tb_check(cases.size() == fault_target && not_run == 0,
             $sformatf("%0d faults planned, %0d drawn, %0d never run", fault_target, cases.size(),
                       not_run));
    tb_check(cases.size() != 0 && 100 * detected >= 99 * fault_target,
             $sformatf("CAM fault detection %0d of %0d is below 99%%", detected, fault_target));
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    cam_model model;

    rst_n   = 1'b1;
    cycle   = 0;
    apb.req = '0;
    if (!$value$plusargs("faults=%d", fault_target)) fault_target = 1000;

    for (int g = 0; g < int'(N); g++) begin
      if (!is_cam(g)) continue;
      model    = new(int'(CFG.collar[g].depth), int'(CFG.collar[g].width));
      ports[g] = new(model);
      model.randomize_contents();
    end
    draw_plan();
    $display("INFO: CAM fault plan of %0d faults, digest %h", cases.size(), plan_digest());

    apb_port = new(apb);
    regs     = new(apb_port);
    #0.5 rst_n = 1'b0;
    wait_cycles(20);
    @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < 200000 && repair_ready !== 1'b1; i++) @(posedge clk);
    tb_check(repair_ready === 1'b1, "repair_ready_o not raised after reset");
    regs.lock(8'(~0));
    for (int c = 0; c < int'(NUM_CTRL); c++) mask_now[c] = (1 << PER_CTRL) - 1;

    if (tb_errors == 0) campaign();

    if (tb_errors == 0) $display("PASS: CAM fault detection");
    else begin
      $display("FAIL: CAM fault detection with %0d errors", tb_errors);
      $error("CAM fault detection failed");
    end
    $finish;
  end

endmodule
