// ============================================================================
// tb_collar_cam_bench.sv : one CAM collar with its macro and checks
// ============================================================================

module tb_collar_cam_bench #(
    parameter sno_pkg::sno_cfg_t CFG  = sno_pkg::SNO_CFG_CAM,
    parameter int unsigned       GIDX = 0
) (
    input  logic clk,
    input  logic rst_n,
    output logic done_o,
    output int   errors_o
);

  import sno_pkg::*;
  import tb_sno_ref_pkg::*;

  localparam sno_collar_cfg_t GEOM = CFG.collar[GIDX];
  localparam int unsigned LOCAL = GIDX % int'(CFG.collars_per_ctrl);
  localparam int unsigned LATENCY = int'(GEOM.latency);
  localparam int unsigned ENTRIES = int'(GEOM.depth);
  localparam int unsigned WIDTH = int'(GEOM.width);
  localparam int unsigned ENTRY_BITS = cam_addr_bits(ENTRIES);
  localparam int unsigned RSP_WIDTH = cam_rsp_width(ENTRIES);

  // ==========================================================================
  // Collar and macro
  // ==========================================================================

  sno_cam_req_t    fn_req;
  sno_cam_fn_rsp_t fn_rsp;
  sno_cam_req_t    mem_req;
  sno_cam_rsp_t    mem_rsp;
  sno_tbus_req_t   tbus_req;
  sno_tbus_rsp_t   tbus_rsp;

  sno_collar_cam #(
      .CFG (CFG),
      .GIDX(GIDX)
  ) u_dut (
      .clk_i     (clk),
      .rst_n_i   (rst_n),
      .fn_req_i  (fn_req),
      .fn_rsp_o  (fn_rsp),
      .mem_req_o (mem_req),
      .mem_rsp_i (mem_rsp),
      .tbus_req_i(tbus_req),
      .tbus_rsp_o(tbus_rsp)
  );

  tb_collar_cam_macro #(
      .GEOM(GEOM)
  ) u_macro (
      .clk_i  (clk),
      .rst_n_i(rst_n),
      .req_i  (mem_req),
      .rsp_o  (mem_rsp)
  );

  // ==========================================================================
  // Reference state
  // ==========================================================================

  // A search on its way back: the response word due on the test bus, or the
  // macro outputs due on the functional port
  typedef struct {
    int    due;
    bit    test;
    word_t word;
    bit    checked_pattern;
    word_t pattern;
  } search_t;

  word_t        mask;
  word_t        shadow_word           [ENTRIES];
  bit           shadow_valid          [ENTRIES];
  bit           shadow_known          [ENTRIES];
  search_t      searches              [      $];
  int           cycle;
  int           errors;
  int           last_fn_search;
  bit           own_gnt_model;
  sno_cam_req_t test_next;
  bit           pattern_next;
  word_t        pattern_word_next;
  int           fn_searches_checked;
  int           test_searches_checked;
  int           pattern_checks;
  int           test_writes;
  int           fn_writes;
  int           drain_waits;
  int           hits_seen;
  int           multi_seen;

  function automatic void fail(string message);
    errors++;
    $error("CAM collar %0d cycle %0d: %s", GIDX, cycle, message);
    if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failure");
  endfunction

  function automatic word_t random_word();
    word_t word;
    for (int unsigned chunk = 0; chunk < DATA_W; chunk += 16) word[chunk+:16] = 16'($urandom);
    return word;
  endfunction

  // Response word of the shadow content for a key, in the layout of the test
  // bus. Entries whose content is not known yet make it unknown.
  function automatic bit shadow_search(word_t key, output word_t word);
    int unsigned count;
    int          lowest;
    word   = '0;
    count  = 0;
    lowest = -1;
    for (int e = 0; e < int'(ENTRIES); e++) begin
      if (!shadow_known[e]) return 1'b0;
      if (shadow_valid[e] && ((shadow_word[e] ^ key) & mask) == '0) begin
        word[e] = 1'b1;
        if (lowest < 0) lowest = e;
        count++;
      end
    end
    if (lowest >= 0) begin
      for (int unsigned b = 0; b < ENTRY_BITS; b++) word[ENTRIES+b] = lowest[b];
    end
    word[ENTRIES+ENTRY_BITS]   = count != 0;
    word[ENTRIES+ENTRY_BITS+1] = count > 1;
    return 1'b1;
  endfunction

  function automatic word_t rsp_word(sno_cam_rsp_t rsp);
    word_t word;
    word = '0;
    for (int e = 0; e < int'(ENTRIES); e++) word[e] = rsp.match[e];
    for (int unsigned b = 0; b < ENTRY_BITS; b++) word[ENTRIES+b] = rsp.addr[b];
    word[ENTRIES+ENTRY_BITS]   = rsp.hit;
    word[ENTRIES+ENTRY_BITS+1] = rsp.multi;
    return word;
  endfunction

  // ==========================================================================
  // Words and descriptors
  // ==========================================================================

  // Solid or intra-word k, built here bit by bit and not by sno_bg
  function automatic word_t cam_word(sno_bg_e bg, int unsigned intra_k, bit invert);
    word_t word;
    word = '0;
    for (int unsigned b = 0; b < WIDTH; b++) begin
      if (bg == BG_INTRA && intra_k != 0) word[b] = b[intra_k-1] ^ invert;
      else word[b] = invert;
    end
    return word;
  endfunction

  function automatic sno_desc_t cam_desc(sno_bg_e bg, int unsigned intra_k, bit invert);
    sno_desc_t desc;
    desc         = '0;
    desc.bg      = bg;
    desc.intra_k = 4'(intra_k);
    desc.invert  = invert;
    desc.wmask   = WMASK_ALL;
    return desc;
  endfunction

  function automatic sno_tbus_req_t tbus_idle(bit own, int unsigned collar);
    sno_tbus_req_t request;
    request        = '0;
    request.own    = own;
    request.collar = COLLAR_W'(collar);
    return request;
  endfunction

  function automatic sno_tbus_req_t tbus_write(int unsigned entry, sno_desc_t desc, bit valid);
    sno_tbus_req_t request;
    request                   = tbus_idle(1'b1, LOCAL);
    request.op.en             = 1'b1;
    request.op.we             = 1'b1;
    request.op.addr           = ADDR_W'(entry);
    request.op.desc           = desc;
    request.op.desc.cam_valid = valid;
    return request;
  endfunction

  function automatic sno_tbus_req_t tbus_search(int unsigned index, sno_desc_t desc,
                                                sno_cam_mode_e mode, bit flip = 1'b0);
    sno_tbus_req_t request;
    request                  = tbus_idle(1'b1, LOCAL);
    request.op.en            = 1'b1;
    request.op.we            = 1'b0;
    request.op.addr          = ADDR_W'(index);
    request.op.desc          = desc;
    request.op.desc.cam_mode = mode;
    request.op.desc.cam_flip = flip;
    return request;
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // Keys are mostly stored words, so that searches hit one or several entries.
  function automatic word_t random_key();
    int pick;
    pick = $urandom_range(0, 3);
    if (pick == 0) return random_word();
    return shadow_word[$urandom_range(
        0, ENTRIES-1
    )] ^ ((pick == 1) ? (word_t'(1) << $urandom_range(
        0, WIDTH - 1
    )) : '0);
  endfunction

  function automatic sno_cam_req_t fn_random(int percent);
    sno_cam_req_t request;
    request.we    = $urandom_range(0, 99) < percent;
    request.entry = CAM_ADDR_W'($urandom_range(0, ENTRIES - 1));
    // A few words repeat, so that several entries match one key.
    request.word  = ($urandom_range(0, 3) == 0) ? shadow_word[0] : random_word();
    request.valid = $urandom_range(0, 5) != 0;
    request.se    = $urandom_range(0, 99) < percent;
    request.key   = random_key();
    return request;
  endfunction

  // Random test writes and searches of every solid and intra-word descriptor
  function automatic sno_tbus_req_t tbus_random();
    sno_tbus_req_t request;
    sno_desc_t     desc;
    desc = cam_desc($urandom_range(0, 1) ? BG_INTRA : BG_SOLID, $urandom_range(0, 8), 1'($urandom));
    if ($urandom_range(0, 1) == 1) begin
      request = tbus_write($urandom_range(0, ENTRIES - 1), desc, $urandom_range(0, 3) != 0);
    end else begin
      request =
          tbus_search($urandom_range(0, WIDTH - 1), desc, sno_cam_mode_e'($urandom), 1'($urandom));
    end
    request.op.en  = $urandom_range(0, 9) != 0;
    // main_b has no meaning on a CAM collar
    request.main_b = 1'($urandom);
    return request;
  endfunction

  // ==========================================================================
  // One cycle: drive, settle, check, update the reference
  // ==========================================================================

  task automatic step(input sno_cam_req_t fn_in, input sno_tbus_req_t tbus_in,
                      input bit check_pattern = 1'b0);
    bit           own_here;
    bit           blocked;
    bit           gnt_write;
    bit           gnt_search;
    bit           known;
    sno_cam_req_t port;
    search_t      search;
    word_t        word;
    @(negedge clk);
    fn_req   = fn_in;
    tbus_req = tbus_in;
    #1;

    // Ownership and grants
    own_here   = tbus_in.own && tbus_in.collar == COLLAR_W'(LOCAL);
    blocked    = own_here || own_gnt_model;
    gnt_write  = fn_in.we && !blocked;
    gnt_search = fn_in.se && !blocked;
    if (tbus_rsp.own_gnt !== own_gnt_model)
      fail($sformatf("own_gnt %b, expected %b", tbus_rsp.own_gnt, own_gnt_model));
    if (fn_rsp.write_gnt !== gnt_write || fn_rsp.search_gnt !== gnt_search)
      fail($sformatf(
           "grants %b%b, expected %b%b", fn_rsp.write_gnt, fn_rsp.search_gnt, gnt_write, gnt_search
           ));

    // Macro port
    if (own_gnt_model) begin
      port = test_next;
    end else begin
      port = '0;
      if (gnt_write) begin
        port.we    = 1'b1;
        port.entry = fn_in.entry;
        port.word  = fn_in.word & mask;
        port.valid = fn_in.valid;
      end
      if (gnt_search) begin
        port.se  = 1'b1;
        port.key = fn_in.key & mask;
      end
    end
    if (mem_req !== port) fail($sformatf("CAM port %p, expected %p", mem_req, port));
    if (fn_rsp.search !== mem_rsp) fail("search outputs not passed to the functional port");
    if (tbus_rsp.repair !== '0) fail($sformatf("repair answered %h", tbus_rsp.repair));

    // Responses due now
    if (searches.size() != 0 && searches[0].due < cycle) fail("a search was never checked");
    begin
      bit test_due;
      test_due = 1'b0;
      while (searches.size() != 0 && searches[0].due == cycle) begin
        search = searches.pop_front();
        if (search.test) begin
          test_due = 1'b1;
          test_searches_checked++;
          if (tbus_rsp.rvalid !== 1'b1 || tbus_rsp.rdata !== search.word)
            fail($sformatf(
                 "search response %h valid %b, expected %h",
                 tbus_rsp.rdata,
                 tbus_rsp.rvalid,
                 search.word
                 ));
          if (search.checked_pattern) begin
            pattern_checks++;
            if (tbus_rsp.rdata !== search.pattern)
              fail($sformatf(
                   "search response %h, cam_expect gives %h", tbus_rsp.rdata, search.pattern));
          end
          hits_seen += int'(tbus_rsp.rdata[ENTRIES+ENTRY_BITS]);
          multi_seen += int'(tbus_rsp.rdata[ENTRIES+ENTRY_BITS+1]);
        end else begin
          fn_searches_checked++;
          if (rsp_word(fn_rsp.search) !== search.word)
            fail($sformatf(
                 "functional search gave %h, expected %h", rsp_word(fn_rsp.search), search.word));
        end
      end
      if (!test_due && (tbus_rsp.rvalid !== 1'b0 || tbus_rsp.rdata !== '0))
        fail($sformatf(
             "test bus data %h valid %b with no search due", tbus_rsp.rdata, tbus_rsp.rvalid));
      if (!own_here && !own_gnt_model && !test_due && tbus_rsp !== '0)
        fail($sformatf("test bus response %h while not named", tbus_rsp));
    end

    // Searches issued now see the content before this cycle's write.
    if (port.se) begin
      known = shadow_search(port.key, word);
      if (known) begin
        search = '{
            due: cycle + int'(LATENCY) + (own_gnt_model ? 1 : 0),
            test: own_gnt_model,
            word: word,
            checked_pattern: own_gnt_model && pattern_next,
            pattern: pattern_word_next
        };
        searches.push_back(search);
      end else if (own_gnt_model) begin
        fail("test search before every entry was written");
      end
      if (!own_gnt_model) last_fn_search = cycle;
    end
    if (port.we) begin
      shadow_word[port.entry]  = port.word;
      shadow_valid[port.entry] = port.valid;
      shadow_known[port.entry] = 1'b1;
      if (own_gnt_model) test_writes++;
      else fn_writes++;
    end

    // Test operation for the next cycle, taken only while granted
    test_next    = '0;
    pattern_next = 1'b0;
    if (own_here && own_gnt_model && tbus_in.op.en) begin
      sno_tbus_op_t op;
      word_t        data;
      op   = tbus_in.op;
      data = cam_word(op.desc.bg, int'(op.desc.intra_k), op.desc.invert);
      if (op.we) begin
        test_next.we    = 1'b1;
        test_next.entry = op.addr[CAM_ADDR_W-1:0];
        test_next.word  = data;
        test_next.valid = op.desc.cam_valid;
      end else begin
        test_next.se  = 1'b1;
        test_next.key = (data ^ (op.desc.cam_flip ? word_t'(1) << op.addr : '0)) & mask;
      end
      pattern_next      = check_pattern && !op.we;
      pattern_word_next = cam_expect(op.desc.cam_mode, op.addr, GEOM.depth);
    end

    // Ownership is granted the cycle after the last functional search returned
    if (own_here && !own_gnt_model && last_fn_search + int'(LATENCY) > cycle) drain_waits++;
    own_gnt_model = own_here && (last_fn_search + int'(LATENCY) <= cycle);
    cycle++;
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================

  task automatic functional(int cycles, int percent);
    repeat (cycles) step(fn_random(percent), tbus_idle(1'b0, LOCAL));
  endtask

  // Searches are kept in flight up to the cycle own rises, and the grant must
  // wait for every one of them. Test operations sent before the grant must not
  // reach the macro.
  task automatic take_ownership();
    int           start;
    sno_cam_req_t request;
    repeat (int'(LATENCY) + 1) begin
      request    = fn_random(0);
      request.se = 1'b1;
      step(request, tbus_idle(1'b0, LOCAL));
    end
    start = cycle;
    while (!own_gnt_model) begin
      step(fn_random(80), tbus_random());
      if (cycle - start > 8) begin
        fail("ownership not granted");
        break;
      end
    end
  endtask

  // CAM-ML as the sequencer issues it, with every search checked against the
  // pattern of its descriptor as well as against the reference content
  task automatic cam_ml(int percent);
    sno_desc_t word_desc;
    sno_desc_t comp_desc;
    int        last;
    last = int'(ENTRIES) - 1;
    for (int run = 0; run < 4; run++) begin
      word_desc = (run < 2) ? cam_desc(BG_INTRA, 1, run[0]) : cam_desc(BG_SOLID, 0, run[0]);
      comp_desc = word_desc;
      comp_desc.invert = !word_desc.invert;

      // M1 to M3
      for (int i = 0; i <= last; i++) step(fn_random(percent), tbus_write(i, word_desc, 1'b1));
      step(fn_random(percent), tbus_search(0, word_desc, CAM_ALL), 1'b1);
      for (int b = 0; b < int'(WIDTH); b++)
      step(fn_random(percent), tbus_search(b, word_desc, CAM_NONE, 1'b1), 1'b1);
      if (run < 2) continue;

      // M4 to M6, solid words only
      for (int i = 0; i <= last; i++) begin
        step(fn_random(percent), tbus_write(i, comp_desc, 1'b1));
        step(fn_random(percent), tbus_search(i, comp_desc, CAM_LOW), 1'b1);
        step(fn_random(percent), (i == last) ? tbus_search(i, word_desc, CAM_NONE) : tbus_search(
             i + 1, word_desc, CAM_HIGH), 1'b1);
      end
      for (int i = last; i >= 0; i--) begin
        step(fn_random(percent), tbus_write(i, word_desc, 1'b1));
        step(fn_random(percent), tbus_search(i, word_desc, CAM_HIGH), 1'b1);
        step(fn_random(percent), (i == 0) ? tbus_search(i, comp_desc, CAM_NONE) : tbus_search(
             i - 1, comp_desc, CAM_LOW), 1'b1);
      end
      for (int i = 0; i <= last; i++) begin
        step(fn_random(percent), tbus_write(i, word_desc, 1'b0));
        step(fn_random(percent), (i == last) ? tbus_search(i, word_desc, CAM_NONE) : tbus_search(
             i + 1, word_desc, CAM_HIGH), 1'b1);
      end
    end
  endtask

  task automatic test_traffic(int cycles);
    repeat (cycles) step(fn_random(50), tbus_random());
    repeat (int'(LATENCY) + 2) step(fn_random(50), tbus_idle(1'b1, LOCAL));
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    mask                  = width_mask(WIDTH);
    cycle                 = 0;
    errors                = 0;
    last_fn_search        = -100;
    own_gnt_model         = 1'b0;
    test_next             = '0;
    pattern_next          = 1'b0;
    pattern_word_next     = '0;
    fn_searches_checked   = 0;
    test_searches_checked = 0;
    pattern_checks        = 0;
    test_writes           = 0;
    fn_writes             = 0;
    drain_waits           = 0;
    hits_seen             = 0;
    multi_seen            = 0;
    foreach (shadow_word[e]) begin
      shadow_word[e]  = '0;
      shadow_valid[e] = 1'b0;
      shadow_known[e] = 1'b0;
    end
    done_o        = 1'b0;
    errors_o      = 0;
    fn_req   = '0;
    tbus_req = '0;
    @(posedge rst_n);

    // The content is unknown until every entry has been written once.
    for (int e = 0; e < int'(ENTRIES); e++) begin
      sno_cam_req_t request;
      request       = fn_random(0);
      request.we    = 1'b1;
      request.entry = CAM_ADDR_W'(e);
      step(request, tbus_idle(1'b0, LOCAL));
    end
    functional(300, 60);

    // Traffic for another collar changes nothing here
    repeat (40) begin
      sno_tbus_req_t request;
      request        = tbus_random();
      request.collar = COLLAR_W'((LOCAL + 1) % 16);
      step(fn_random(60), request);
    end

    take_ownership();
    cam_ml(60);
    test_traffic(400);
    functional(200, 60);
    take_ownership();
    test_traffic(200);
    functional(100, 60);

    if (fn_searches_checked < 100 || test_searches_checked < 200 || fn_writes < 100 ||
        (LATENCY > 1 && drain_waits == 0) || hits_seen < 50 || multi_seen < 10 ||
        pattern_checks != 10 * int'(ENTRIES) + 4 * int'(WIDTH) + 4)
      fail($sformatf(
           "too little checked: %0d functional searches, %0d test searches, %0d functional writes, %0d drain waits, %0d hits, %0d multi-hits, %0d pattern checks",
           fn_searches_checked,
           test_searches_checked,
           fn_writes,
           drain_waits,
           hits_seen,
           multi_seen,
           pattern_checks
           ));
    $display(
        "CAM collar %0d (%0d x %0d, SL %0d): %0d functional searches, %0d test searches, %0d pattern checks, %0d test writes, %0d functional writes, %0d drain cycles, %0d errors",
        GIDX, ENTRIES, WIDTH, LATENCY, fn_searches_checked, test_searches_checked, pattern_checks,
        test_writes, fn_writes, drain_waits, errors);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
