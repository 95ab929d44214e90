// ============================================================================
// tb_fuse.sv : fuse controller unit testbench
// ============================================================================

module tb_fuse;

  import sno_pkg::*;
  import tb_fuse_pkg::*;

  localparam int unsigned TABLE_AW = clog2(TB_COLLARS);
  localparam longint WATCHDOG_CYCLES = 12_000_000;
  localparam int unsigned LOAD_BUDGET = 666_000;
  localparam longint LOAD_TIMEOUT = 200_000;
  localparam int unsigned RANDOM_RUNS = 200;
  localparam int unsigned READBACK_BUDGET = TB_CHAIN_LEN + 64;

  typedef enum int {
    CHAIN_GOOD   = 0,
    CHAIN_STUCK0 = 1,
    CHAIN_STUCK1 = 2,
    CHAIN_LONG   = 3,
    CHAIN_SHORT  = 4
  } chain_mode_e;

  logic clk;
  logic rst_n;
  longint cycle;
  int unsigned failures;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "FAIL tb_fuse: watchdog after %0d cycles", cycle);
  end

  function automatic void fail(string text);
    failures++;
    $error("%s", text);
    if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failure");
  endfunction

  // ==========================================================================
  // Design, repair table, OTP and collar chain
  // ==========================================================================

  sno_otp_req_t                otp_req;
  sno_otp_rsp_t                otp_rsp;
  logic                        chain_out;
  logic                        chain_return;
  logic                        chain_shift;
  logic                        chain_update;
  logic                        chain_capture;
  logic         [TB_STAGES:0] chain;
  logic         [TB_STAGES:0] chain_link;

  logic                        fuse_table_req;
  logic         [TABLE_AW-1:0] fuse_table_raddr;
  logic                        fuse_table_gnt;
  logic                        fuse_table_rvalid;
  sno_repair_t                 fuse_table_rdata;
  logic                        fuse_table_we;
  logic         [TABLE_AW-1:0] fuse_table_waddr;
  sno_repair_t                 fuse_table_wdata;

  logic                        program_cmd;
  logic                        readback_cmd;
  logic                        reload_cmd;
  sno_err_e                    fuse_error;
  logic                        fuse_busy;
  logic                        fuse_chain_busy;
  logic                        fuse_loaded;
  logic         [GCOLLAR_W-1:0] chain_first;
  logic                        chain_mismatch;
  logic                        chain_broken;
  logic         [TB_COLLARS-1:0] held_set;
  logic         [TB_COLLARS-1:0] held_clear;
  logic         [TB_COLLARS-1:0] held;
  logic         [TB_COLLARS-1:0] applied_set;
  logic         [TB_COLLARS-1:0] fuse_applied_set;
  logic         [TB_CFG.num_ctrl-1:0] running;
  logic         [ COUNT_W-1:0] fuse_warn;
  logic                        fuse_event;
  logic                        chain_event;

  logic                        tb_re;
  logic         [TABLE_AW-1:0] tb_raddr;
  sno_repair_t                 tb_rdata;
  logic                        tb_we;
  logic         [TABLE_AW-1:0] tb_waddr;
  sno_repair_t                 tb_wdata;
  logic                        regs_gnt;
  logic                        regs_rvalid;
  sno_repair_t                 regs_rdata;

  sno_fuse #(
      .CFG(TB_CFG)
  ) u_dut (
      .clk_i         (clk),
      .rst_n_i       (rst_n),
      .otp_req_o     (otp_req),
      .otp_rsp_i     (otp_rsp),
      .chain_o       (chain_out),
      .chain_i       (chain_return),
      .chain_shift_o (chain_shift),
      .chain_update_o(chain_update),
      .chain_capture_o(chain_capture),
      .table_req_o   (fuse_table_req),
      .table_raddr_o (fuse_table_raddr),
      .table_gnt_i   (fuse_table_gnt),
      .table_rvalid_i(fuse_table_rvalid),
      .table_rdata_i (fuse_table_rdata),
      .table_we_o    (fuse_table_we),
      .table_waddr_o (fuse_table_waddr),
      .table_wdata_o (fuse_table_wdata),
      .applied_set_o (fuse_applied_set),
      .program_i     (program_cmd),
      .readback_i    (readback_cmd),
      .reload_i      (reload_cmd),
      .error_o       (fuse_error),
      .busy_o        (fuse_busy),
      .chain_busy_o  (fuse_chain_busy),
      .loaded_o      (fuse_loaded),
      .warn_count_o  (fuse_warn),
      .fuse_event_o  (fuse_event),
      .chain_event_o (chain_event),
      .chain_first_o (chain_first),
      .chain_mismatch_o(chain_mismatch),
      .chain_broken_o(chain_broken),
      .held_set_i    (held_set),
      .held_clear_i  (held_clear),
      .held_o        (held)
  );

  // Hub registers, driven by the testbench as the access unit would
  logic                        reg_valid;
  sno_acc_req_t                reg_req;
  logic                        reg_rsp_valid;
  sno_acc_rsp_t                reg_rsp;
  logic                        regs_table_req;
  logic         [TABLE_AW-1:0] regs_table_raddr;
  logic                        run_start;
  logic                        irq;
  logic                        error_any;
  logic                        repair_ready;

  sno_hub_regs #(
      .CFG     (TB_CFG),
      .HAS_FUSE(1'b1)
  ) u_regs (
      .clk_i            (clk),
      .rst_n_i          (rst_n),
      .req_valid_i      (reg_valid),
      .req_i            (reg_req),
      .rsp_valid_o      (reg_rsp_valid),
      .rsp_o            (reg_rsp),
      .run_start_o      (run_start),
      .run_start_mask_o (),
      .run_abort_o      (),
      .run_abort_mask_o (),
      .budget_o         (),
      .quiesce_timeout_o(),
      .watchdog_o       (),
      .running_i        (running),
      .done_i           ('0),
      .error_i          ('0),
      .weight_sum_i     ('0),
      .watchdog_event_i (1'b0),
      .run_done_event_i (1'b0),
      .run_error_event_i(1'b0),
      .retry_count_i    ('0),
      .link_count_i     ('0),
      .drop_count_i     ('0),
      .link_error_i     (1'b0),
      .lock_forced_i    ('0),
      .table_req_o      (regs_table_req),
      .table_raddr_o    (regs_table_raddr),
      .table_gnt_i      (regs_gnt),
      .table_rvalid_i   (regs_rvalid),
      .table_rdata_i    (regs_rdata),
      .fuse_program_o   (program_cmd),
      .fuse_readback_o  (readback_cmd),
      .fuse_reload_o    (reload_cmd),
      .fuse_error_i     (fuse_error),
      .fuse_busy_i      (fuse_busy),
      .fuse_chain_busy_i(fuse_chain_busy),
      .fuse_loaded_i    (fuse_loaded),
      .fuse_warn_i      (fuse_warn),
      .fuse_event_i     (fuse_event),
      .chain_event_i    (chain_event),
      .chain_first_i    (chain_first),
      .chain_mismatch_i (chain_mismatch),
      .chain_broken_i   (chain_broken),
      .repair_held_i    (held),
      .run_start_infield_o(),
      .period_mask_o      (),
      .period_o           (),
      .period_restart_o   (),
      .period_hold_o      (),
      .period_start_i     ('0),
      .period_started_i   ('0),
      .period_skipped_i   ('0),
      .period_skip_event_i(1'b0),
      .transp_fail_event_i(1'b0),
      .irq_o            (irq),
      .error_o          (error_any),
      .repair_ready_o   (repair_ready)
  );

  // The testbench takes the scheduler's place on the table
  sno_repair_table #(
      .CFG(TB_CFG)
  ) u_table (
      .clk_i        (clk),
      .rst_n_i      (rst_n),
      .sched_re_i   (tb_re),
      .sched_raddr_i(tb_raddr),
      .sched_rdata_o(tb_rdata),
      .regs_req_i   (regs_table_req),
      .regs_raddr_i (regs_table_raddr),
      .regs_gnt_o   (regs_gnt),
      .regs_rvalid_o(regs_rvalid),
      .regs_rdata_o (regs_rdata),
      .fuse_req_i   (fuse_table_req),
      .fuse_raddr_i (fuse_table_raddr),
      .fuse_gnt_o   (fuse_table_gnt),
      .fuse_rvalid_o(fuse_table_rvalid),
      .fuse_rdata_o (fuse_table_rdata),
      .we_i         (tb_we),
      .waddr_i      (tb_waddr),
      .wdata_i      (tb_wdata),
      .fuse_we_i    (fuse_table_we),
      .fuse_waddr_i (fuse_table_waddr),
      .fuse_wdata_i (fuse_table_wdata),
      .applied_set_i(applied_set | fuse_applied_set)
  );

  tb_fuse_otp u_otp (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (otp_req),
      .rsp  (otp_rsp)
  );

  logic [CHAIN_W-1:0] stage_update [TB_COLLARS];
  sno_red_t           stage_red    [TB_COLLARS];
  logic [CHAIN_W-1:0] preset_value [TB_COLLARS];
  logic               preset_load;
  logic               last_stage_bit1;

  assign chain[0] = chain_out;

  // A ROM or CAM collar passes the chain straight through, so stage g is
  // the repair register of the g-th collar that has one
  for (genvar g = 0; g < int'(TB_STAGES); g++) begin : g_stage
    sno_red_t red;

    sno_collar_repair #(
        .CFG(TB_CFG)
    ) u_repair (
        .clk_i         (clk),
        .rst_n_i       (rst_n),
        .chain_i        (chain_link[g]),
        .chain_o        (chain[g+1]),
        .chain_shift_i  (chain_shift),
        .chain_update_i (chain_update),
        .chain_capture_i(chain_capture),
        .load_i         (preset_load),
        .repair_i       (preset_value[TB_STAGE_COLLAR[g]]),
        .update_o       (),
        .red_o          (red)
    );

    assign stage_update[TB_STAGE_COLLAR[g]] = u_repair.update_q;
    assign stage_red[TB_STAGE_COLLAR[g]]    = red;
  end

  for (genvar g = 0; g < int'(TB_COLLARS); g++) begin : g_rom
    if (no_repair(g)) begin : g_none
      assign stage_update[g] = '0;
      assign stage_red[g]    = '0;
    end
  end

  assign last_stage_bit1 = g_stage[TB_STAGES-1].u_repair.shift_q[1];

  // Chain faults on the return path, and a broken link into one stage
  chain_mode_e chain_mode;
  logic        extra_stage_q;
  int          broken_link;
  logic        broken_value;

  for (genvar g = 0; g < int'(TB_STAGES); g++) begin : g_link
    assign chain_link[g] = (broken_link == g) ? broken_value : chain[g];
  end
  assign chain_link[TB_STAGES] = chain[TB_STAGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) extra_stage_q <= 1'b0;
    else if (chain_shift) extra_stage_q <= chain[TB_STAGES];
  end

  always_comb begin
    unique case (chain_mode)
      CHAIN_STUCK0: chain_return = 1'b0;
      CHAIN_STUCK1: chain_return = 1'b1;
      CHAIN_LONG:   chain_return = extra_stage_q;
      CHAIN_SHORT:  chain_return = last_stage_bit1;
      default:      chain_return = chain[TB_STAGES];
    endcase
  end

  // ==========================================================================
  // Monitors
  // ==========================================================================

  int unsigned update_pulses;
  int unsigned capture_pulses;
  int unsigned fuse_events;
  int unsigned chain_events;

  // Bits leaving the last stage, one per shift, since the last reset or
  // command
  bit returned[$];

  always @(posedge clk) begin
    if (rst_n && chain_shift) returned.push_back(chain_return);
  end

  always @(posedge clk) begin
    if (rst_n && chain_update) update_pulses++;
    if (rst_n && chain_capture) capture_pulses++;
    if (rst_n && fuse_event) fuse_events++;
    if (rst_n && chain_event) chain_events++;
  end

  // repair_ready_o follows the held bits in every cycle
  always @(negedge clk) begin
    if (rst_n && repair_ready !== (&held)) fail("repair_ready differs from the AND of the held bits");
  end

  // ==========================================================================
  // Drivers
  // ==========================================================================

  task automatic otp_write_image(fuse_image image);
    foreach (image.words[i]) u_otp.words[i] = image.words[i];
  endtask

  task automatic otp_read_image(fuse_image image);
    foreach (image.words[i]) image.words[i] = u_otp.words[i];
  endtask

  task automatic reg_access(bit write, logic [11:0] offset, logic [31:0] wdata,
                            output sno_status_e status, output logic [31:0] rdata);
    @(negedge clk);
    reg_valid     = 1'b1;
    reg_req       = '0;
    reg_req.addr  = {4'h0, offset};
    reg_req.write = write;
    reg_req.wdata = wdata;
    @(negedge clk);
    reg_valid = 1'b0;
    while (!reg_rsp_valid) @(negedge clk);
    status = reg_rsp.status;
    rdata  = reg_rsp.rdata;
  endtask

  task automatic reg_check(string name, bit write, logic [11:0] offset, logic [31:0] wdata,
                           sno_status_e status, logic [31:0] rdata = '0);
    sno_status_e got_status;
    logic [31:0] got_data;
    reg_access(write, offset, wdata, got_status, got_data);
    if (got_status != status || (!write && got_data != rdata)) begin
      fail($sformatf("%s: %s %03h gave %s %h, expected %s %h", name, write ? "write" : "read",
                     offset, got_status.name(), got_data, status.name(), rdata));
    end
  endtask

  // Reset with the image in the OTP, then wait for the load. The update
  // stages are preset through their test bus load, so that a refused chain
  // update shows as stages that kept the preset.
  task automatic power_up(fuse_image image, chain_mode_e mode, output int unsigned cycles);
    longint start;
    rst_n = 1'b0;
    chain_mode = mode;
    tb_re = 1'b0;
    tb_we = 1'b0;
    repeat (3) @(posedge clk);
    otp_write_image(image);
    foreach (u_otp.programs[i]) u_otp.programs[i] = 0;
    update_pulses  = 0;
    capture_pulses = 0;
    fuse_events    = 0;
    chain_events   = 0;
    returned.delete();
    foreach (preset_value[g]) begin
      for (int i = 0; i < int'(CHAIN_W); i += 32) preset_value[g][i+:32] = $urandom;
    end
    @(negedge clk);
    rst_n = 1'b1;
    start = cycle;
    preset_load = 1'b1;
    @(negedge clk);
    preset_load = 1'b0;

    // Register rules while the load runs, FUSE_STATUS first to see the
    // value it has from reset
    reg_check("during load", 1'b0, HUB_FUSE_STATUS, '0, ST_OK, 32'h10);
    reg_check("during load", 1'b1, HUB_FUSE_CTRL, 32'h1, ST_BUSY);
    reg_check("during load", 1'b1, HUB_FUSE_CTRL, 32'h2, ST_BUSY);
    reg_check("during load", 1'b1, HUB_FUSE_CTRL, 32'h4, ST_BUSY);
    reg_check("during load", 1'b0, HUB_FUSE_STATUS, '0, ST_OK, 32'h10);
    reg_check("during load", 1'b1, HUB_RUN_START, 32'h1, ST_BUSY);
    reg_check("during load", 1'b0, HUB_REPAIR_HELD_BASE, '0, ST_OK, 32'h0);
    if (repair_ready !== 1'b0) fail("repair_ready high during the load");
    while (!fuse_loaded && cycle - start < LOAD_TIMEOUT) @(posedge clk);
    cycles = int'(cycle - start);
    if (!fuse_loaded) fail("load did not finish");
    @(negedge clk);
  endtask

  task automatic read_entry(int index, output sno_repair_t entry);
    @(negedge clk);
    tb_re    = 1'b1;
    tb_raddr = TABLE_AW'(index);
    @(negedge clk);
    tb_re = 1'b0;
    entry = tb_rdata;
  endtask

  task automatic write_entry(int index, sno_repair_t entry);
    @(negedge clk);
    tb_we    = 1'b1;
    tb_waddr = TABLE_AW'(index);
    tb_wdata = entry;
    @(negedge clk);
    tb_we = 1'b0;
  endtask

  // Program through FUSE_CTRL and poll FUSE_STATUS until it is not busy
  task automatic program_otp();
    longint      start;
    sno_status_e status;
    logic [31:0] data;
    reg_check("program", 1'b1, HUB_FUSE_CTRL, 32'h1, ST_OK);
    reg_check("program", 1'b1, HUB_FUSE_CTRL, 32'h1, ST_BUSY);
    start = cycle;
    do begin
      reg_access(1'b0, HUB_FUSE_STATUS, '0, status, data);
    end while (data[4] && cycle - start < 400_000);
    if (data[4]) fail("programming did not finish");
    if (data[5] != 1'b1 || data[3:0] != fuse_error) fail($sformatf("FUSE_STATUS %h", data));
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================

  // A good chain ends the load with a readback that finds every collar
  // holding its entry. A failed check leaves the stages, and the held bits
  // stay clear as they were after reset.
  task automatic check_load(string name, fuse_expect expect_load, bit chain_ok);
    sno_repair_t entry;
    sno_err_e    code;
    code = chain_ok ? ((expect_load.errors != 0) ? ERR_FUSE : ERR_NONE) : ERR_CHAIN;
    if (!chain_ok) expect_load.chain_failed();
    for (int i = 0; i < int'(TB_COLLARS); i++) begin
      logic [CHAIN_W-1:0] stage;
      read_entry(i, entry);
      if (entry != expect_load.table_entry[i]) begin
        fail($sformatf("%s: table %0d is %h, expected %h", name, i, entry,
                       expect_load.table_entry[i]));
      end
      if (no_repair(i)) continue;
      if (!chain_ok) stage = preset_value[i];
      else if (expect_load.fused[i]) stage = expect_load.table_entry[i][CHAIN_W-1:0];
      else stage = '0;
      if (stage_update[i] !== stage) begin
        fail($sformatf("%s: update stage %0d is %h, expected %h", name, i, stage_update[i],
                       stage));
      end
    end
    if (fuse_warn != expect_load.warnings) begin
      fail($sformatf("%s: FUSE_WARN %0d, expected %0d", name, fuse_warn, expect_load.warnings));
    end
    if (fuse_error != code) begin
      fail($sformatf("%s: error %s, expected %s", name, fuse_error.name(), code.name()));
    end
    if (fuse_events != expect_load.errors) begin
      fail($sformatf("%s: %0d fuse events, expected %0d", name, fuse_events, expect_load.errors));
    end
    if (chain_events != (chain_ok ? 0 : 1) || update_pulses != (chain_ok ? 1 : 0) ||
        capture_pulses != (chain_ok ? 1 : 0)) begin
      fail($sformatf("%s: %0d chain events, %0d updates and %0d captures", name, chain_events,
                     update_pulses, capture_pulses));
    end
    if (fuse_busy) fail($sformatf("%s: busy after the load", name));

    // The same results through the hub registers
    reg_check(name, 1'b0, HUB_FUSE_STATUS, '0, ST_OK, {26'h0, 1'b1, 1'b0, code});
    reg_check(name, 1'b0, HUB_FUSE_WARN, '0, ST_OK, expect_load.warnings);
    reg_check(name, 1'b0, HUB_INT_STATUS, '0, ST_OK,
              32'(((expect_load.errors != 0) << INT_FUSE) | ((!chain_ok) << INT_CHAIN)));
    check_held(name, chain_ok ? '1 : '0, chain_ok ? 32'h0 : 32'h200);
    reg_check(name, 1'b1, HUB_FUSE_CTRL, 32'h3, ST_ILLEGAL);
    reg_check(name, 1'b1, HUB_FUSE_CTRL, 32'h8, ST_ILLEGAL);
    reg_check(name, 1'b1, HUB_FUSE_CTRL, 32'h0, ST_OK);
    reg_check(name, 1'b1, HUB_FUSE_CHAIN, 32'h0, ST_ILLEGAL);
    reg_check(name, 1'b1, HUB_INT_STATUS, '1, ST_OK);
    if (repair_ready !== chain_ok) fail($sformatf("%s: repair_ready %b after the load", name,
                                                   repair_ready));
    if (error_any !== 1'b0) fail($sformatf("%s: error output still set after clearing", name));
  endtask

  // REPAIR_HELD words and FUSE_CHAIN against the expected held bits
  task automatic check_held(string name, logic [TB_COLLARS-1:0] expected, logic [31:0] chain_reg);
    logic [4*32-1:0] padded;
    padded = (4 * 32)'(expected);
    if (held !== expected) fail($sformatf("%s: held %h, expected %h", name, held, expected));
    for (int j = 0; j < 4; j++) begin
      reg_check(name, 1'b0, HUB_REPAIR_HELD_BASE + 12'(4 * j), '0, ST_OK, padded[32*j+:32]);
    end
    reg_check(name, 1'b0, HUB_FUSE_CHAIN, '0, ST_OK, chain_reg);
  endtask

  task automatic check_image(string name, fuse_image expected);
    for (int i = 0; i < int'(OTP_WORDS); i++) begin
      if (u_otp.words[i] !== expected.words[i]) begin
        fail($sformatf("%s: OTP word %0d is %h, expected %h", name, i, u_otp.words[i],
                       expected.words[i]));
      end
    end
  endtask

  // Power up with the image and check the load against the model
  task automatic load_and_check(string name, fuse_image image, chain_mode_e mode = CHAIN_GOOD,
                                int chain_ok = -1);
    fuse_expect  expect_load;
    int unsigned cycles;
    expect_load = new();
    expect_load.load(image);
    power_up(image, mode, cycles);
    check_load(name, expect_load, (chain_ok < 0) ? (mode == CHAIN_GOOD) : (chain_ok != 0));
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  `include "tb_fuse_steps.svh"
`ifdef TB_FUSE_CFG
  `include "tb_fuse_rom_tests.svh"
`else
  `include "tb_fuse_tests.svh"
`endif

  // The reset falls at time 1, so that a random start state is cleared by
  // its edge before the first clock edge samples it
  initial begin
    rst_n       = 1'b1;
    #1 rst_n    = 1'b0;
    cycle       = 0;
    failures    = 0;
    chain_mode  = CHAIN_GOOD;
    tb_re       = 1'b0;
    tb_raddr    = '0;
    tb_we       = 1'b0;
    tb_waddr    = '0;
    tb_wdata    = '0;
    preset_load = 1'b0;
    reg_valid   = 1'b0;
    reg_req     = '0;
    held_set    = '0;
    held_clear  = '0;
    applied_set = '0;
    running     = '0;
    broken_link = -1;
    broken_value = 1'b0;

    run_tests();

    if (failures == 0) $display("PASS tb_fuse");
    else $fatal(1, "FAIL tb_fuse: %0d checks failed", failures);
    $finish;
  end

endmodule
