// ============================================================================
// tb_access.sv : unit testbench of the register access unit
// ============================================================================

`timescale 1ns / 1ps

module tb_access;

  import sno_pkg::*;

  `include "tb_access_model.svh"

  localparam real CLK_HALF = 1.5;
  localparam real TCK_HALF = 10.0;
  localparam int unsigned WATCHDOG_CYCLES = 4_000_000;
  localparam int unsigned DELAY_MAX = 600;
  localparam int unsigned ACCESS_W = $bits(sno_access_in_t);
  localparam int unsigned NUM_CTRL = int'(SNO_CFG_DEFAULT.num_ctrl);

  // ==========================================================================
  // Clocks, resets and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic tck = 1'b0;
  logic rst_n = 1'b0;
  logic trst_n = 1'b0;
  logic tms = 1'b1;
  logic tdi = 1'b0;
  logic tdo;
  logic tdo_en;

  sno_apb_req_t apb_req = '0;
  sno_apb_rsp_t apb_rsp;

  logic core_req_valid;
  sno_acc_req_t core_req;
  logic core_req_ready = 1'b0;
  logic core_rsp_valid = 1'b0;
  sno_acc_rsp_t core_rsp = '0;
  sno_owner_e [MAX_CTRL-1:0] owner;
  logic [MAX_CTRL-1:0] lock_forced;

  sno_access #(
      .CFG(SNO_CFG_DEFAULT)
  ) dut (
      .tck_i           (tck),
      .trst_n_i        (trst_n),
      .tms_i           (tms),
      .tdi_i           (tdi),
      .tdo_o           (tdo),
      .tdo_en_o        (tdo_en),
      .clk_i           (clk),
      .rst_n_i         (rst_n),
      .apb_req_i       (apb_req),
      .apb_rsp_o       (apb_rsp),
      .core_req_valid_o(core_req_valid),
      .core_req_o      (core_req),
      .core_req_ready_i(core_req_ready),
      .core_rsp_valid_i(core_rsp_valid),
      .core_rsp_i      (core_rsp),
      .owner_o         (owner),
      .lock_forced_o   (lock_forced)
  );

  real tck_offset;

  initial begin
    tck_offset = real'($urandom_range(0, 19_999)) / 1000.0;
    forever #(CLK_HALF) clk = !clk;
  end

  initial begin
    #(tck_offset);
    forever #(TCK_HALF) tck = !tck;
  end

  int unsigned cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "FAIL watchdog: %0d cycles", cycle);
  end

  int errors = 0;

  function automatic void fail(string text);
    errors++;
    $error("FAIL %s", text);
    if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failure");
  endfunction

  task automatic check(bit condition, string text);
    if (!condition) fail(text);
  endtask

  access_model model = new(NUM_CTRL);

  // ==========================================================================
  // Core responder
  // ==========================================================================

  typedef struct {
    sno_src_e   source;
    bit         write;
    bit [15:0]  addr;
    bit [31:0]  wdata;
    realtime    accepted;
    realtime    finished;
  } exec_t;

  exec_t executed[$];
  realtime accepted_time[$];
  sno_src_e accepted_source[$];

  int unsigned fixed_delay = 0;
  bit core_busy = 0;
  int unsigned countdown = 0;
  sno_acc_req_t held;
  realtime held_time;
  int unsigned dropped = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if (core_busy) dropped++;
      core_busy = 0;
      core_req_ready <= 1'b0;
      core_rsp_valid <= 1'b0;
      core_rsp       <= '0;
    end else begin
      core_rsp_valid <= 1'b0;
      core_rsp       <= '0;
      if (core_busy) begin
        if (core_req_valid) fail("second core request while one is outstanding");
        countdown--;
        if (countdown == 0) begin
          exec_t entry;
          sno_acc_rsp_t answer;
          entry.source   = held.source;
          entry.write    = held.write;
          entry.addr     = held.addr;
          entry.wdata    = held.wdata;
          entry.accepted = held_time;
          entry.finished = $realtime;
          executed.push_back(entry);
          answer = '0;
          answer.status = model.core_status(held.addr);
          if (answer.status == ST_OK) begin
            if (held.write) model.write_word(held.addr, held.wdata);
            else answer.rdata = model.read_word(held.addr);
          end
          core_rsp_valid <= 1'b1;
          core_rsp       <= answer;
          core_busy = 0;
        end
      end else if (core_req_valid && core_req_ready) begin
        held      = core_req;
        held_time = $realtime;
        accepted_time.push_back($realtime);
        accepted_source.push_back(core_req.source);
        countdown = (fixed_delay != 0) ? fixed_delay : $urandom_range(1, DELAY_MAX);
        core_busy = 1;
        core_req_ready <= 1'b0;
      end else begin
        core_req_ready <= ($urandom_range(0, 3) != 0);
      end
    end
  end

  // Port checks that hold in every test. They start after the first clock
  // edge, which applies the reset held since time zero.
  // Values are sampled before the edge, because a test may apply the core
  // reset in the same time step as a clock edge.
  bit checking = 0;
  always @(posedge clk) checking <= 1'b1;

  pready_in_reset_a :
  assert property (@(posedge clk) checking && !rst_n |-> !apb_rsp.pready)
  else fail("PREADY high during core reset");

  pready_in_access_a :
  assert property (@(posedge clk) rst_n && apb_rsp.pready |-> apb_req.psel && apb_req.penable)
  else fail("PREADY outside an access phase");

  int unsigned forced_pulses[MAX_CTRL];
  always @(posedge clk) begin
    for (int n = 0; n < MAX_CTRL; n++) if (lock_forced[n]) forced_pulses[n]++;
    for (int n = NUM_CTRL; n < MAX_CTRL; n++)
      if (checking && owner[n] != OWNER_FREE) fail($sformatf("absent controller %0d has an owner", n));
  end

  // Arbiter ties, watched inside the unit. When both sources wait in the
  // same cycle, the one not served last goes first.
  int unsigned ties = 0;
  bit last_grant_apb = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_arb.jtag_ready_o || dut.u_arb.apb_ready_o) begin
        if (dut.u_arb.jtag_valid_i && dut.u_arb.apb_valid_i) begin
          ties++;
          if (dut.u_arb.apb_ready_o == last_grant_apb) fail("tie not alternated");
        end
        last_grant_apb = dut.u_arb.apb_ready_o;
      end
    end else begin
      last_grant_apb = 0;
    end
  end

  // Arbiter answers to APB. PSLVERR alone does not tell the error statuses
  // apart, so the status is taken here.
  int unsigned apb_answers = 0;
  sno_status_e apb_answer_status;
  bit [31:0]   apb_answer_rdata;
  always @(posedge clk) begin
    if (rst_n && dut.u_arb.apb_rsp_valid_o) begin
      apb_answers++;
      apb_answer_status = dut.u_arb.rsp_o.status;
      apb_answer_rdata  = dut.u_arb.rsp_o.rdata;
    end
  end

  // ==========================================================================
  // Reset drivers
  // ==========================================================================

  task automatic core_reset_on();
    rst_n = 1'b0;
    model.reset_core();
  endtask

  // Release after a clock edge, as the reset synchronizer of the top does.
  task automatic core_reset_off();
    @(posedge clk);
    #0.2;
    rst_n = 1'b1;
  endtask

  task automatic core_reset(int unsigned cycles);
    core_reset_on();
    repeat (cycles) @(posedge clk);
    core_reset_off();
  endtask

  // TMS is high at release, as IEEE 1149.1 asks.
  task automatic jtag_reset(realtime length);
    tms    = 1'b1;
    trst_n = 1'b0;
    #(length);
    trst_n = 1'b1;
  endtask

  // ==========================================================================
  // JTAG driver
  // ==========================================================================

  task automatic jtag_step(bit tms_value, bit tdi_value);
    @(negedge tck);
    tms = tms_value;
    tdi = tdi_value;
    @(posedge tck);
  endtask

  task automatic jtag_tms_reset();
    repeat (5) jtag_step(1'b1, 1'b0);
    jtag_step(1'b0, 1'b0);
  endtask

  task automatic jtag_idle(int unsigned count);
    repeat (count) jtag_step(1'b0, 1'b0);
  endtask

  // ==========================================================================
  // Scan and transfer servers
  // ==========================================================================

  // Scans, APB transfers and checked accesses each run in one server
  // process, and the tasks called by the tests only post a request and wait
  // for it. Verilator would otherwise inline the whole clocked body at every
  // call site, and the build took longer than ten minutes.
  typedef enum {
    SCAN_IR,
    SCAN_DR
  } scan_kind_e;

  scan_kind_e  scan_kind;
  int unsigned scan_length;
  logic [63:0] scan_in;
  logic [63:0] scan_out;
  int unsigned scan_pause;
  int unsigned scan_posted = 0;
  int unsigned scan_served = 0;
  realtime     last_update;

  // Scans start and end in Run-Test/Idle.
  initial begin
    forever begin
      wait (scan_posted != scan_served);
      scan_out = '0;
      jtag_step(1'b1, 1'b0);
      if (scan_kind == SCAN_IR) jtag_step(1'b1, 1'b0);
      jtag_step(1'b0, 1'b0);
      jtag_step(1'b0, 1'b0);
      for (int i = 0; i < int'(scan_length); i++) begin
        jtag_step(i == int'(scan_length) - 1, scan_in[i]);
        scan_out[i] = tdo;
        if (!tdo_en) fail(scan_kind == SCAN_IR ? "TDO not enabled in Shift-IR" :
                                                 "TDO not enabled in Shift-DR");
      end
      if (scan_pause != 0) begin
        jtag_step(1'b0, 1'b0);
        repeat (scan_pause) jtag_step(1'b0, 1'b0);
        jtag_step(1'b1, 1'b0);
      end
      jtag_step(1'b1, 1'b0);
      if (scan_kind == SCAN_DR) last_update = $realtime;
      jtag_step(1'b0, 1'b0);
      scan_served++;
    end
  end

  task automatic scan(scan_kind_e kind, int unsigned length, logic [63:0] data_in,
                      output logic [63:0] data_out, input int unsigned pause);
    if (scan_posted != scan_served) fail("overlapping JTAG scans");
    scan_kind   = kind;
    scan_length = length;
    scan_in     = data_in;
    scan_pause  = pause;
    scan_posted++;
    wait (scan_served == scan_posted);
    data_out = scan_out;
  endtask

  task automatic ir_scan(logic [IR_W-1:0] ir, output logic [IR_W-1:0] captured);
    logic [63:0] data_out;
    scan(SCAN_IR, IR_W, 64'(ir), data_out, 0);
    captured = data_out[IR_W-1:0];
  endtask

  task automatic dr_scan(int unsigned length, logic [63:0] data_in, output logic [63:0] data_out,
                         input int unsigned pause = 0);
    scan(SCAN_DR, length, data_in, data_out, pause);
  endtask

  task automatic select_ir(logic [IR_W-1:0] ir);
    logic [IR_W-1:0] captured;
    ir_scan(ir, captured);
    check(captured == 4'b0001, $sformatf("IR capture %b", captured));
  endtask

  // ==========================================================================
  // ACCESS register
  // ==========================================================================

  typedef struct {
    sno_status_e status;
    bit          tag;
    bit          overrun;
    bit [31:0]   rdata;
  } capture_t;

  task automatic access_scan(bit poll, bit write, bit [15:0] addr, bit [31:0] wdata,
                             output capture_t result, input int unsigned pause = 0);
    sno_access_in_t  word;
    sno_access_out_t seen;
    logic [63:0] shifted;
    word.poll  = poll;
    word.write = write;
    word.addr  = addr;
    word.wdata = wdata;
    dr_scan(ACCESS_W, 64'(word), shifted, pause);
    seen = sno_access_out_t'(shifted[ACCESS_W-1:0]);
    if ($isunknown(shifted[ACCESS_W-1:0])) fail("ACCESS capture unknown");
    check(seen.zero == '0, "ACCESS capture zero field");
    result.status  = sno_status_e'(seen.status);
    result.tag     = seen.tag;
    result.overrun = seen.overrun;
    result.rdata   = seen.rdata;
  endtask

  task automatic tap_poll(output capture_t result);
    access_scan(1'b1, 1'b0, '0, '0, result);
  endtask

  task automatic tap_wait(output capture_t result);
    int unsigned polls = 0;
    do begin
      jtag_idle(8);
      tap_poll(result);
      polls++;
      if (polls > 400) begin
        fail("TAP access never finished");
        break;
      end
    end while (result.status == ST_PENDING);
  endtask

  bit tap_tag = 0;

  // Launch, wait and check one TAP access against the reference.
  task automatic run_tap_access(bit write, bit [15:0] addr, bit [31:0] wdata,
                                output sno_status_e status, output bit [31:0] rdata);
    capture_t result;
    int unsigned base_count;
    bit forward;
    sno_status_e expect_status;
    bit [31:0] expect_rdata;
    base_count = executed.size();
    access_scan(1'b0, write, addr, wdata, result);
    tap_tag = !tap_tag;
    tap_wait(result);
    forward = model.predict(SRC_JTAG, write, addr, wdata, expect_status, expect_rdata);
    check(result.tag == tap_tag, $sformatf("TAP tag %0d, expected %0d", result.tag, tap_tag));
    check(!result.overrun, "TAP overrun set");
    if (forward) begin
      check(executed.size() == base_count + 1, $sformatf("TAP access %h not executed once", addr));
      if (executed.size() == base_count + 1) begin
        exec_t entry = executed[$];
        check(entry.source == SRC_JTAG && entry.write == write && entry.addr == addr &&
              (!write || entry.wdata == wdata), $sformatf("core executed wrong TAP access %h", addr));
        expect_status = model.core_status(addr);
        if (expect_status == ST_OK && !write) expect_rdata = model.read_word(addr);
      end
    end else begin
      check(executed.size() == base_count, $sformatf("TAP access %h forwarded", addr));
    end
    check(result.status == expect_status, $sformatf("TAP %s %h status %s, expected %s",
          write ? "write" : "read", addr, result.status.name(), expect_status.name()));
    check(result.rdata == expect_rdata, $sformatf("TAP read %h data %h, expected %h", addr,
                                                  result.rdata, expect_rdata));
    status = result.status;
    rdata  = result.rdata;
  endtask

  // ==========================================================================
  // APB driver
  // ==========================================================================

  logic        xfer_write;
  logic [15:0] xfer_addr;
  logic [31:0] xfer_wdata;
  logic [ 3:0] xfer_strb;
  logic [31:0] xfer_rdata;
  logic        xfer_slverr;
  realtime     xfer_started;
  int unsigned xfer_waits;
  int unsigned xfer_posted = 0;
  int unsigned xfer_served = 0;

  initial begin
    forever begin
      wait (xfer_posted != xfer_served);
      @(posedge clk);
      apb_req.psel    <= 1'b1;
      apb_req.penable <= 1'b0;
      apb_req.pwrite  <= xfer_write;
      apb_req.paddr   <= xfer_addr;
      apb_req.pwdata  <= xfer_write ? xfer_wdata : $urandom;
      apb_req.pstrb   <= xfer_write ? xfer_strb : 4'h0;
      apb_req.pprot   <= 3'($urandom);
      @(posedge clk);
      apb_req.penable <= 1'b1;
      xfer_started = $realtime;
      xfer_waits   = 0;
      do begin
        @(negedge clk);
        if (!apb_rsp.pready) xfer_waits++;
      end while (!apb_rsp.pready);
      xfer_rdata  = apb_rsp.prdata;
      xfer_slverr = apb_rsp.pslverr;
      @(posedge clk);
      apb_req.psel    <= 1'b0;
      apb_req.penable <= 1'b0;
      xfer_served++;
    end
  end

  task automatic apb_xfer(bit write, bit [15:0] addr, bit [31:0] wdata, bit [3:0] strb,
                          output bit [31:0] rdata, output bit slverr,
                          output realtime started, output int unsigned waits);
    if (xfer_posted != xfer_served) fail("overlapping APB transfers");
    xfer_write = write;
    xfer_addr  = addr;
    xfer_wdata = wdata;
    xfer_strb  = strb;
    xfer_posted++;
    wait (xfer_served == xfer_posted);
    rdata   = xfer_rdata;
    slverr  = xfer_slverr;
    started = xfer_started;
    waits   = xfer_waits;
  endtask

  task automatic run_apb_access(bit write, bit [15:0] addr, bit [31:0] wdata, bit [3:0] strb,
                                output sno_status_e status, output bit [31:0] rdata);
    int unsigned base_count;
    bit forward;
    bit slverr;
    bit [31:0] seen;
    realtime started;
    int unsigned waits;
    sno_status_e expect_status;
    bit [31:0] expect_rdata;
    int unsigned answers;
    base_count = executed.size();
    answers    = apb_answers;
    apb_xfer(write, addr, wdata, strb, seen, slverr, started, waits);
    check(waits >= 1, "APB access without a wait state");
    if (write && strb != 4'hF) begin
      forward       = 0;
      expect_status = ST_ILLEGAL;
      expect_rdata  = '0;
    end else begin
      forward = model.predict(SRC_APB, write, addr, wdata, expect_status, expect_rdata);
    end
    if (forward) begin
      check(executed.size() == base_count + 1, $sformatf("APB access %h not executed once", addr));
      if (executed.size() == base_count + 1) begin
        exec_t entry = executed[$];
        check(entry.source == SRC_APB && entry.write == write && entry.addr == addr &&
              (!write || entry.wdata == wdata), $sformatf("core executed wrong APB access %h", addr));
        expect_status = model.core_status(addr);
        if (expect_status == ST_OK && !write) expect_rdata = model.read_word(addr);
      end
    end else begin
      check(executed.size() == base_count, $sformatf("APB access %h forwarded", addr));
    end
    check(slverr == (expect_status != ST_OK), $sformatf("APB %h PSLVERR %0d, expected status %s",
                                                         addr, slverr, expect_status.name()));
    check(seen == expect_rdata, $sformatf("APB read %h data %h, expected %h", addr, seen,
                                          expect_rdata));
    if (forward)
      check(apb_answers == answers + 1, $sformatf("APB %h answered %0d times by the arbiter", addr,
                                                  apb_answers - answers));
    if (apb_answers != answers) begin
      check(apb_answer_status == expect_status && apb_answer_rdata == expect_rdata,
            $sformatf("APB %h arbiter status %s data %h, expected %s", addr,
                      apb_answer_status.name(), apb_answer_rdata, expect_status.name()));
      status = apb_answer_status;
    end else begin
      status = slverr ? expect_status : ST_OK;
    end
    rdata = seen;
  endtask

  // ==========================================================================
  // Checked access servers
  // ==========================================================================

  typedef struct {
    bit        write;
    bit [15:0] addr;
    bit [31:0] wdata;
    bit [3:0]  strb;
  } request_t;

  request_t    tap_request;
  sno_status_e tap_status;
  bit [31:0]   tap_rdata;
  int unsigned tap_posted = 0;
  int unsigned tap_served = 0;

  initial begin
    forever begin
      wait (tap_posted != tap_served);
      run_tap_access(tap_request.write, tap_request.addr, tap_request.wdata, tap_status,
                     tap_rdata);
      tap_served++;
    end
  end

  task automatic tap_access(bit write, bit [15:0] addr, bit [31:0] wdata,
                            output sno_status_e status, output bit [31:0] rdata);
    if (tap_posted != tap_served) fail("overlapping TAP accesses");
    tap_request = '{write: write, addr: addr, wdata: wdata, strb: 4'hF};
    tap_posted++;
    wait (tap_served == tap_posted);
    status = tap_status;
    rdata  = tap_rdata;
  endtask

  request_t    apb_request;
  sno_status_e apb_status;
  bit [31:0]   apb_rdata;
  int unsigned apb_posted = 0;
  int unsigned apb_served = 0;

  initial begin
    forever begin
      wait (apb_posted != apb_served);
      run_apb_access(apb_request.write, apb_request.addr, apb_request.wdata, apb_request.strb,
                     apb_status, apb_rdata);
      apb_served++;
    end
  end

  task automatic apb_access(bit write, bit [15:0] addr, bit [31:0] wdata, bit [3:0] strb,
                            output sno_status_e status, output bit [31:0] rdata);
    if (apb_posted != apb_served) fail("overlapping APB accesses");
    apb_request = '{write: write, addr: addr, wdata: wdata, strb: strb};
    apb_posted++;
    wait (apb_served == apb_posted);
    status = apb_status;
    rdata  = apb_rdata;
  endtask

  `include "tb_access_tests.svh"

endmodule
