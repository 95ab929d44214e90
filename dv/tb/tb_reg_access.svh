// ============================================================================
// tb_reg_access.svh : JTAG and APB drivers and the register layer
// ============================================================================

// ============================================================================
// Error reporting
// ============================================================================

int unsigned tb_errors;
int unsigned tb_error_limit = 40;

// With +stop_on_fail the run ends at the first failure, which is all that a
// planted fault needs to be found
function automatic void tb_fail(string message);
  tb_errors++;
  if (tb_errors <= tb_error_limit) $display("FAIL: %0t %s", $time, message);
  if (tb_errors == tb_error_limit) $display("FAIL: further errors not printed");
  if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failure");
endfunction

function automatic void tb_check(bit condition, string message);
  if (!condition) tb_fail(message);
endfunction

// ============================================================================
// Port base
// ============================================================================

class reg_port;
  sno_src_e    source;
  // APB reports only an error flag, so its status is OK or ILLEGAL
  bit          exact_status;
  int unsigned accesses;

  virtual task access(bit write, logic [15:0] addr, logic [31:0] wdata,
                      output sno_status_e status, output logic [31:0] rdata);
    status = ST_ILLEGAL;
    rdata  = '0;
  endtask
endclass

// ============================================================================
// APB4 driver
// ============================================================================

