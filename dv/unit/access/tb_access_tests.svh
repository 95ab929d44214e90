// ============================================================================
// tb_access_tests.svh : directed tests of the register access unit
// ============================================================================

  sno_status_e status;
  bit [31:0] rdata;
  capture_t cap;

  // ==========================================================================
  // TAP basics
  // ==========================================================================

  task automatic test_idcode();
    logic [63:0] out;
    dr_scan(32, 64'h0, out);
    check(out[31:0] == IDCODE_VALUE, $sformatf("IDCODE %h after trst", out[31:0]));
    select_ir(IR_BYPASS);
    jtag_tms_reset();
    dr_scan(32, 64'hFFFF_FFFF, out);
    check(out[31:0] == IDCODE_VALUE, $sformatf("IDCODE %h after Test-Logic-Reset", out[31:0]));
    select_ir(IR_IDCODE);
    dr_scan(40, 64'hAB_0000_0000, out);
    check(out[39:0] == {8'h00, IDCODE_VALUE}, $sformatf("IDCODE shift-through %h", out[39:0]));
    dr_scan(32, 64'h0, out);
    check(out[31:0] == IDCODE_VALUE, "IDCODE recaptured");
  endtask

  task automatic test_bypass();
    logic [63:0] out;
    logic [IR_W-1:0] codes[3] = '{IR_BYPASS, 4'h0, 4'h5};
    foreach (codes[i]) begin
      select_ir(codes[i]);
      dr_scan(9, 64'h1B5, out);
      check(out[8:0] == 9'h16A, $sformatf("BYPASS with IR %h gave %h", codes[i], out[8:0]));
    end
  endtask

  // ==========================================================================
  // Round trips
  // ==========================================================================

  task automatic test_tap_rw();
    select_ir(IR_ACCESS);
    tap_poll(cap);
    check(cap.status == ST_IDLE && cap.tag == 0 && cap.rdata == 0 && !cap.overrun,
          $sformatf("first capture %s tag %0d", cap.status.name(), cap.tag));
    tap_access(1, 16'h0100, 32'hDEAD_BEEF, status, rdata);
    tap_access(0, 16'h0100, 32'h0, status, rdata);
    check(rdata == 32'hDEAD_BEEF, "TAP read back");
    tap_access(0, 16'h2040, 32'h0, status, rdata);
    tap_access(0, 16'h1FFC, 32'h0, status, rdata);
    check(status == ST_BUSY, "core status reaches the TAP");
    tap_access(0, 16'h0102, 32'h0, status, rdata);
  endtask

  task automatic test_apb_rw();
    apb_access(1, 16'h0200, 32'h1234_5678, 4'hF, status, rdata);
    apb_access(0, 16'h0200, 32'h0, 4'hF, status, rdata);
    check(rdata == 32'h1234_5678, "APB read back");
    apb_access(0, 16'h3044, 32'h0, 4'hF, status, rdata);
    apb_access(0, 16'h0FFC, 32'h0, 4'hF, status, rdata);
    check(status == ST_BUSY, "core status reaches APB");
    for (int i = 0; i < 6; i++) begin
      bit [15:0] addr = 16'h0300 + 16'(4 * $urandom_range(0, 15));
      apb_access($urandom_range(0, 1), addr, $urandom, 4'hF, status, rdata);
    end
  endtask

  task automatic test_pstrb();
    bit [3:0] bad[4] = '{4'h0, 4'h7, 4'hE, 4'h5};
    foreach (bad[i]) begin
      apb_access(1, 16'h0210, 32'hCAFE_0000 + i, bad[i], status, rdata);
      check(status == ST_ILLEGAL, $sformatf("PSTRB %h not ILLEGAL", bad[i]));
    end
    apb_access(0, 16'h0210, 32'h0, 4'hF, status, rdata);
    check(rdata == model.read_word(16'h0210), "PSTRB reject wrote");
  endtask

  // ==========================================================================
  // Ring failures
  // ==========================================================================

  task automatic ring_apb(bit write, bit [15:0] addr, bit [31:0] wdata, sno_status_e expect_status);
    int unsigned pulses[MAX_CTRL];
    foreach (pulses[n]) pulses[n] = forced_pulses[n];
    apb_access(write, addr, wdata, 4'hF, status, rdata);
    check(status == expect_status, $sformatf("APB %s %h gave %s, expected %s",
          write ? "write" : "read", addr, status.name(), expect_status.name()));
    check(rdata == 0, $sformatf("APB %h failed with data %h", addr, rdata));
    foreach (pulses[n]) check(forced_pulses[n] == pulses[n], "ring failure pulsed lock_forced_o");
  endtask

  task automatic ring_tap(bit write, bit [15:0] addr, bit [31:0] wdata, sno_status_e expect_status);
    tap_access(write, addr, wdata, status, rdata);
    check(status == expect_status, $sformatf("TAP %s %h gave %s, expected %s",
          write ? "write" : "read", addr, status.name(), expect_status.name()));
    check(rdata == 0, $sformatf("TAP %h failed with data %h", addr, rdata));
    tap_poll(cap);
    check(cap.status == expect_status && cap.tag == tap_tag && !cap.overrun,
          $sformatf("TAP %h result not kept: %s tag %0d", addr, cap.status.name(), cap.tag));
  endtask

  // The core ends a controller access with LINK after the retry limit, and
  // with NOT_READY when a resend finds the node cache invalid. Both must
  // reach the source unchanged and leave the locks and later accesses alone.
  task automatic test_ring_fail();
    bit [15:0] apb_word = 16'h1100;
    bit [15:0] tap_word = 16'h2100;
    select_ir(IR_ACCESS);
    lock_apb(32'h0000_0001, ST_OK);
    lock_tap(32'h0000_0002, ST_OK);
    apb_access(1, apb_word, 32'h1357_9BDF, 4'hF, status, rdata);
    tap_access(1, tap_word, 32'h2468_ACE0, status, rdata);

    // LINK
    model.ring_fault[apb_word] = ST_LINK;
    model.ring_fault[tap_word] = ST_LINK;
    ring_apb(0, apb_word, 32'h0, ST_LINK);
    ring_apb(1, apb_word, 32'hFFFF_0001, ST_LINK);
    ring_apb(0, tap_word, 32'h0, ST_LINK);
    ring_tap(0, tap_word, 32'h0, ST_LINK);
    ring_tap(1, tap_word, 32'hFFFF_0002, ST_LINK);
    ring_tap(0, apb_word, 32'h0, ST_LINK);

    // NOT_READY
    model.ring_fault[apb_word] = ST_NOT_READY;
    model.ring_fault[tap_word] = ST_NOT_READY;
    ring_apb(1, apb_word, 32'hFFFF_0003, ST_NOT_READY);
    ring_apb(0, apb_word, 32'h0, ST_NOT_READY);
    ring_apb(0, tap_word, 32'h0, ST_NOT_READY);
    ring_tap(1, tap_word, 32'hFFFF_0004, ST_NOT_READY);
    ring_tap(0, tap_word, 32'h0, ST_NOT_READY);
    ring_tap(0, apb_word, 32'h0, ST_NOT_READY);

    // Recovery after the failures
    model.ring_fault.delete();
    apb_access(0, apb_word, 32'h0, 4'hF, status, rdata);
    check(status == ST_OK && rdata == 32'h1357_9BDF, "APB word after ring failures");
    tap_access(0, tap_word, 32'h0, status, rdata);
    check(status == ST_OK && rdata == 32'h2468_ACE0, "TAP word after ring failures");
    check_owners();
    check(rdata == 32'h0000_0006, $sformatf("LOCK_STATUS after ring failures %h", rdata));
    lock_apb(32'h0000_0100, ST_OK);
    lock_tap(32'h0000_0200, ST_OK);
    check_owners();
    check(rdata == 0, "locks not free after ring failures");
  endtask

  // ==========================================================================
  // PENDING and OVERRUN
  // ==========================================================================

  task automatic test_pending();
    int unsigned base_count;
    fixed_delay = 500;
    base_count = executed.size();
    access_scan(0, 1, 16'h0110, 32'h0BAD_F00D, cap);
    tap_tag = !tap_tag;
    tap_poll(cap);
    check(cap.status == ST_PENDING && cap.tag == tap_tag && cap.rdata == 0,
          $sformatf("expected PENDING, saw %s", cap.status.name()));
    tap_wait(cap);
    check(cap.status == ST_OK && cap.tag == tap_tag && !cap.overrun, "result after PENDING");
    check(executed.size() == base_count + 1, "pending write executed once");
    tap_poll(cap);
    check(cap.status == ST_OK && cap.tag == tap_tag, "result stays");

    // Update-DR back to back while pending
    fixed_delay = 1500;
    base_count = executed.size();
    access_scan(0, 0, 16'h0110, 32'h0, cap);
    tap_tag = !tap_tag;
    access_scan(0, 1, 16'h0114, 32'h1111_1111, cap);
    check(cap.status == ST_PENDING && !cap.overrun, "second scan sees PENDING");
    access_scan(0, 1, 16'h0118, 32'h2222_2222, cap);
    check(cap.status == ST_PENDING && cap.overrun, "OVERRUN reported");
    access_scan(1, 0, 16'h0, 32'h0, cap);
    check(cap.status == ST_PENDING && cap.overrun, "second refusal reported");
    tap_poll(cap);
    check(!cap.overrun, "OVERRUN reported twice");
    fixed_delay = 0;
    tap_wait(cap);
    check(cap.status == ST_OK && cap.tag == tap_tag && cap.rdata == 32'h0BAD_F00D,
          "pending read result");
    check(executed.size() == base_count + 1, "refused updates executed");
  endtask

  // Capture-DR reports PENDING, the access ends during the shift, and the
  // Update-DR of that scan is still refused.
  task automatic test_finish_in_shift();
    int unsigned base_count;
    base_count = executed.size();
    fixed_delay = 60;
    access_scan(0, 0, 16'h0100, 32'h0, cap);
    tap_tag = !tap_tag;
    access_scan(0, 1, 16'h0100, 32'h7777_7777, cap, 40);
    check(cap.status == ST_PENDING, $sformatf("capture %s, expected PENDING", cap.status.name()));
    check(executed.size() == base_count + 1, "access did not finish during the scan");
    tap_poll(cap);
    check(cap.status == ST_OK && cap.tag == tap_tag && cap.overrun,
          $sformatf("after refused update: %s tag %0d overrun %0d", cap.status.name(), cap.tag,
                    cap.overrun));
    check(cap.rdata == model.read_word(16'h0100), "kept result data");
    check(executed.size() == base_count + 1, "refused update executed");
    fixed_delay = 0;
    tap_poll(cap);
    check(cap.status == ST_OK && !cap.overrun, "result after OVERRUN cleared");
  endtask

  // ==========================================================================
  // Locks
  // ==========================================================================

  task automatic lock_apb(bit [31:0] value, sno_status_e expect_status);
    apb_access(1, 16'(HUB_LOCK_CTRL), value, 4'hF, status, rdata);
    check(status == expect_status, $sformatf("APB LOCK_CTRL %h gave %s", value, status.name()));
  endtask

  task automatic lock_tap(bit [31:0] value, sno_status_e expect_status);
    tap_access(1, 16'(HUB_LOCK_CTRL), value, status, rdata);
    check(status == expect_status, $sformatf("TAP LOCK_CTRL %h gave %s", value, status.name()));
  endtask

  task automatic check_owners();
    apb_access(0, 16'(HUB_LOCK_STATUS), 32'h0, 4'hF, status, rdata);
    for (int n = 0; n < MAX_CTRL; n++)
      check(owner[n] == model.owner[n], $sformatf("owner_o[%0d] %s", n, owner[n].name()));
  endtask

  task automatic test_locks();
    int unsigned pulses[MAX_CTRL];
    select_ir(IR_ACCESS);
    check_owners();
    check(rdata == 0, "locks not free after reset");
    lock_apb(32'h0000_0003, ST_OK);
    lock_tap(32'h0000_000C, ST_OK);
    check_owners();
    check(rdata == 32'h0000_005A, $sformatf("LOCK_STATUS %h", rdata));
    lock_apb(32'h0000_0001, ST_OK);
    lock_tap(32'h0000_0011, ST_LOCK);
    lock_apb(32'h0000_0014, ST_LOCK);
    lock_apb(32'h0000_0400, ST_LOCK);
    lock_tap(32'h0000_0100, ST_LOCK);
    lock_apb(32'h0000_0800, ST_LOCK);
    lock_tap(32'h0000_0A01, ST_LOCK);
    lock_apb(32'h0000_00F0, ST_OK);
    check_owners();
    check(rdata == 32'h0000_005A, "rejected lock write changed a lock");
    apb_access(1, 16'(HUB_LOCK_STATUS), 32'h0, 4'hF, status, rdata);
    check(status == ST_ILLEGAL, "LOCK_STATUS write");
    apb_access(0, 16'(HUB_LOCK_CTRL), 32'h0, 4'hF, status, rdata);
    check(status == ST_OK && rdata == 0, "LOCK_CTRL read");
    lock_apb(32'h8000_0004, ST_ILLEGAL);
    check_owners();
    check(rdata == 32'h0000_005A, "APB force changed a lock");

    // JTAG force-release of APB locks
    foreach (pulses[n]) pulses[n] = forced_pulses[n];
    lock_tap(32'h8000_0006, ST_OK);
    for (int n = 0; n < MAX_CTRL; n++)
      check(forced_pulses[n] - pulses[n] == (n == 1 ? 1 : 0),
            $sformatf("lock_forced_o[%0d] pulsed %0d times", n, forced_pulses[n] - pulses[n]));
    check_owners();
    check(rdata == 32'h0000_0056, $sformatf("LOCK_STATUS after force %h", rdata));
    tap_access(0, 16'(HUB_LOCK_EVENT), 32'h0, status, rdata);
    check(rdata == 32'h2, $sformatf("LOCK_EVENT %h", rdata));
    apb_access(1, 16'(HUB_LOCK_EVENT), 32'h0000_0001, 4'hF, status, rdata);
    apb_access(0, 16'(HUB_LOCK_EVENT), 32'h0, 4'hF, status, rdata);
    check(rdata == 32'h2, "LOCK_EVENT cleared by a zero bit");
    apb_access(1, 16'(HUB_LOCK_EVENT), 32'h0000_00FF, 4'hF, status, rdata);
    apb_access(0, 16'(HUB_LOCK_EVENT), 32'h0, 4'hF, status, rdata);
    check(rdata == 32'h0, "LOCK_EVENT not cleared");

    // Force with nothing to free, then releases
    foreach (pulses[n]) pulses[n] = forced_pulses[n];
    lock_tap(32'h8000_0008, ST_OK);
    foreach (pulses[n]) check(forced_pulses[n] == pulses[n], "force of a JTAG lock pulsed");
    lock_tap(32'h0000_0F00, ST_LOCK);
    lock_tap(32'h0000_0E00, ST_OK);
    lock_apb(32'h0000_0E00, ST_LOCK);
    lock_apb(32'h0000_0100, ST_OK);
    check_owners();
    check(rdata == 32'h0, "locks not free");
    lock_apb(32'h0000_0101, ST_LOCK);
    lock_apb(32'h0000_000F, ST_OK);
    check_owners();
    check(rdata == 32'h0000_00AA, $sformatf("LOCK_STATUS %h", rdata));
    lock_apb(32'h0000_0F03, ST_OK);
    check_owners();
    check(rdata == 32'h0000_000A, $sformatf("LOCK_STATUS %h", rdata));
    lock_apb(32'h0000_0300, ST_OK);
    check_owners();
  endtask

  task automatic test_lock_reject();
    select_ir(IR_ACCESS);
    lock_apb(32'h0000_0001, ST_OK);
    lock_tap(32'h0000_0002, ST_OK);
    for (int n = 0; n <= NUM_CTRL; n++) begin
      bit [15:0] base = 16'(PAGE_SIZE * (n + 1));
      apb_access(1, base | 16'(CTRL_MASK), 32'h0000_00FF, 4'hF, status, rdata);
      tap_access(1, base | 16'(CTRL_MASK), 32'h0000_0F0F, status, rdata);
      apb_access(0, base | 16'(CTRL_FIFO_POP), 32'h0, 4'hF, status, rdata);
      tap_access(0, base | 16'(CTRL_FIFO_POP) | 16'h2, 32'h0, status, rdata);
      apb_access(0, base | 16'(CTRL_STATUS), 32'h0, 4'hF, status, rdata);
      tap_access(0, base | 16'(CTRL_FIFO_COUNT), 32'h0, status, rdata);
    end
    apb_access(0, 16'hF000, 32'h0, 4'hF, status, rdata);
    check(status == ST_DECODE, "above the last window");
    tap_access(1, 16'h9004, 32'h1, status, rdata);
    check(status == ST_DECODE, "above the last window from the TAP");
    apb_access(1, 16'(HUB_RUN_START), 32'h0000_0001, 4'hF, status, rdata);
    apb_access(1, 16'(HUB_RUN_START), 32'h0000_0003, 4'hF, status, rdata);
    check(status == ST_LOCK, "RUN_START of a JTAG controller from APB");
    tap_access(1, 16'(HUB_RUN_START), 32'h0000_0002, status, rdata);
    tap_access(1, 16'(HUB_RUN_ABORT), 32'h0000_0004, status, rdata);
    check(status == ST_LOCK, "RUN_ABORT of a free controller");
    apb_access(1, 16'(HUB_RUN_ABORT), 32'h0000_0001, 4'hF, status, rdata);
    apb_access(1, 16'(HUB_RUN_ABORT), 32'h0000_0011, 4'hF, status, rdata);
    check(status == ST_LOCK, "RUN_ABORT naming an absent controller");
    apb_access(1, 16'(HUB_RUN_START), 32'h0000_0000, 4'hF, status, rdata);
    apb_access(0, 16'(HUB_RUN_START), 32'h0000_0000, 4'hF, status, rdata);
    tap_access(1, 16'(HUB_RUN_START) | 16'h1, 32'h0000_0100, status, rdata);
    lock_apb(32'h0000_0100, ST_OK);
    lock_tap(32'h0000_0200, ST_OK);
  endtask

  // ==========================================================================
  // TAP and APB contending
  // ==========================================================================

  realtime tap_launch[$];
  realtime apb_start[$];

  task automatic test_contend();
    int unsigned first;
    int unsigned passes;
    int unsigned both_waited;
    select_ir(IR_ACCESS);
    first = executed.size();
    tap_launch.delete();
    apb_start.delete();
    fork
      begin
        for (int i = 0; i < 8; i++) begin
          capture_t result;
          bit write = (i % 2 == 0);
          bit [15:0] addr = (i % 3 == 0) ? 16'h0400 : 16'h0500 + 16'(4 * i);
          access_scan(0, write, addr, 32'hA000_0000 + i, result);
          tap_tag = !tap_tag;
          tap_launch.push_back(last_update);
          tap_wait(result);
          check(result.status == ST_OK && result.tag == tap_tag, "contending TAP access");
          if (!write && addr != 16'h0400)
            check(result.rdata == model.read_word(addr), "contending TAP read data");
        end
      end
      begin
        for (int i = 0; i < 30; i++) begin
          bit [31:0] seen;
          bit slverr;
          realtime started;
          int unsigned waits;
          bit write = (i % 3 == 1);
          bit [15:0] addr = (i % 4 == 0) ? 16'h0400 : 16'h0600 + 16'(4 * (i % 8));
          apb_xfer(write, addr, 32'hB000_0000 + i, 4'hF, seen, slverr, started, waits);
          apb_start.push_back(started);
          check(!slverr, "contending APB access");
          if (!write && addr != 16'h0400)
            check(seen == model.read_word(addr), "contending APB read data");
        end
      end
    join
    check(executed.size() == first + 38, $sformatf("%0d accesses executed, expected 38",
                                                   executed.size() - first));

    // A request that waits at the arbiter sees at most one access of the
    // other source before its own. The window starts once the request has
    // certainly crossed into the core domain.
    both_waited = 0;
    for (int e = first; e < executed.size(); e++) begin
      realtime from;
      int unsigned k;
      bit behind;
      k = 0;
      for (int j = first; j < e; j++) if (executed[j].source == executed[e].source) k++;
      from = (executed[e].source == SRC_JTAG) ? tap_launch[k] + 2 * TCK_HALF + 8 * CLK_HALF :
                                                apb_start[k] + 4 * CLK_HALF;
      passes = 0;
      behind = 0;
      for (int j = first; j < e; j++) begin
        if (executed[j].source != executed[e].source && executed[j].accepted > from) passes++;
        if (executed[j].source != executed[e].source && executed[j].accepted < from &&
            executed[j].finished > from)
          behind = 1;
      end
      check(passes <= 1, $sformatf("%s access passed over %0d times", executed[e].source.name(),
                                   passes));
      both_waited += behind;
    end
    check(both_waited >= 8, $sformatf("only %0d accesses waited for the other source", both_waited));

    // Sweep the APB start across the TAP request until both arrive in one
    // cycle, so the tie rule is exercised.
    fixed_delay = 3;
    first = ties;
    for (int trial = 0; trial < 40 && ties < first + 4; trial++) begin
      int unsigned offset = trial % 4;
      capture_t result;
      bit [31:0] seen;
      bit slverr;
      realtime started;
      int unsigned waits;
      fork
        begin
          access_scan(0, 0, 16'h0404, 32'h0, result);
          tap_tag = !tap_tag;
        end
        begin
          @(posedge dut.hs_req);
          repeat (offset) @(posedge clk);
          apb_xfer(0, 16'h0408, 32'h0, 4'hF, seen, slverr, started, waits);
          check(!slverr && seen == model.read_word(16'h0408), "tie APB read");
        end
      join
      tap_wait(result);
      check(result.status == ST_OK && result.rdata == model.read_word(16'h0404), "tie TAP read");
    end
    check(ties >= first + 4, $sformatf("%0d ties seen in the sweep", ties - first));
    fixed_delay = 0;
  endtask

  // ==========================================================================
  // Resets
  // ==========================================================================

  task automatic test_trst_mid();
    int unsigned base_count;
    select_ir(IR_ACCESS);
    lock_tap(32'h0000_0001, ST_OK);
    fixed_delay = 3000;
    base_count = executed.size();
    access_scan(0, 1, 16'h0700, 32'h5A5A_0001, cap);
    repeat (100) @(posedge clk);
    jtag_reset(37.3);
    tap_tag = 0;
    jtag_idle(1);
    select_ir(IR_ACCESS);
    tap_poll(cap);
    check(cap.status == ST_IDLE && cap.tag == 0 && !cap.overrun, "TAP state after trst");
    wait (executed.size() == base_count + 1);
    check(executed[$].addr == 16'h0700, "core did not finish the dropped access");
    repeat (20) @(posedge clk);
    tap_poll(cap);
    check(cap.status == ST_IDLE, "dropped result reached the TAP");
    fixed_delay = 0;
    tap_access(0, 16'h0700, 32'h0, status, rdata);
    check(rdata == 32'h5A5A_0001, "access after trst");
    check(owner[0] == OWNER_JTAG, "JTAG lock lost in trst");

    // trst while the request is still queued at the arbiter
    fixed_delay = 400;
    base_count = executed.size();
    fork
      apb_access(0, 16'h0704, 32'h0, 4'hF, status, rdata);
      begin
        repeat (20) @(posedge clk);
        access_scan(0, 1, 16'h0708, 32'h5A5A_0002, cap);
        jtag_idle(2);
        repeat (10) @(posedge clk);
        jtag_reset(3.0);
      end
    join
    wait (executed.size() == base_count + 2);
    fixed_delay = 0;
    tap_tag = 0;
    jtag_idle(1);
    select_ir(IR_ACCESS);
    tap_poll(cap);
    check(cap.status == ST_IDLE, "TAP state after second trst");
    tap_access(0, 16'h0708, 32'h0, status, rdata);
    check(rdata == 32'h5A5A_0002, "write dropped by trst not executed");
    lock_tap(32'h0000_0100, ST_OK);
  endtask

  task automatic test_rst_mid();
    int unsigned base_count;
    int unsigned count;
    bit [31:0] seen;
    bit slverr;
    realtime started;
    int unsigned waits;
    select_ir(IR_ACCESS);
    lock_apb(32'h0000_0001, ST_OK);
    lock_tap(32'h0000_0002, ST_OK);

    // APB transfer across a core reset: PREADY stays low, then it runs
    fixed_delay = 300;
    base_count = executed.size();
    fork
      apb_xfer(1, 16'h0800, 32'h0000_8888, 4'hF, seen, slverr, started, waits);
      begin
        repeat (100) @(posedge clk);
        #0.7;
        core_reset_on();
        repeat (50) @(posedge clk);
        check(apb_rsp.pready == 0, "PREADY during reset");
        tap_poll(cap);
        check(cap.status == ST_NOT_READY, $sformatf("capture in reset %s", cap.status.name()));
        access_scan(0, 1, 16'h0804, 32'h0000_4444, cap);
        tap_tag = !tap_tag;
        tap_poll(cap);
        check(cap.status == ST_NOT_READY && cap.tag == tap_tag, "launch in reset");
        core_reset_off();
      end
    join
    check(!slverr && waits > 150, "APB transfer across reset");
    check(executed.size() == base_count + 1 && executed[$].addr == 16'h0800, "APB after reset");
    jtag_idle(4);
    tap_poll(cap);
    check(cap.status == ST_NOT_READY && cap.tag == tap_tag, "result of a launch in reset");
    check_owners();
    check(rdata == 0, "locks not freed by core reset");

    // A pulse shorter than one tck period while a TAP request is high
    for (int variant = 0; variant < 3; variant++) begin
      fixed_delay = 200;
      base_count = executed.size();
      count = dropped;
      access_scan(0, 1, 16'h0810 + 16'(4 * variant), 32'h0000_1000 + variant, cap);
      tap_tag = !tap_tag;
      case (variant)
        0: #(2 * TCK_HALF + 1.0);
        1: #(2 * TCK_HALF + 7 * CLK_HALF);
        default: #(2 * TCK_HALF + 40 * CLK_HALF);
      endcase
      core_reset_on();
      #(5 * CLK_HALF);
      core_reset_off();
      tap_wait(cap);
      check(cap.status == ST_NOT_READY && cap.tag == tap_tag,
            $sformatf("short reset %0d: %s", variant, cap.status.name()));
      repeat (700) @(posedge clk);
      check(executed.size() == base_count, $sformatf("short reset %0d: request executed", variant));
    end
    fixed_delay = 0;
    tap_access(0, 16'h0810, 32'h0, status, rdata);
    check(rdata == model.read_word(16'h0810), "access after short reset");
  endtask

  // ==========================================================================
  // Short core reset swept across a TAP access
  // ==========================================================================

  // JTAG takes of the controller 1 lock
  int unsigned jtag_takes = 0;
  realtime     jtag_take_time;
  bit          ctrl1_jtag = 0;

  always @(owner) begin
    if (owner[1] == OWNER_JTAG && !ctrl1_jtag) begin
      jtag_takes++;
      jtag_take_time = $realtime;
    end
    ctrl1_jtag = (owner[1] == OWNER_JTAG);
  end

  realtime pulse_start;
  realtime pulse_end;

  // Two clk periods long, from the given time after the falling tck edge in
  // Update-DR. The release follows on the second clk edge, as behind the
  // reset synchronizer of the top.
  task automatic pulse_after_update(realtime offset);
    @(posedge dut.update);
    @(negedge tck);
    #(offset);
    pulse_start = $realtime;
    core_reset_on();
    #(4 * CLK_HALF);
    @(posedge clk);
    core_reset_off();
    pulse_end = $realtime;
  endtask

  // A lock write ends in the arbiter and a register read in the core. Every
  // result must carry the new tag. OK must come from exactly one execution
  // with its own data, and NOT_READY from none after the reset.
  task automatic test_rst_sweep();
    int unsigned outcomes[2][2];
    select_ir(IR_ACCESS);
    fixed_delay = 1;
    for (int target = 0; target < 2; target++) begin
      bit write = (target == 0);
      bit [15:0] addr = write ? 16'(HUB_LOCK_CTRL) : 16'h0A00;
      bit [31:0] wdata = write ? 32'h0000_0002 : 32'h0;
      for (int step = 0; step < 40; step++) begin
        int unsigned takes;
        int unsigned base_count;
        int unsigned runs;
        int unsigned runs_after;
        string name;
        name = $sformatf("%s at %0.1f ns", write ? "lock write" : "read", 0.5 + 3.0 * step);
        if (owner[1] == OWNER_JTAG) lock_tap(32'h0000_0200, ST_OK);
        takes      = jtag_takes;
        base_count = executed.size();
        fork
          pulse_after_update(0.5 + 3.0 * step);
          access_scan(0, write, addr, wdata, cap);
        join
        tap_tag = !tap_tag;
        tap_wait(cap);
        repeat (40) @(posedge clk);

        check(cap.tag == tap_tag, $sformatf("%s: tag %0d, expected %0d", name, cap.tag, tap_tag));
        check(!cap.overrun, $sformatf("%s: overrun", name));
        check(cap.status == ST_OK || cap.status == ST_NOT_READY,
              $sformatf("%s: status %s", name, cap.status.name()));
        if (write) begin
          runs       = jtag_takes - takes;
          runs_after = (owner[1] == OWNER_JTAG) ? 1 : 0;
          check(runs <= 1, $sformatf("%s: lock taken %0d times", name, runs));
          if (runs == 1 && owner[1] != OWNER_JTAG)
            check(jtag_take_time < pulse_start, $sformatf("%s: lock lost after the reset", name));
        end else begin
          runs       = executed.size() - base_count;
          runs_after = 0;
          for (int e = base_count; e < executed.size(); e++)
            if (executed[e].accepted > pulse_end) runs_after++;
          check(runs <= 1, $sformatf("%s: executed %0d times", name, runs));
        end
        if (cap.status == ST_OK) begin
          outcomes[target][0]++;
          check(runs == 1, $sformatf("%s: OK after %0d executions", name, runs));
          check(cap.rdata == (write ? 32'h0 : model.read_word(addr)),
                $sformatf("%s: OK with data %h", name, cap.rdata));
        end else if (cap.status == ST_NOT_READY) begin
          outcomes[target][1]++;
          check(runs_after == 0, $sformatf("%s: NOT_READY but executed after the reset", name));
          check(cap.rdata == 0, $sformatf("%s: NOT_READY with data %h", name, cap.rdata));
        end
        if (owner[1] == OWNER_JTAG) model.owner[1] = OWNER_JTAG;
      end
      check(outcomes[target][0] > 0 && outcomes[target][1] > 0,
            $sformatf("%s sweep: %0d OK, %0d NOT_READY", write ? "lock write" : "read",
                      outcomes[target][0], outcomes[target][1]));
      $display("[%0t] %s sweep: %0d OK, %0d NOT_READY", $realtime,
               write ? "lock write" : "read", outcomes[target][0], outcomes[target][1]);
    end
    fixed_delay = 0;
    core_reset(4);
    check_owners();
    check(rdata == 0, "locks not free after the sweep");
  endtask

  // ==========================================================================
  // First cycle after each reset
  // ==========================================================================

  task automatic test_first_cycle();
    logic [IR_W-1:0] captured;
    bit [31:0] seen;
    bit slverr;
    realtime started;
    int unsigned waits;
    int unsigned base_count;

    // APB setup phase in the last reset cycle, access phase in the first
    core_reset_on();
    repeat (5) @(posedge clk);
    apb_req.psel    <= 1'b1;
    apb_req.penable <= 1'b0;
    apb_req.pwrite  <= 1'b1;
    apb_req.paddr   <= 16'h0900;
    apb_req.pwdata  <= 32'h0000_0900;
    apb_req.pstrb   <= 4'hF;
    #0.2;
    rst_n = 1'b1;
    @(posedge clk);
    apb_req.penable <= 1'b1;
    base_count = executed.size();
    do @(negedge clk); while (!apb_rsp.pready);
    slverr = apb_rsp.pslverr;
    @(posedge clk);
    apb_req.psel    <= 1'b0;
    apb_req.penable <= 1'b0;
    check(!slverr && executed.size() == base_count + 1, "APB access in the first cycle after reset");
    apb_access(0, 16'h0900, 32'h0, 4'hF, status, rdata);
    check(rdata == 32'h0000_0900, "first-cycle APB write");

    // TRST released with TMS high, then straight to Shift-IR
    @(negedge tck);
    tms    = 1'b1;
    trst_n = 1'b0;
    @(negedge tck);
    #(TCK_HALF / 2);
    trst_n = 1'b1;
    jtag_step(0, 0);
    jtag_step(1, 0);
    jtag_step(1, 0);
    jtag_step(0, 0);
    jtag_step(0, 0);
    for (int i = 0; i < IR_W; i++) begin
      jtag_step(i == IR_W - 1, IR_ACCESS[i]);
      captured[i] = tdo;
    end
    jtag_step(1, 0);
    jtag_step(0, 0);
    check(captured == 4'b0001, $sformatf("Shift-IR right after trst shifted %b", captured));
    tap_tag = 0;
    tap_access(1, 16'h0904, 32'h0000_0904, status, rdata);
    tap_access(0, 16'h0904, 32'h0, status, rdata);
    check(rdata == 32'h0000_0904, "TAP access after trst");
    seen = 0;
    started = 0;
    waits = 0;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  string test_name;

  task automatic run(string name);
    if (test_name != "all" && test_name != name) return;
    $display("[%0t] test %s", $realtime, name);
    case (name)
      "idcode":         test_idcode();
      "bypass":         test_bypass();
      "tap_rw":         test_tap_rw();
      "apb_rw":         test_apb_rw();
      "pstrb":          test_pstrb();
      "ring_fail":      test_ring_fail();
      "pending":        test_pending();
      "finish_in_shift": test_finish_in_shift();
      "locks":          test_locks();
      "lock_reject":    test_lock_reject();
      "contend":        test_contend();
      "trst_mid":       test_trst_mid();
      "rst_mid":        test_rst_mid();
      "rst_sweep":      test_rst_sweep();
      "first_cycle":    test_first_cycle();
      default:          fail({"unknown test ", name});
    endcase
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    tms = 1'b1;
    #(7.1);
    rst_n  = 1'b0;
    trst_n = 1'b0;
    #(43.0);
    trst_n = 1'b1;
    core_reset_off();
    jtag_idle(2);
    run("idcode");
    run("bypass");
    select_ir(IR_ACCESS);
    run("tap_rw");
    run("apb_rw");
    run("pstrb");
    run("ring_fail");
    run("pending");
    run("finish_in_shift");
    run("locks");
    run("lock_reject");
    run("contend");
    run("trst_mid");
    run("rst_mid");
    run("rst_sweep");
    run("first_cycle");
    repeat (10) @(posedge clk);
    if (errors == 0) $display("PASS tb_access %s, tck offset %0.3f ns", test_name, tck_offset);
    else $fatal(1, "FAIL tb_access %s: %0d errors", test_name, errors);
    $finish;
  end
