// ============================================================================
// tb_rom_fault.sv : ROM fault detection and table content check
// ============================================================================

`timescale 1ns / 1ps

`ifndef SNO_TOP_CFG
`define SNO_TOP_CFG SNO_CFG_ROM
`endif

module tb_rom_fault;
  import sno_pkg::*;
  import rom_fault_pkg::*;

  localparam sno_cfg_t CFG = `SNO_TOP_CFG;
  localparam int unsigned NUM_CTRL = int'(CFG.num_ctrl);
  localparam int unsigned PER_CTRL = int'(CFG.collars_per_ctrl);
  localparam int unsigned N = NUM_CTRL * PER_CTRL;
  localparam int unsigned M = misr_width(CFG);
  localparam int unsigned DEEP_WORDS = 4096;

  // ==========================================================================
  // Clocks, resets and pins
  // ==========================================================================

  localparam int unsigned NUM_MEM = mem_slots(CFG);

  logic                       clk;
  logic                       rst_n;
  sno_otp_req_t               otp_req;
  sno_otp_rsp_t               otp_rsp;
  logic                       irq;
  logic                       busy;
  logic                       error;
  logic                       repair_ready;
  logic                       tdo;
  logic                       tdo_en;
  sno_fn_req_t  [NUM_MEM-1:0] fn_req;
  sno_fn_rsp_t  [NUM_MEM-1:0] fn_rsp;
  logic         [      N-1:0] quiesce_req;
  logic         [      N-1:0] quiesce_ack;
  sno_mem_req_t [NUM_MEM-1:0] mem_req;
  sno_mem_rsp_t [NUM_MEM-1:0] mem_rsp;
  longint                     cycle;

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  tb_apb_if apb (.clk(clk));

  assign fn_req = '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) quiesce_ack <= '0;
    else quiesce_ack <= quiesce_req;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Design, memories and OTP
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
      .fn_req_i      (fn_req),
      .fn_rsp_o      (fn_rsp),
      .quiesce_req_o (quiesce_req),
      .quiesce_ack_i (quiesce_ack),
      .mem_req_o     (mem_req),
      .mem_rsp_i     (mem_rsp)
  );

  for (genvar g = 0; g < N; g++) begin : g_collar
    localparam int unsigned SLOT = slot_of(CFG, g);

    rom_fault_macro #(
        .CFG (CFG),
        .GIDX(g)
    ) u_macro (
        .clk  (clk),
        .rst_n(rst_n),
        .req  (mem_req[SLOT]),
        .rsp  (mem_rsp[SLOT])
    );
  end

  // The bench models RAM and ROM macros only
  if (cam_slots(CFG) != 0) begin : g_no_cam
    $fatal(1, "the build has CAM collars, which this bench does not model");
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

  typedef logic [32*SIG_WORDS-1:0] sig_words_t;

  // Bits at and above M must read zero
  task automatic read_signature(int unsigned ctrl, logic [11:0] base, output sig_t value);
    logic [31:0] data;
    sig_words_t  words;
    for (int w = 0; w < int'(SIG_WORDS); w++) begin
      regs.read(ctrl_reg(ctrl, base + 12'(4 * w)), data);
      words[32*w+:32] = data;
    end
    tb_check((words >> M) == '0, $sformatf("signature at %h has bits set at or above M: %h", base,
                                           words));
    value = sig_t'(words);
  endtask

  function automatic string padded(string text, int unsigned width);
    while (text.len() < int'(width)) text = {text, " "};
    return text;
  endfunction

  function automatic string sig_text(sig_t value);
    return $sformatf("%0h", value);
  endfunction

  // ==========================================================================
  // Images and the model check
  // ==========================================================================

  string image_dir;
  logic [DATA_W-1:0] image_words[MAX_DEPTH];

  // The image must give exactly depth words, none wider than the collar
  task automatic load_image(int unsigned gidx);
    rom_memory mem;
    string     file;
    int        handle;
    int        bad;
    mem  = memories[gidx];
    file = $sformatf("%s/rom_d%0d_w%0d.hex", image_dir, mem.geo.depth, mem.geo.width);
    handle = $fopen(file, "r");
    if (handle == 0) begin
      tb_fail($sformatf("collar %0d: ROM image %s cannot be opened", gidx, file));
      return;
    end
    $fclose(handle);
    foreach (image_words[i]) image_words[i] = 'x;
    $readmemh(file, image_words, 0, mem.geo.depth - 1);
    bad = -1;
    for (int i = 0; i < int'(mem.geo.depth); i++) begin
      if ($isunknown(image_words[i]) || (image_words[i] & ~mem.geo.width_mask) != '0) begin
        bad = i;
        break;
      end
      mem.words[i] = image_words[i];
    end
    tb_check(bad < 0, $sformatf("collar %0d: %s has no valid word at address %0d", gidx, file, bad));
  endtask

  // The model's signature of every image must be the constant of the build,
  // both from the words directly and through the fault-free read model
  task automatic model_check();
    sig_t direct;
    sig_t passed;
    bit   changed;
    int   roms;
    roms = 0;
    for (int g = 0; g < int'(N); g++) begin
      if (!memories[g].geo.is_rom()) continue;
      roms++;
      direct = memories[g].content_signature(M);
      memories[g].pass_model(M, passed, changed);
      $display("INFO: model check, collar %0d ROM %0dx%0d: signature %s, build constant %s", g,
               memories[g].geo.depth, memories[g].geo.width, sig_text(direct),
               sig_text(CFG.collar[g].rom_signature));
      tb_check(direct == sig_t'(CFG.collar[g].rom_signature),
               $sformatf("model check: collar %0d image signature %s differs from the build constant %s",
                         g, sig_text(direct), sig_text(CFG.collar[g].rom_signature)));
      tb_check(passed == direct && !changed,
               $sformatf("model check: collar %0d fault-free pass model gives %s, words give %s", g,
                         sig_text(passed), sig_text(direct)));
    end
    tb_check(roms != 0, "model check: the build has no ROM collar");
  endtask

  // Layout: every address and bit reaches one physical cell and back
  task automatic layout_check(int unsigned gidx);
    rom_geometry geo;
    int unsigned bit_index;
    int unsigned position;
    int unsigned errors;
    bit          seen[];
    geo    = memories[gidx].geo;
    errors = 0;
    seen   = new[geo.rows * geo.columns];
    for (int unsigned addr = 0; addr < geo.depth; addr++) begin
      if (geo.address(geo.row_of(addr), geo.position_of(addr)) != addr) errors++;
      for (int unsigned b = 0; b < geo.width; b++) begin
        int unsigned line;
        line = geo.column(b, geo.position_of(addr));
        geo.line_of(line, bit_index, position);
        if (bit_index != b || position != geo.position_of(addr)) errors++;
        if (seen[geo.row_of(addr)*geo.columns+line]) errors++;
        seen[geo.row_of(addr)*geo.columns+line] = 1'b1;
      end
    end
    tb_check(errors == 0, $sformatf("model check: collar %0d layout has %0d mapping errors", gidx,
                                    errors));
  endtask

  // Faults of each class may change only the reads and bits that their
  // lines reach, and a wrong cell changes exactly its two reads in one bit
  task automatic fault_model_check(int unsigned gidx, int unsigned per_kind);
    rom_memory   mem;
    rom_geometry geo;
    rom_fault    fault;
    word_t       latch;
    word_t       data;
    word_t       diff;
    int unsigned addr;
    int unsigned row;
    int unsigned position;
    int unsigned bit_index;
    int unsigned line_position;
    int unsigned other_bit;
    int unsigned other_position;
    int unsigned changed_reads;
    int unsigned stray;
    int unsigned cell_errors;
    int unsigned selected;
    mem         = memories[gidx];
    geo         = mem.geo;
    stray       = 0;
    cell_errors = 0;
    for (int kind = 0; kind < int'(ROM_KINDS); kind++) begin
      for (int unsigned i = 0; i < per_kind; i++) begin
        fault     = rom_fault::draw(geo, rom_kind_e'(kind));
        mem.fault = fault;
        latch     = '0;
        changed_reads = 0;
        geo.line_of(fault.line, bit_index, line_position);
        geo.line_of(fault.other, other_bit, other_position);
        for (int unsigned k = 0; k < 2 * geo.depth; k++) begin
          addr     = k < geo.depth ? k : 2 * geo.depth - 1 - k;
          data     = mem.faulty_read(addr, latch);
          diff     = data ^ mem.words[addr];
          row      = geo.row_of(addr);
          position = geo.position_of(addr);
          selected = fault.column_select ? position : row;
          if (diff == '0) continue;
          changed_reads++;
          case (fault.kind)
            ROM_CELL: begin
              if (row != fault.row || position != line_position || diff != word_t'(1) << bit_index)
                stray++;
            end
            ROM_BRIDGE_AND, ROM_BRIDGE_OR: begin
              if (!((position == line_position && diff == word_t'(1) << bit_index) ||
                    (position == other_position && diff == word_t'(1) << other_bit) ||
                    (position == line_position && position == other_position &&
                     diff == ((word_t'(1) << bit_index) | (word_t'(1) << other_bit)))))
                stray++;
            end
            ROM_OPEN: if (position != line_position || diff != word_t'(1) << bit_index) stray++;
            ROM_AF_SHARED: if (selected != fault.line && selected != fault.other) stray++;
            default: if (selected != fault.line) stray++;
          endcase
        end
        if (fault.kind == ROM_CELL && changed_reads != 2) cell_errors++;
      end
    end
    mem.fault = null;
    tb_check(stray == 0 && cell_errors == 0,
             $sformatf("model check: collar %0d, %0d reads changed outside their fault's lines, %0d wrong cells not read twice",
                       gidx, stray, cell_errors));
    $display("INFO: model check, collar %0d: %0d faults of each class change only the reads their lines reach",
             gidx, per_kind);
  endtask

  // ==========================================================================
  // One session
  // ==========================================================================

  int unsigned sessions;
  int unsigned mask_now[NUM_CTRL];

  // Expected outcome of one collar of a session
  typedef struct {
    bit   in_mask;
    bit   fail;
    sig_t seen;
    sig_t expected;
  } collar_plan_t;

  // Runs one session on a controller and checks every register and record
  // that the signature passes leave. Returns the verdict field per collar.
  task automatic run_session(int unsigned ctrl, collar_plan_t plan[], bit transparent,
                             string what, output int unsigned verdict[]);
    int unsigned mask;
    int unsigned bound;
    int unsigned fails;
    int          last;
    int          first_fail;
    int unsigned gidx;
    int unsigned depth;
    logic [31:0] data;
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] expected_high;
    logic [31:0] expected_result;
    sig_t        value;
    longint      start;
    bit          done;
    rom_memory   mem;

    verdict    = new[PER_CTRL];
    mask       = 0;
    bound      = 0;
    fails      = 0;
    last       = -1;
    first_fail = -1;
    for (int k = 0; k < int'(PER_CTRL); k++) begin
      gidx = ctrl * PER_CTRL + k;
      memories[gidx].start_watch();
      verdict[k] = 0;
      if (!plan[k].in_mask) continue;
      mask |= 1 << k;
      bound += 2 * memories[gidx].geo.depth + 32 * int'(CFG.collar[gidx].latency);
      last = k;
      if (plan[k].fail) begin
        fails++;
        if (first_fail < 0) first_fail = k;
      end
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

    // Reads at the macros
    for (int k = 0; k < int'(PER_CTRL); k++) begin
      mem         = memories[ctrl*PER_CTRL+k];
      mem.watch   = 1'b0;
      depth       = mem.geo.depth;
      tb_check(mem.order_errors == 0,
               $sformatf("%s: collar %0d, %0d wrong macro operations, first: %s", what, k,
                         mem.order_errors, mem.first_error));
      tb_check(mem.reads == (plan[k].in_mask ? 2 * depth : 0),
               $sformatf("%s: collar %0d saw %0d reads, expected %0d", what, k, mem.reads,
                         plan[k].in_mask ? 2 * depth : 0));
    end

    // Results
    for (int k = 0; k < int'(PER_CTRL); k++) begin
      regs.read(ctrl_reg(ctrl, CTRL_RESULT_BASE + 12'(4 * k)), data);
      verdict[k] = data[2:0];
      expected_result = '0;
      if (plan[k].in_mask) begin
        expected_result[2:0] = plan[k].fail ? 3'(VERDICT_FAIL) : 3'(VERDICT_PASS);
        expected_result[13]  = transparent;
        expected_result[14]  = transparent;
      end
      // held of a transparent result compares the repair entry, which is not
      // what this bench measures
      tb_check((data[14:0] & (transparent ? 15'h6FFF : 15'h7FFF)) == expected_result[14:0],
               $sformatf("%s: collar %0d RESULT %h, expected %h", what, k, data, expected_result));
    end

    // Counters and records
    regs.read(ctrl_reg(ctrl, CTRL_FAIL_COUNT), data);
    tb_check(data == fails, $sformatf("%s: FAIL_COUNT %0d, expected %0d", what, data, fails));
    regs.read(ctrl_reg(ctrl, CTRL_OVERFLOW_COUNT), data);
    tb_check(data == 0, $sformatf("%s: OVERFLOW_COUNT %0d", what, data));
    regs.read(ctrl_reg(ctrl, CTRL_FIFO_COUNT), data);
    tb_check(data == fails, $sformatf("%s: FIFO_COUNT %0d, expected %0d", what, data, fails));
    for (int k = 0; k < int'(PER_CTRL); k++) begin
      if (!plan[k].in_mask || !plan[k].fail) continue;
      regs.read(ctrl_reg(ctrl, CTRL_FIFO_POP), low);
      regs.read(ctrl_reg(ctrl, CTRL_FIFO_HIGH), high);
      expected_high = 32'h9000_0000 | (32'(k) << 8);
      tb_check(low == 0 && high == expected_high,
               $sformatf("%s: record %h %h, expected %h %h", what, low, high, 32'h0,
                         expected_high));
    end
    regs.read(ctrl_reg(ctrl, CTRL_FIFO_COUNT), data);
    tb_check(data == 0, $sformatf("%s: %0d records left after the expected ones", what, data));

    // Last signature compared, and the first mismatch
    if (last >= 0) begin
      regs.read(ctrl_reg(ctrl, CTRL_SIG_LAST_INFO), data);
      tb_check(data[11:0] == {4'd0, 4'(last), 2'b0, plan[last].fail, 1'b1},
               $sformatf("%s: SIG_LAST_INFO %h, expected collar %0d mismatch %0d", what, data,
                         last, plan[last].fail));
      read_signature(ctrl, CTRL_SIG_LAST_BASE, value);
      tb_check(value == plan[last].seen,
               $sformatf("%s: SIG_LAST %s, model %s", what, sig_text(value),
                         sig_text(plan[last].seen)));
    end
    if (first_fail >= 0) begin
      regs.read(ctrl_reg(ctrl, CTRL_SIG_INFO), data);
      tb_check(data[23:0] == {8'(M), 1'b0, 3'd0, 4'd0, 4'(first_fail), 3'b0, 1'b1},
               $sformatf("%s: SIG_INFO %h, expected collar %0d", what, data, first_fail));
      read_signature(ctrl, CTRL_SIG_SEEN_BASE, value);
      tb_check(value == plan[first_fail].seen,
               $sformatf("%s: SIG_SEEN %s, model %s", what, sig_text(value),
                         sig_text(plan[first_fail].seen)));
      read_signature(ctrl, CTRL_SIG_PRED_BASE, value);
      tb_check(value == plan[first_fail].expected,
               $sformatf("%s: SIG_PRED %s, expected %s", what, sig_text(value),
                         sig_text(plan[first_fail].expected)));
    end
  endtask

  // ==========================================================================
  // ROM fault plan
  // ==========================================================================

  typedef struct {
    int unsigned gidx;
    rom_fault    fault;
    bit          changed;
    bit          aliased;
    bit          detected;
    sig_t        seen;
  } rom_case_t;

  rom_case_t   cases [$];
  int unsigned queue [N][$];
  int unsigned fault_target;
  int unsigned deep_target;

  // Faults drawn before the first clock edge. The collars under DEEP_WORDS
  // share the faults that the deep ones do not take, and each collar deals
  // the classes in turn, so every class is spread over every collar.
  function automatic void draw_plan();
    int unsigned short_roms [$];
    int unsigned deep_roms  [$];
    int unsigned quota      [N];
    int unsigned dealt;
    int unsigned rotation;
    rom_case_t   entry;
    int unsigned order      [$];
    for (int g = 0; g < int'(N); g++) begin
      quota[g] = 0;
      if (!memories[g].geo.is_rom()) continue;
      if (memories[g].geo.depth > DEEP_WORDS) deep_roms.push_back(g);
      else short_roms.push_back(g);
    end
    if (deep_roms.size() == 0) deep_target = 0;
    if (deep_target > fault_target) deep_target = fault_target;
    foreach (deep_roms[i]) quota[deep_roms[i]] = (deep_target + i) / deep_roms.size();
    foreach (short_roms[i]) begin
      quota[short_roms[i]] = (fault_target - deep_target + i) / short_roms.size();
    end
    rotation = 0;
    for (int g = 0; g < int'(N); g++) begin
      order.delete();
      for (int j = 0; j < int'(quota[g]); j++) begin
        entry.gidx     = g;
        entry.fault    = rom_fault::draw(memories[g].geo, rom_kind_e'((rotation + j) % ROM_KINDS));
        entry.changed  = 1'b0;
        entry.aliased  = 1'b0;
        entry.detected = 1'b0;
        entry.seen     = '0;
        order.push_back(cases.size());
        cases.push_back(entry);
      end
      rotation += quota[g];
      order.shuffle();
      queue[g] = order;
    end
    dealt = 0;
    foreach (quota[g]) dealt += quota[g];
    tb_check(dealt == fault_target, $sformatf("%0d faults drawn, %0d wanted", dealt, fault_target));
  endfunction

  function automatic int unsigned plan_digest();
    int unsigned digest;
    digest = 0;
    foreach (cases[i]) begin
      digest = digest * 16777619 ^ (cases[i].gidx << 24) ^ (cases[i].fault.kind << 20) ^
          (cases[i].fault.line << 8) ^ cases[i].fault.row ^ (cases[i].fault.other << 12) ^
          (cases[i].fault.column_select << 30) ^ (cases[i].fault.wired_or << 31);
    end
    return digest;
  endfunction

  // ==========================================================================
  // ROM fault sessions
  // ==========================================================================

  // A session holds the next fault of every ROM collar of the controller
  // that still has one, so each collar carries at most one fault
  task automatic rom_thread(int unsigned ctrl);
    collar_plan_t plan    [];
    int          taken    [];
    int unsigned verdict  [];
    int unsigned gidx;
    bit          any;
    string       what;
    rom_memory   mem;
    plan  = new[PER_CTRL];
    taken = new[PER_CTRL];
    forever begin
      any  = 1'b0;
      what = $sformatf("controller %0d session %0d:", ctrl, sessions);
      for (int k = 0; k < int'(PER_CTRL); k++) begin
        gidx          = ctrl * PER_CTRL + k;
        mem           = memories[gidx];
        taken[k]      = -1;
        plan[k]       = '{default: '0};
        mem.fault     = null;
        if (queue[gidx].size() == 0) continue;
        taken[k]         = queue[gidx].pop_front();
        mem.fault        = cases[taken[k]].fault;
        plan[k].in_mask  = 1'b1;
        plan[k].expected = sig_t'(CFG.collar[gidx].rom_signature);
        mem.pass_model(M, plan[k].seen, cases[taken[k]].changed);
        plan[k].fail = plan[k].seen != plan[k].expected;
        cases[taken[k]].seen    = plan[k].seen;
        cases[taken[k]].aliased = cases[taken[k]].changed && !plan[k].fail;
        what = $sformatf("%s collar %0d %s", what, k, mem.fault.describe());
        any = 1'b1;
      end
      if (!any) break;
      run_session(ctrl, plan, 1'b0, what, verdict);
      for (int k = 0; k < int'(PER_CTRL); k++) begin
        if (taken[k] < 0) continue;
        cases[taken[k]].detected = cases[taken[k]].changed && verdict[k] == VERDICT_FAIL;
        memories[ctrl*PER_CTRL+k].fault = null;
      end
    end
  endtask

  int unsigned clean_sessions;
  int unsigned clean_passes [NUM_CTRL];

  // Every ROM collar of the controller with no fault must pass
  task automatic clean_rom_session(int unsigned ctrl, string when);
    collar_plan_t plan    [];
    int unsigned  verdict [];
    int unsigned  gidx;
    bit           any;
    plan = new[PER_CTRL];
    any  = 1'b0;
    for (int k = 0; k < int'(PER_CTRL); k++) begin
      gidx    = ctrl * PER_CTRL + k;
      plan[k] = '{default: '0};
      memories[gidx].fault = null;
      if (!memories[gidx].geo.is_rom()) continue;
      plan[k].in_mask  = 1'b1;
      plan[k].expected = sig_t'(CFG.collar[gidx].rom_signature);
      plan[k].seen     = memories[gidx].content_signature(M);
      any              = 1'b1;
    end
    if (!any) return;
    run_session(ctrl, plan, 1'b0, $sformatf("controller %0d fault-free ROM session %s", ctrl, when),
                verdict);
    clean_sessions++;
    for (int k = 0; k < int'(PER_CTRL); k++) begin
      if (plan[k].in_mask && verdict[k] == VERDICT_PASS) clean_passes[ctrl]++;
    end
  endtask

  task automatic rom_campaign();
    int unsigned drawn   [ROM_KINDS];
    int unsigned changed [ROM_KINDS];
    int unsigned found   [ROM_KINDS];
    int unsigned aliased [ROM_KINDS];
    int unsigned per_collar_found [N];
    int unsigned per_collar_drawn [N];
    int unsigned detected;
    int unsigned unchanged;
    int unsigned alias_count;
    int unsigned misses;
    int unsigned roms_per_ctrl [NUM_CTRL];
    longint      start;

    for (int c = 0; c < int'(NUM_CTRL); c++) begin
      roms_per_ctrl[c] = 0;
      clean_passes[c]  = 0;
      for (int k = 0; k < int'(PER_CTRL); k++) begin
        if (memories[c*PER_CTRL+k].geo.is_rom()) roms_per_ctrl[c]++;
      end
    end
    start = cycle;
    for (int c = 0; c < int'(NUM_CTRL); c++) begin
      fork
        automatic int unsigned ctrl = c;
        begin
          clean_rom_session(ctrl, "before the faults");
          rom_thread(ctrl);
          clean_rom_session(ctrl, "after the faults");
        end
      join_none
    end
    wait fork;

    // Tally in plan order
    foreach (drawn[i]) begin
      drawn[i]   = 0;
      changed[i] = 0;
      found[i]   = 0;
      aliased[i] = 0;
    end
    foreach (per_collar_found[g]) begin
      per_collar_found[g] = 0;
      per_collar_drawn[g] = 0;
    end
    detected    = 0;
    unchanged   = 0;
    alias_count = 0;
    misses      = 0;
    foreach (cases[i]) begin
      rom_kind_e kind;
      kind = cases[i].fault.kind;
      drawn[kind]++;
      per_collar_drawn[cases[i].gidx]++;
      if (cases[i].changed) changed[kind]++;
      else unchanged++;
      if (cases[i].aliased) begin
        aliased[kind]++;
        alias_count++;
      end
      if (cases[i].detected) begin
        found[kind]++;
        detected++;
        per_collar_found[cases[i].gidx]++;
      end else if (cases[i].changed) begin
        misses++;
        $display("INFO: miss: collar %0d %s, %s, model signature %s", cases[i].gidx,
                 cases[i].fault.describe(), cases[i].aliased ? "aliased" : "not reported",
                 sig_text(cases[i].seen));
      end else begin
        $display("INFO: not sensitized: collar %0d %s", cases[i].gidx, cases[i].fault.describe());
      end
    end
    $display("INFO:   class            drawn  changed  detected  aliased");
    for (int i = 0; i < int'(ROM_KINDS); i++) begin
      $display("INFO:   %s %6d %8d %9d %8d", padded(rom_kind_name(rom_kind_e'(i)), 15), drawn[i],
               changed[i], found[i], aliased[i]);
    end
    $display("INFO:   collar  depth  width  faults  detected");
    for (int g = 0; g < int'(N); g++) begin
      if (per_collar_drawn[g] == 0) continue;
      $display("INFO:   %6d %6d %6d %7d %9d", g, CFG.collar[g].depth, CFG.collar[g].width,
               per_collar_drawn[g], per_collar_found[g]);
    end
    $display("INFO: %0d misses, %0d of them aliased, %0d faults changed no read", misses,
             alias_count, unchanged);
    for (int c = 0; c < int'(NUM_CTRL); c++) begin
      $display("INFO: controller %0d: %0d of %0d fault-free ROM collar passes", c, clean_passes[c],
               2 * roms_per_ctrl[c]);
      tb_check(clean_passes[c] == 2 * roms_per_ctrl[c],
               $sformatf("controller %0d: %0d of %0d fault-free ROM collars passed", c,
                         clean_passes[c], 2 * roms_per_ctrl[c]));
    end
    $display("INFO: %0d sessions, %0d of them fault-free, %0d clk cycles", sessions, clean_sessions,
             cycle - start);
    $display("ROM fault detection: %0d of %0d drawn faults detected (%0.2f%%)", detected,
             cases.size(), 100.0 * detected / (cases.size() == 0 ? 1 : cases.size()));
    tb_check(cases.size() == fault_target,
             $sformatf("%0d faults run, %0d planned", cases.size(), fault_target));
    tb_check(cases.size() != 0 && 100 * detected >= 99 * fault_target,
             $sformatf("ROM fault detection %0d of %0d is below 99%%", detected, fault_target));
  endtask

  // ==========================================================================
  // Content check
  // ==========================================================================

  // A loaded table is checked by transparent sessions of one SIGNATURE pair.
  // Each session first corrupts one word in one to all of its bits, and the
  // word is restored once the session is checked.
  typedef struct {
    int unsigned addr;
    word_t       flip;
  } corruption_t;

  corruption_t corruptions [$];
  int unsigned content_target;
  int          content_gidx;

  function automatic void draw_corruptions();
    corruption_t entry;
    rom_geometry geo;
    int unsigned count;
    int unsigned bits [$];
    content_gidx = -1;
    if (!$value$plusargs("content_collar=%d", content_gidx)) begin
      for (int g = 0; g < int'(N) && content_gidx < 0; g++) begin
        if (CFG.collar[g].port_type == PORT_2P) content_gidx = g;
      end
    end
    if (content_gidx < 0 || content_gidx >= int'(N) || memories[content_gidx].geo.is_rom()) begin
      tb_fail($sformatf("content check: collar %0d is not a RAM collar of the build", content_gidx));
      content_gidx = -1;
      return;
    end
    geo = memories[content_gidx].geo;
    memories[content_gidx].randomize_contents();
    for (int i = 0; i < int'(content_target); i++) begin
      entry.addr = $urandom_range(geo.depth - 1);
      count      = $urandom_range(geo.width, 1);
      bits.delete();
      for (int b = 0; b < int'(geo.width); b++) bits.push_back(b);
      bits.shuffle();
      entry.flip = '0;
      for (int b = 0; b < int'(count); b++) entry.flip[bits[b]] = 1'b1;
      corruptions.push_back(entry);
    end
  endfunction

  task automatic write_expect(int unsigned ctrl, int unsigned local_index, sig_t value);
    logic [11:0] base;
    sig_words_t  words;
    base  = CTRL_SIG_EXPECT_BASE + 12'(SIG_EXPECT_STRIDE * local_index);
    words = sig_words_t'(value);
    for (int w = 0; w < int'(SIG_WORDS); w++) begin
      regs.write(ctrl_reg(ctrl, base + 12'(4 * w)), words[32*w+:32]);
      regs.read_check(ctrl_reg(ctrl, base + 12'(4 * w)), words[32*w+:32],
                      $sformatf("SIG_EXPECT[%0d] word %0d", local_index, w));
    end
    regs.write(ctrl_reg(ctrl, base + 12'(4 * SIG_EXPECT_VALID_WORD)), 32'h1);
    regs.read_check(ctrl_reg(ctrl, base + 12'(4 * SIG_EXPECT_VALID_WORD)), 32'h1,
                    $sformatf("SIG_EXPECT[%0d] valid", local_index));
  endtask

  task automatic content_check();
    collar_plan_t plan    [];
    int unsigned  verdict [];
    int unsigned  ctrl;
    int unsigned  local_index;
    int unsigned  failed;
    int unsigned  model_equal;
    int unsigned  clean_passed;
    sig_t         table_sig;
    sig_t         seen;
    bit           changed;
    rom_memory    mem;
    word_t        kept;
    longint       start;
    string        what;

    if (content_gidx < 0) return;
    ctrl        = content_gidx / PER_CTRL;
    local_index = content_gidx % PER_CTRL;
    mem         = memories[content_gidx];
    table_sig   = mem.content_signature(M);
    $display("INFO: content check on collar %0d (controller %0d collar %0d, %0dx%0d), table signature %s",
             content_gidx, ctrl, local_index, mem.geo.depth, mem.geo.width, sig_text(table_sig));

    regs.write(ctrl_reg(ctrl, CTRL_SESSION), 32'h3);
    regs.write(ctrl_reg(ctrl, CTRL_PAIR_COUNT), 32'h1);
    regs.write(ctrl_reg(ctrl, CTRL_PAIR_BASE), 32'(ALG_SIGNATURE));
    write_expect(ctrl, local_index, table_sig);

    plan = new[PER_CTRL];
    foreach (plan[k]) plan[k] = '{default: '0};
    plan[local_index].in_mask  = 1'b1;
    plan[local_index].expected = table_sig;

    clean_passed = 0;
    failed       = 0;
    model_equal  = 0;
    start        = cycle;
    for (int i = 0; i <= int'(corruptions.size()) + 1; i++) begin
      bit clean;
      clean = i == 0 || i == corruptions.size() + 1;
      kept  = 0;
      if (clean) begin
        what = $sformatf("content session %0d, table intact", i);
      end else begin
        kept = mem.words[corruptions[i-1].addr];
        mem.words[corruptions[i-1].addr] = kept ^ corruptions[i-1].flip;
        what = $sformatf("content session %0d, word %0d flipped by %h", i, corruptions[i-1].addr,
                         corruptions[i-1].flip);
      end
      mem.pass_model(M, seen, changed);
      if (!clean && seen == table_sig) begin
        model_equal++;
        $display("INFO: %s: the model signature equals the table signature", what);
      end
      plan[local_index].seen = seen;
      plan[local_index].fail = !clean;
      run_session(ctrl, plan, 1'b1, what, verdict);
      if (clean && verdict[local_index] == VERDICT_PASS) clean_passed++;
      if (!clean && verdict[local_index] == VERDICT_FAIL) failed++;
      if (!clean) mem.words[corruptions[i-1].addr] = kept;
    end
    $display("INFO: %0d sessions, %0d clk cycles", sessions, cycle - start);
    $display("INFO: intact table: %0d of 2 sessions passed", clean_passed);
    $display("content check: %0d of %0d corrupted sessions failed, %0d model signatures equal to the table's",
             failed, corruptions.size(), model_equal);
    tb_check(clean_passed == 2, "content check: a session on the intact table did not pass");
    tb_check(corruptions.size() == content_target && failed == content_target,
             $sformatf("content check: %0d of %0d corrupted sessions failed", failed,
                       content_target));
    tb_check(model_equal == 0,
             $sformatf("content check: %0d corruptions alias in the model", model_equal));
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    bit          content;
    bit          model_only;
    rom_geometry geo;

    rst_n   = 1'b1;
    cycle   = 0;
    apb.req = '0;
    if (!$value$plusargs("faults=%d", fault_target)) fault_target = 1000;
    if (!$value$plusargs("deep=%d", deep_target)) deep_target = 20;
    if (!$value$plusargs("corruptions=%d", content_target)) content_target = 1000;
    if (!$value$plusargs("image_dir=%s", image_dir)) image_dir = "dv/tests/cases";
    content    = $test$plusargs("content");
    model_only = $test$plusargs("model_only");

    for (int g = 0; g < int'(N); g++) begin
      geo         = new(CFG.collar[g]);
      memories[g] = new(geo);
      if (geo.is_rom()) load_image(g);
      else memories[g].randomize_contents();
    end
    model_check();
    if (model_only) begin
      for (int g = 0; g < int'(N); g++) begin
        if (!memories[g].geo.is_rom()) continue;
        layout_check(g);
        if (memories[g].geo.depth <= DEEP_WORDS) fault_model_check(g, memories[g].geo.depth < 256 ? 200 : 20);
      end
      if (tb_errors == 0) $display("PASS: ROM fault model, layouts and image signatures");
      else begin
        $display("FAIL: ROM signature model with %0d errors", tb_errors);
        $error("ROM signature model check failed");
      end
      $finish;
    end

    if (content) draw_corruptions();
    else begin
      draw_plan();
      $display("INFO: ROM fault plan of %0d faults, digest %h", cases.size(), plan_digest());
    end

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

    if (content) content_check();
    else rom_campaign();

    if (tb_errors == 0) $display("PASS: %s", content ? "content check" : "ROM fault detection");
    else begin
      $display("FAIL: %s with %0d errors", content ? "content check" : "ROM fault detection",
               tb_errors);
      $error("%s failed", content ? "content check" : "ROM fault detection");
    end
    $finish;
  end

endmodule