class apb_driver extends reg_port;
  virtual tb_apb_if vif;
  int unsigned      timeout_cycles = 20000;
  logic [3:0]       strobe         = 4'hF;
  int unsigned      last_wait_states;

  function new(virtual tb_apb_if vif);
    this.vif     = vif;
    source       = SRC_APB;
    exact_status = 1'b0;
  endfunction

  function void idle();
    vif.req = '0;
  endfunction

  virtual task access(bit write, logic [15:0] addr, logic [31:0] wdata,
                      output sno_status_e status, output logic [31:0] rdata);
    int unsigned waits;
    @(negedge vif.clk);
    vif.req.psel    = 1'b1;
    vif.req.penable = 1'b0;
    vif.req.pwrite  = write;
    vif.req.paddr   = addr;
    vif.req.pwdata  = write ? wdata : 32'h0;
    vif.req.pstrb   = write ? strobe : 4'h0;
    vif.req.pprot   = 3'h0;
    @(negedge vif.clk);
    vif.req.penable = 1'b1;
    waits = 0;
    forever begin
      @(posedge vif.clk);
      if (vif.rsp.pready === 1'b1) break;
      waits++;
      if (waits > timeout_cycles) begin
        tb_fail($sformatf("APB access to %h: no PREADY after %0d cycles", addr, waits));
        break;
      end
    end
    last_wait_states = waits;
    rdata  = vif.rsp.prdata;
    status = (vif.rsp.pslverr === 1'b0) ? ST_OK : ST_ILLEGAL;
    if (waits == 0) tb_fail($sformatf("APB access to %h completed without a wait state", addr));
    @(negedge vif.clk);
    vif.req = '0;
    accesses++;
  endtask
endclass

// ============================================================================
// JTAG driver
// ============================================================================

class jtag_driver extends reg_port;
  virtual tb_jtag_if vif;
  logic [IR_W-1:0]   current_ir;
  bit                ir_known;
  bit                tag;
  bit                overrun_seen;
  int unsigned       max_polls = 4000;
  int unsigned       last_polls;

  function new(virtual tb_jtag_if vif);
    this.vif     = vif;
    source       = SRC_JTAG;
    exact_status = 1'b1;
  endfunction

  task clock(bit tms, bit tdi, output bit tdo);
    @(negedge vif.tck);
    vif.tms = tms;
    vif.tdi = tdi;
    @(posedge vif.tck);
    tdo = vif.tdo;
  endtask

  task clock_tms(bit tms);
    bit tdo;
    clock(tms, 1'b0, tdo);
  endtask

  // Holds TMS high across the release of trst_n
  task reset(bit pulse_trst = 1);
    if (pulse_trst) begin
      vif.tms    = 1'b1;
      vif.tdi    = 1'b0;
      vif.trst_n = 1'b0;
      repeat (2) @(posedge vif.tck);
      @(negedge vif.tck);
      vif.trst_n = 1'b1;
    end
    repeat (5) clock_tms(1'b1);
    clock_tms(1'b0);
    ir_known = 1'b0;
    tag      = 1'b0;
  endtask

  // Starts and ends in Run-Test/Idle
  task ir_scan(logic [IR_W-1:0] ir, output logic [IR_W-1:0] captured);
    bit tdo;
    clock_tms(1'b1);
    clock_tms(1'b1);
    clock_tms(1'b0);
    clock_tms(1'b0);
    for (int i = 0; i < IR_W; i++) begin
      clock(i == IR_W - 1, ir[i], tdo);
      captured[i] = tdo;
    end
    clock_tms(1'b1);
    clock_tms(1'b0);
    current_ir = ir;
    ir_known   = 1'b1;
  endtask

  task dr_scan(int unsigned bits, logic [63:0] data_in, output logic [63:0] data_out);
    bit tdo;
    data_out = '0;
    clock_tms(1'b1);
    clock_tms(1'b0);
    clock_tms(1'b0);
    for (int i = 0; i < bits; i++) begin
      clock(i == bits - 1, data_in[i], tdo);
      data_out[i] = tdo;
    end
    clock_tms(1'b1);
    clock_tms(1'b0);
  endtask

  task select(logic [IR_W-1:0] ir);
    logic [IR_W-1:0] captured;
    if (!ir_known || current_ir != ir) begin
      ir_scan(ir, captured);
      // IEEE 1149.1 requires the two low bits of the captured IR to be 01
      if (captured[1:0] !== 2'b01) tb_fail($sformatf("IR capture %b, low bits not 01", captured));
    end
  endtask

  task read_idcode(output logic [31:0] idcode);
    logic [63:0] out;
    select(IR_IDCODE);
    dr_scan(32, '0, out);
    idcode = out[31:0];
  endtask

  // One ACCESS scan. Returns the word loaded at Capture-DR.
  task access_scan(bit poll, bit write, logic [15:0] addr, logic [31:0] wdata,
                   output sno_access_out_t captured);
    sno_access_in_t word;
    logic [63:0]    out;
    select(IR_ACCESS);
    word.poll  = poll;
    word.write = write;
    word.addr  = addr;
    word.wdata = wdata;
    dr_scan(ACCESS_DR_W, 64'(word), out);
    captured = sno_access_out_t'(out[ACCESS_DR_W-1:0]);
    if (captured.overrun) overrun_seen = 1'b1;
    if (captured.zero !== '0) tb_fail($sformatf("ACCESS capture has nonzero bits 49:38: %h", out));
  endtask

  virtual task access(bit write, logic [15:0] addr, logic [31:0] wdata,
                      output sno_status_e status, output logic [31:0] rdata);
    sno_access_out_t captured;
    access_scan(1'b0, write, addr, wdata, captured);
    if (captured.status == ST_PENDING) begin
      tb_fail($sformatf("JTAG launch to %h met a pending access", addr));
    end
    tag = ~tag;
    last_polls = 0;
    forever begin
      repeat (2) clock_tms(1'b0);
      access_scan(1'b1, 1'b0, '0, '0, captured);
      last_polls++;
      if (captured.status !== ST_PENDING && captured.tag === tag) break;
      if (captured.status !== ST_PENDING && captured.tag !== tag) begin
        tb_fail($sformatf("JTAG access to %h: result tag %b, expected %b (status %0d)", addr,
                          captured.tag, tag, captured.status));
        break;
      end
      if (last_polls > max_polls) begin
        tb_fail($sformatf("JTAG access to %h still PENDING after %0d polls", addr, last_polls));
        break;
      end
    end
    status = captured.status;
    rdata  = captured.rdata;
    accesses++;
  endtask
endclass

// ============================================================================
// Register layer
// ============================================================================

class reg_layer;
  reg_port     port;
  sno_status_e last_status;

  function new(reg_port port);
    this.port = port;
  endfunction

  static function logic [15:0] ctrl_addr(int unsigned ctrl, logic [11:0] offset);
    return 16'(PAGE_SIZE * (ctrl + 1)) + 16'(offset);
  endfunction

  function string source_name();
    return port.source == SRC_JTAG ? "JTAG" : "APB";
  endfunction

  function void check_status(logic [15:0] addr, bit write, sno_status_e expected,
                             sno_status_e seen);
    bit match;
    match = port.exact_status ? (seen == expected) : ((seen == ST_OK) == (expected == ST_OK));
    if (!match) begin
      tb_fail($sformatf("%s %s %h: status %s, expected %s", source_name(),
                        write ? "write" : "read", addr, seen.name(), expected.name()));
    end
  endfunction

  task write(logic [15:0] addr, logic [31:0] data, sno_status_e expected = ST_OK);
    logic [31:0] rdata;
    port.access(1'b1, addr, data, last_status, rdata);
    check_status(addr, 1'b1, expected, last_status);
  endtask

  task read(logic [15:0] addr, output logic [31:0] data, input sno_status_e expected = ST_OK);
    port.access(1'b0, addr, '0, last_status, data);
    check_status(addr, 1'b0, expected, last_status);
    if (last_status != ST_OK && data !== '0) begin
      tb_fail($sformatf("%s read %h rejected with data %h, not zero", source_name(), addr, data));
    end
  endtask

  task read_check(logic [15:0] addr, logic [31:0] expected, string what,
                  logic [31:0] mask = '1);
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask)) begin
      tb_fail($sformatf("%s: read %h from %h, expected %h (mask %h)", what, data, addr, expected,
                        mask));
    end
  endtask

  // Reads until (data & mask) == value
  task poll(logic [15:0] addr, logic [31:0] mask, logic [31:0] value, int unsigned max_reads,
            output bit ok, output logic [31:0] data);
    ok = 1'b0;
    for (int i = 0; i < max_reads; i++) begin
      read(addr, data);
      if ((data & mask) == value) begin
        ok = 1'b1;
        break;
      end
    end
  endtask

  task lock(logic [7:0] acquire, logic [7:0] release_mask = 8'h0, bit force_free = 1'b0,
            sno_status_e expected = ST_OK);
    write({4'h0, HUB_LOCK_CTRL}, {force_free, 15'h0, release_mask, acquire}, expected);
  endtask

  // ==========================================================================
  // Signature registers
  // ==========================================================================

  static function logic [15:0] sig_expect_addr(int unsigned ctrl, int unsigned entry,
                                               int unsigned word);
    return ctrl_addr(ctrl, CTRL_SIG_EXPECT_BASE + 12'(SIG_EXPECT_STRIDE * entry + 4 * word));
  endfunction

  // Signature words in order, then the valid word. Every write expects the
  // same status.
  task write_sig_expect(int unsigned ctrl, int unsigned entry,
                        logic [MISR_MAX_W-1:0] signature, bit valid,
                        sno_status_e expected = ST_OK);
    logic [32*SIG_WORDS-1:0] words;
    words = (32 * SIG_WORDS)'(signature);
    for (int w = 0; w < SIG_WORDS; w++) begin
      write(sig_expect_addr(ctrl, entry, w), words[32*w+:32], expected);
    end
    write(sig_expect_addr(ctrl, entry, SIG_EXPECT_VALID_WORD), {31'h0, valid}, expected);
  endtask

  task read_sig_expect(int unsigned ctrl, int unsigned entry,
                       output logic [MISR_MAX_W-1:0] signature,
                       output logic [31:0] valid_word);
    logic [32*SIG_WORDS-1:0] words;
    for (int w = 0; w < SIG_WORDS; w++) read(sig_expect_addr(ctrl, entry, w), words[32*w+:32]);
    read(sig_expect_addr(ctrl, entry, SIG_EXPECT_VALID_WORD), valid_word);
    signature = MISR_MAX_W'(words);
    if (words[32*SIG_WORDS-1:MISR_MAX_W] !== '0) begin
      tb_fail($sformatf("SIG_EXPECT[%0d] of controller %0d has bits set above bit %0d: %h", entry,
                        ctrl, MISR_MAX_W - 1, words));
    end
  endtask

  // SIG_LAST_INFO and the five SIG_LAST words
  task read_sig_last(int unsigned ctrl, output logic [31:0] info,
                     output logic [MISR_MAX_W-1:0] signature);
    logic [32*SIG_WORDS-1:0] words;
    read(ctrl_addr(ctrl, CTRL_SIG_LAST_INFO), info);
    for (int w = 0; w < SIG_WORDS; w++) read(ctrl_addr(ctrl, CTRL_SIG_LAST_BASE + 12'(4 * w)), words[32*w+:32]);
    signature = MISR_MAX_W'(words);
    if (words[32*SIG_WORDS-1:MISR_MAX_W] !== '0) begin
      tb_fail($sformatf("SIG_LAST of controller %0d has bits set above bit %0d: %h", ctrl,
                        MISR_MAX_W - 1, words));
    end
  endtask
endclass
