// ============================================================================
// tb_ctrl_rom.sv : signature sessions of controller 0 on the ROM build
// ============================================================================

module tb_ctrl_rom;

  import sno_pkg::*;
  import tb_sno_ref_pkg::*;
  import tb_cmp_pkg::*;

  localparam sno_cfg_t CFG = SNO_CFG_ROM;
  localparam int unsigned NUM_COLLARS = int'(CFG.num_ctrl) * int'(CFG.collars_per_ctrl);
  localparam int unsigned COLLARS = int'(CFG.collars_per_ctrl);
  localparam int unsigned M = misr_width(CFG);
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned POLL_LIMIT = 20000;

  // Controller 0: ROM 64x8, single-port 1536x72, ROM 1536x9
  localparam int unsigned ROM_A = 0;
  localparam int unsigned RAM = 1;
  localparam int unsigned ROM_B = 2;

  // RESULT fields
  localparam logic [31:0] PASS = 32'h1;
  localparam logic [31:0] FAIL = 32'h2;
  localparam logic [31:0] ABORTED = 32'h3;
  localparam logic [31:0] PAIR_NA = 32'h200;
  localparam logic [31:0] TRANSPARENT = 32'h2000;
  // held and readback are measurements on a RAM collar
  localparam logic [31:0] RAM_FIELDS = 32'h2FFF;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                           clk;
  logic                           rst_n;
  sno_apb_req_t                   apb_req;
  sno_apb_rsp_t                   apb_rsp;
  sno_otp_req_t                   otp_req;
  sno_otp_rsp_t                   otp_rsp;
  logic                           irq;
  logic                           busy;
  logic                           error;
  logic                           repair_ready;
  logic                           tdo;
  logic                           tdo_en;
  sno_fn_rsp_t  [NUM_COLLARS-1:0] fn_rsp;
  logic         [NUM_COLLARS-1:0] quiesce_req;
  logic         [NUM_COLLARS-1:0] quiesce_ack;
  sno_mem_req_t [NUM_COLLARS-1:0] mem_req;
  sno_mem_rsp_t [NUM_COLLARS-1:0] mem_rsp;

  // The memory ports are indexed by collar, which holds while the build has
  // no CAM collar.
  if (cam_count(CFG) != 0) begin : g_bad_build
    $error("tb_ctrl_rom: the ROM build has CAM collars, whose ports this bench does not drive");
  end

  sno_top #(
      .CFG(CFG)
  ) u_top (
      .clk_i         (clk),
      .rst_n_i       (rst_n),
      .tck_i         (1'b0),
      .trst_n_i      (1'b0),
      .tms_i         (1'b0),
      .tdi_i         (1'b0),
      .tdo_o         (tdo),
      .tdo_en_o      (tdo_en),
      .apb_req_i     (apb_req),
      .apb_rsp_o     (apb_rsp),
      .otp_req_o     (otp_req),
      .otp_rsp_i     (otp_rsp),
      .por_run_i     (1'b0),
      .irq_o         (irq),
      .busy_o        (busy),
      .error_o       (error),
      .repair_ready_o(repair_ready),
      .fn_req_i      ('0),
      .fn_rsp_o      (fn_rsp),
      .quiesce_req_o (quiesce_req),
      .quiesce_ack_i (quiesce_ack),
      .mem_req_o     (mem_req),
      .mem_rsp_i     (mem_rsp)
  );

  tb_otp u_otp (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (otp_req),
      .rsp  (otp_rsp)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // A blocked acknowledge falls, which sends PAUSE and after the timeout
  // ABORT_COLLAR
  logic [NUM_COLLARS-1:0] ack_block;

  always_ff @(posedge clk) quiesce_ack <= quiesce_req & ~ack_block;

  // ==========================================================================
  // Macro models
  // ==========================================================================

  // Reads return the word RL cycles after the request, writes apply their
  // bit enables. Bits at and above the width read zero.
  word_t memory[NUM_COLLARS][MAX_DEPTH];

  for (genvar collar = 0; collar < NUM_COLLARS; collar++) begin : g_macro
    localparam int unsigned LATENCY = int'(CFG.collar[collar].latency);
    localparam int unsigned WIDTH = int'(CFG.collar[collar].width);

    word_t pipe_a[LATENCY];
    word_t pipe_b[LATENCY];

    always_ff @(posedge clk) begin
      pipe_a[0] <= mem_req[collar].a.en ? memory[collar][mem_req[collar].a.addr] & width_mask(
          WIDTH
      ) : 'x;
      pipe_b[0] <= mem_req[collar].b.en ? memory[collar][mem_req[collar].b.addr] & width_mask(
          WIDTH
      ) : 'x;
      for (int stage = 1; stage < LATENCY; stage++) begin
        pipe_a[stage] <= pipe_a[stage-1];
        pipe_b[stage] <= pipe_b[stage-1];
      end
      if (mem_req[collar].a.en && mem_req[collar].a.we) begin
        memory[collar][mem_req[collar].a.addr] <= (memory[collar][mem_req[collar].a.addr] &
                                                   ~mem_req[collar].a.bwe) |
            (mem_req[collar].a.wdata & mem_req[collar].a.bwe);
      end
      if (mem_req[collar].b.en && mem_req[collar].b.we) begin
        memory[collar][mem_req[collar].b.addr] <= (memory[collar][mem_req[collar].b.addr] &
                                                   ~mem_req[collar].b.bwe) |
            (mem_req[collar].b.wdata & mem_req[collar].b.bwe);
      end
    end

    assign mem_rsp[collar].rdata_a = pipe_a[LATENCY-1];
    assign mem_rsp[collar].rdata_b = pipe_b[LATENCY-1];
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  int errors;
  int checks;

  function automatic void fail(string message);
    errors++;
    $error("tb_ctrl_rom: %s", message);
    if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failure");
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  function automatic word_t random_word();
    word_t word;
    for (int unsigned chunk = 0; chunk < DATA_W; chunk += 16) word[chunk+:16] = 16'($urandom);
    return word;
  endfunction

  // Signature of a collar's words read up and then down
  function automatic word_t signature_of(int unsigned collar);
    word_t       state;
    int unsigned depth;
    int unsigned width;
    depth = int'(CFG.collar[collar].depth);
    width = int'(CFG.collar[collar].width);
    state = '0;
    for (int unsigned read = 0; read < 2 * depth; read++) begin
      state =
          misr_next(state, memory[collar][read<depth?read : 2*depth-1-read] & width_mask(width), M);
    end
    return state;
  endfunction

  // Each image is loaded through a copy of one row, because $readmemh into a
  // row of a two-dimensional array does not build under Verilator.
  word_t image[MAX_DEPTH];

  task automatic load_image(string file, int unsigned collar);
    image = memory[collar];
    $readmemh(file, image);
    memory[collar] = image;
  endtask

  // ==========================================================================
  // APB
  // ==========================================================================

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output bit slverr);
    @(negedge clk);
    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite  = write;
    apb_req.paddr   = addr;
    apb_req.pwdata  = wdata;
    apb_req.pstrb   = '1;
    @(negedge clk);
    apb_req.penable = 1'b1;
    forever begin
      @(posedge clk);
      if (apb_rsp.pready) break;
    end
    rdata  = apb_rsp.prdata;
    slverr = apb_rsp.pslverr;
    #1;
    apb_req.psel    = 1'b0;
    apb_req.penable = 1'b0;
  endtask

  function automatic logic [15:0] ctrl_reg(logic [11:0] offset);
    return 16'h1000 + 16'(offset);
  endfunction

  function automatic logic [15:0] expect_reg(int unsigned entry, int unsigned word);
    return ctrl_reg(12'(32'(CTRL_SIG_EXPECT_BASE) + SIG_EXPECT_STRIDE * entry + 4 * word));
  endfunction

  task automatic write(input logic [15:0] addr, input logic [31:0] wdata, input bit refused = 0);
    logic [31:0] rdata;
    bit          slverr;
    apb(1'b1, addr, wdata, rdata, slverr);
    check(slverr == refused, $sformatf(
          "write %h of %h: error %b, expected %b", addr, wdata, slverr, refused));
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] rdata);
    bit slverr;
    apb(1'b0, addr, '0, rdata, slverr);
    check(!slverr, $sformatf("read %h refused", addr));
  endtask

  task automatic read_check(input logic [15:0] addr, input logic [31:0] expected, input string what,
                            input logic [31:0] mask = '1);
    logic [31:0] rdata;
    read(addr, rdata);
    check((rdata & mask) === (expected & mask), $sformatf(
          "%s: %h, expected %h under mask %h", what, rdata, expected, mask));
  endtask

  typedef logic [SIG_WORDS-1:0][31:0] sig_words_t;

  task automatic read_signature(input logic [11:0] base, input word_t expected, input string what);
    sig_words_t words;
    words = sig_words_t'(expected);
    for (int unsigned word = 0; word < SIG_WORDS; word++) begin
      read_check(ctrl_reg(12'(base + 4 * word)), words[word], $sformatf("%s word %0d", what, word));
    end
  endtask

  task automatic write_expect(int unsigned entry, word_t value, bit valid);
    sig_words_t words;
    words = sig_words_t'(value);
    for (int unsigned word = 0; word < SIG_EXPECT_VALID_WORD; word++) begin
      write(expect_reg(entry, word), words[word]);
    end
    write(expect_reg(entry, SIG_EXPECT_VALID_WORD), 32'(valid));
  endtask

  // ==========================================================================
  // Sessions
  // ==========================================================================

  task automatic start(input bit infield = 1'b0);
    write({4'h0, HUB_RUN_START}, 32'h1 | (32'(infield) << RUN_START_INFIELD));
  endtask

  task automatic wait_done();
    logic [31:0] status;
    int          polls;
    polls = 0;
    do begin
      read({4'h0, HUB_RUN_STATUS}, status);
      polls++;
    end while (status[0] && polls < POLL_LIMIT);
    check(!status[0], "controller 0 still running");
  endtask

  task automatic wait_stopped();
    logic [31:0] status;
    int          polls;
    polls = 0;
    do begin
      read(ctrl_reg(CTRL_STATUS), status);
      polls++;
    end while (status[1:0] != 2'd2 && status[1:0] != 2'd3 && polls < POLL_LIMIT);
    check(status[1:0] == 2'd2, $sformatf("STATUS %h, expected STOPPED", status));
  endtask

  task automatic check_results(logic [31:0] rom_a, logic [31:0] ram, logic [31:0] rom_b,
                               string what);
    read_check(ctrl_reg(12'(CTRL_RESULT_BASE + 4 * ROM_A)), rom_a, {what, ", RESULT of ROM 0"});
    read_check(ctrl_reg(12'(CTRL_RESULT_BASE + 4 * RAM)), ram, {what, ", RESULT of the RAM"},
               RAM_FIELDS);
    read_check(ctrl_reg(12'(CTRL_RESULT_BASE + 4 * ROM_B)), rom_b, {what, ", RESULT of ROM 2"});
  endtask

  // The fail record of a signature mismatch: every field zero but these
  task automatic check_record(int unsigned collar, string what);
    read_check(ctrl_reg(CTRL_FIFO_COUNT), 32'd1, {what, ", FIFO_COUNT"});
    read_check(ctrl_reg(CTRL_FIFO_POP), 32'h0, {what, ", record word 0"});
    read_check(ctrl_reg(CTRL_FIFO_HIGH), 32'h9000_0000 | 32'(collar << 8), {what, ", record word 1"
               });
  endtask

  // ALLOC of a ROM collar is its grant entry, with no spare used
  task automatic check_alloc(int unsigned collar, string what);
    for (int unsigned word = 0; word < 3; word++) begin
      read_check(ctrl_reg(12'(CTRL_ALLOC_BASE + 16 * collar + 4 * word)), 32'h0, $sformatf(
                 "%s, ALLOC word %0d", what, word));
    end
    read_check(ctrl_reg(12'(CTRL_ALLOC_BASE + 16 * collar + 12)), 32'h0, {what, ", ALLOC status"},
               32'h6);
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    logic        [31:0] value;
    word_t              rom_a;
    word_t              rom_b;
    word_t              ram_sig;
    word_t              seen;
    int unsigned        word;
    word_t              original[MAX_DEPTH];

    errors    = 0;
    checks    = 0;
    apb_req   = '0;
    ack_block = '0;
    rst_n   = 1'b0;

    // Contents: the images of the ROMs and random words in the RAMs
    foreach (memory[collar, address]) memory[collar][address] = random_word();
    load_image("dv/tests/cases/rom_d64_w8.hex", 0);
    load_image("dv/tests/cases/rom_d1536_w9.hex", 2);
    load_image("dv/tests/cases/rom_d16384_w144.hex", 3);
    rom_a = word_t'(CFG.collar[ROM_A].rom_signature);
    rom_b = word_t'(CFG.collar[ROM_B].rom_signature);
    check(signature_of(ROM_A) == rom_a && signature_of(ROM_B) == rom_b,
          "a ROM image does not give its build constant");

    repeat (4) @(posedge clk);
    #2 rst_n = 1'b1;

    // Power-up load, then the lock of controller 0
    do read({4'h0, HUB_FUSE_STATUS}, value); while (!value[5]);
    write({4'h0, HUB_LOCK_CTRL}, 32'h1);

    // A normal session over both ROMs: PASS, no repair, SIG_LAST on the last
    write(ctrl_reg(CTRL_SESSION), 32'h0);
    write(ctrl_reg(CTRL_MASK), 32'b101);
    start();
    wait_done();
    check_results(PASS, 32'h0, PASS, "ROM session");
    check_alloc(ROM_A, "ROM session");
    read_check(ctrl_reg(CTRL_FAIL_COUNT), 32'd0, "ROM session, FAIL_COUNT");
    read_check(ctrl_reg(CTRL_SIG_INFO), 32'h0090_0000, "ROM session, SIG_INFO");
    read_check(ctrl_reg(CTRL_SIG_LAST_INFO), 32'h1 | (ROM_B << 4), "ROM session, SIG_LAST_INFO");
    read_signature(CTRL_SIG_LAST_BASE, rom_b, "ROM session, SIG_LAST");

    // One changed bit of ROM 0 makes it FAIL with one signature record
    word = $urandom_range(0, int'(CFG.collar[ROM_A].depth) - 1);
    memory[ROM_A][word][$urandom_range(0, int'(CFG.collar[ROM_A].width)-1)] ^= 1'b1;
    seen = signature_of(ROM_A);
    write(ctrl_reg(CTRL_MASK), 32'b001);
    start();
    wait_done();
    check_results(FAIL, 32'h0, 32'h0, "ROM fault");
    read_check(ctrl_reg(CTRL_FAIL_COUNT), 32'd1, "ROM fault, FAIL_COUNT");
    check_record(ROM_A, "ROM fault");
    read_check(ctrl_reg(CTRL_SIG_INFO), 32'h0090_0001 | (ROM_A << 4), "ROM fault, SIG_INFO");
    read_signature(CTRL_SIG_PRED_BASE, rom_a, "ROM fault, SIG_PRED");
    read_signature(CTRL_SIG_SEEN_BASE, seen, "ROM fault, SIG_SEEN");
    read_check(ctrl_reg(CTRL_SIG_LAST_INFO), 32'h3 | (ROM_A << 4), "ROM fault, SIG_LAST_INFO");
    read_signature(CTRL_SIG_LAST_BASE, seen, "ROM fault, SIG_LAST");

    // DIAG_STOP 1: STOPPED after the compare with the RESULT held, and a
    // resume with the restart enable set is a plain resume
    write(ctrl_reg(CTRL_MASK), 32'b101);
    write(ctrl_reg(CTRL_DIAG_STOP), 32'd1);
    start();
    wait_stopped();
    check_results(32'h0, 32'h0, 32'h0, "ROM stop");
    read_check(ctrl_reg(CTRL_RESUME_POINT), 32'h10, "ROM stop, RESUME_POINT");
    read_check(ctrl_reg(CTRL_RESUME_ADDR), 32'h0, "ROM stop, RESUME_ADDR");
    read_check(ctrl_reg(CTRL_FAIL_COUNT), 32'd1, "ROM stop, FAIL_COUNT");
    write(ctrl_reg(CTRL_DIAG_CTRL), 32'h101);
    wait_done();
    check_results(FAIL, 32'h0, PASS, "ROM resume");
    read_check(ctrl_reg(CTRL_FAIL_COUNT), 32'd1, "ROM resume, FAIL_COUNT");
    write(ctrl_reg(CTRL_DIAG_CTRL), 32'h0);
    write(ctrl_reg(CTRL_DIAG_STOP), 32'd0);

    // A PAUSE inside the pass of ROM 2 holds the MISR, so the pass still
    // matches
    write(ctrl_reg(CTRL_MASK), 32'b100);
    start();
    repeat (900) @(posedge clk);
    ack_block[ROM_B] = 1'b1;
    repeat (300) @(posedge clk);
    ack_block[ROM_B] = 1'b0;
    wait_done();
    check_results(32'h0, 32'h0, PASS, "ROM pause");
    read_check(ctrl_reg(CTRL_SIG_LAST_INFO), 32'h1 | (ROM_B << 4), "ROM pause, SIG_LAST_INFO");
    read_signature(CTRL_SIG_LAST_BASE, rom_b, "ROM pause, SIG_LAST");

    // An ABORT_COLLAR after the quiesce timeout, and a RUN_ABORT, cut the pass
    // off: ABORTED with the reason, no compare and no record
    start();
    repeat (900) @(posedge clk);
    ack_block[ROM_B] = 1'b1;
    wait_done();
    ack_block[ROM_B] = 1'b0;
    check_results(32'h0, 32'h0, ABORTED | (ERR_QUIESCE_TIMEOUT << 5), "ROM quiesce timeout");
    read_check(ctrl_reg(CTRL_SIG_LAST_INFO), 32'h0, "ROM quiesce timeout, SIG_LAST_INFO");
    read_check(ctrl_reg(CTRL_FAIL_COUNT), 32'd0, "ROM quiesce timeout, FAIL_COUNT");
    start();
    repeat (1500) @(posedge clk);
    write({4'h0, HUB_RUN_ABORT}, 32'h1);
    wait_done();
    check_results(32'h0, 32'h0, ABORTED | (ERR_ABORTED << 5), "ROM abort");
    read_check(ctrl_reg(CTRL_SIG_LAST_INFO), 32'h0, "ROM abort, SIG_LAST_INFO");
    read_check(ctrl_reg(CTRL_FAIL_COUNT), 32'd0, "ROM abort, FAIL_COUNT");

    // SIGNATURE refused outside a transparent session, also in-field
    write(ctrl_reg(CTRL_PAIR_BASE), 32'(ALG_SIGNATURE));
    start();
    wait_done();
    read_check(ctrl_reg(CTRL_STATUS), 32'h0080_0103, "refusal, STATUS", 32'h00E0_0F03);
    check_results(32'h0, 32'h0, 32'h0, "refusal");
    start(1'b1);
    wait_done();
    read_check(ctrl_reg(CTRL_STATUS), 32'h0080_0C03, "in-field refusal, STATUS", 32'h00E0_0F03);

    // Transparent session with a SIGNATURE pair on the RAM against SIG_EXPECT
    ram_sig = signature_of(RAM);
    write_expect(RAM, ram_sig, 1'b1);
    write(ctrl_reg(CTRL_SESSION), 32'h2);
    write(ctrl_reg(CTRL_MASK), 32'b111);
    start();
    write(expect_reg(RAM, 0), 32'h0, 1'b1);
    write(expect_reg(RAM, SIG_EXPECT_VALID_WORD), 32'h0, 1'b1);
    wait_done();
    check_results(TRANSPARENT | FAIL, TRANSPARENT | PASS, TRANSPARENT | PASS,
                  "transparent session");
    read_check(ctrl_reg(CTRL_FAIL_COUNT), 32'd1, "transparent session, FAIL_COUNT");
    read_check(ctrl_reg(CTRL_SIG_LAST_INFO), 32'h1 | (ROM_B << 4),
               "transparent session, SIG_LAST_INFO");
    read_signature(12'(CTRL_SIG_EXPECT_BASE + SIG_EXPECT_STRIDE * RAM), ram_sig,
                   "SIG_EXPECT after a BUSY write");

    // A wrong expected value makes the pair FAIL with its record
    write(expect_reg(RAM, 1), ram_sig[63:32] ^ 32'h0000_0100);
    write(ctrl_reg(CTRL_MASK), 32'b010);
    start();
    wait_done();
    check_results(32'h0, TRANSPARENT | FAIL, 32'h0, "wrong expected value");
    check_record(RAM, "wrong expected value");
    read_check(ctrl_reg(CTRL_SIG_INFO), 32'h0090_0001 | (RAM << 4),
               "wrong expected value, SIG_INFO");
    read_signature(CTRL_SIG_SEEN_BASE, ram_sig, "wrong expected value, SIG_SEEN");
    read_check(ctrl_reg(12'(CTRL_SIG_PRED_BASE + 4)), ram_sig[63:32] ^ 32'h0000_0100,
               "wrong expected value, SIG_PRED word 1");
    read_check(ctrl_reg(CTRL_SIG_LAST_INFO), 32'h3 | (RAM << 4),
               "wrong expected value, SIG_LAST_INFO");

    // Without a valid entry the pair is skipped
    write(expect_reg(RAM, SIG_EXPECT_VALID_WORD), 32'h0);
    start();
    wait_done();
    check_results(32'h0, TRANSPARENT | PASS | PAIR_NA, 32'h0, "entry not valid");
    read_check(ctrl_reg(CTRL_FAIL_COUNT), 32'd0, "entry not valid, FAIL_COUNT");
    read_check(ctrl_reg(CTRL_SIG_LAST_INFO), 32'h0, "entry not valid, SIG_LAST_INFO");

    // A SIGNATURE pair and then MATS+: an abort in the test pass of MATS+
    // still runs its restore sweep, after the signature pass compared
    write(expect_reg(RAM, 1), ram_sig[63:32]);
    write(expect_reg(RAM, SIG_EXPECT_VALID_WORD), 32'h1);
    write(ctrl_reg(12'(CTRL_PAIR_BASE + 4)), 32'(ALG_MATS_PLUS));
    write(ctrl_reg(CTRL_PAIR_COUNT), 32'd2);
    for (int unsigned address = 0; address < CFG.collar[RAM].depth; address++) begin
      original[address] = memory[RAM][address] & width_mask(CFG.collar[RAM].width);
    end
    start();
    repeat (5 * CFG.collar[RAM].depth + 3000) @(posedge clk);
    write({4'h0, HUB_RUN_ABORT}, 32'h1);
    wait_done();
    check_results(32'h0, TRANSPARENT | ABORTED | (ERR_ABORTED << 5), 32'h0,
                  "abort after SIGNATURE");
    read_check(ctrl_reg(CTRL_SIG_LAST_INFO), 32'h1 | (RAM << 4),
               "abort after SIGNATURE, SIG_LAST_INFO");
    read_signature(CTRL_SIG_LAST_BASE, ram_sig, "abort after SIGNATURE, SIG_LAST");
    read_check(ctrl_reg(CTRL_FAIL_COUNT), 32'd0, "abort after SIGNATURE, FAIL_COUNT");
    for (int unsigned address = 0; address < CFG.collar[RAM].depth; address++) begin
      if ((memory[RAM][address] & width_mask(CFG.collar[RAM].width)) !== original[address]) begin
        fail($sformatf(
             "abort after SIGNATURE: word %0d is %h after the restore sweep, %h at the start",
             address,
             memory[RAM][address],
             original[address]
             ));
        break;
      end
    end
    checks++;

    check(checks > 80, $sformatf("only %0d checks", checks));
    if (errors != 0) $fatal(1, "tb_ctrl_rom: %0d errors in %0d checks", errors, checks);
    $display("PASS tb_ctrl_rom: %0d checks of ROM, SIGNATURE, stop and refusal sessions", checks);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "tb_ctrl_rom: watchdog after %0d cycles", WATCHDOG);
  end

endmodule
