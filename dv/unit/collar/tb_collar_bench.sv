// ============================================================================
// tb_collar_bench.sv : one collar with its macro, driver and checks
// ============================================================================

module tb_collar_bench #(
    parameter sno_pkg::sno_cfg_t CFG    = sno_pkg::SNO_CFG_DEFAULT,
    parameter int unsigned       GIDX   = 0,
    parameter int unsigned       ROUNDS = 3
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
  localparam int unsigned DEPTH = int'(GEOM.depth);
  localparam int unsigned WIDTH = int'(GEOM.width);
  localparam bit IS_SP = GEOM.port_type == PORT_SP;
  localparam bit IS_2P = GEOM.port_type == PORT_2P;
  localparam bit IS_DP = GEOM.port_type == PORT_DP;
  localparam bit IS_ROM = GEOM.port_type == PORT_ROM;

  // ==========================================================================
  // Collar and macro
  // ==========================================================================

  sno_fn_req_t   fn_req;
  sno_fn_rsp_t   fn_rsp;
  sno_mem_req_t  mem_req;
  sno_mem_rsp_t  mem_rsp;
  sno_tbus_req_t tbus_req;
  sno_tbus_rsp_t tbus_rsp;
  logic          chain_in;
  logic          chain_out;
  logic          chain_shift;
  logic          chain_update;
  logic          chain_capture;

  sno_collar #(
      .CFG (CFG),
      .GIDX(GIDX)
  ) u_dut (
      .clk_i          (clk),
      .rst_n_i        (rst_n),
      .fn_req_i       (fn_req),
      .fn_rsp_o       (fn_rsp),
      .mem_req_o      (mem_req),
      .mem_rsp_i      (mem_rsp),
      .tbus_req_i     (tbus_req),
      .tbus_rsp_o     (tbus_rsp),
      .chain_i        (chain_in),
      .chain_o        (chain_out),
      .chain_shift_i  (chain_shift),
      .chain_update_i (chain_update),
      .chain_capture_i(chain_capture)
  );

  tb_collar_macro #(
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

  typedef struct {
    int    due;
    bit    test;
    bit    port_b;
    word_t data;
    bit    origin;
    word_t flip;
  } read_t;

  // A test port one cycle ahead. The data of an origin-relative write is
  // only known in the cycle it reaches the macro.
  typedef struct {
    sno_mem_port_t port;
    bit            origin;
    word_t         word;
  } planned_t;

  localparam planned_t NO_PLAN = '{port: '0, origin: 1'b0, word: '0};

  word_t                       mask;
  word_t                       shadow             [DEPTH];
  read_t                       reads              [    $];
  int                          cycle;
  int                          errors;
  int                          last_fn_read;
  bit                          own_gnt_model;
  planned_t                    test_a_next;
  planned_t                    test_b_next;
  word_t                       origin_model;
  bit                          test_read_next;
  bit                          test_read_b_next;
  sno_red_t                    red_model;
  logic          [CHAIN_W-1:0] chain_model;
  logic          [CHAIN_W-1:0] update_model;
  int                          fn_reads_checked;
  int                          test_reads_checked;
  int                          grants_seen;
  int                          drain_waits;
  int                          masked_writes;
  int                          captures;
  int                          origin_loads;
  int                          origin_writes;
  int                          origin_checks;
  int                          refused_writes;
  int                          chain_passes;

  function automatic void fail(string message);
    errors++;
    $error("collar %0d cycle %0d: %s", GIDX, cycle, message);
    if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failure");
  endfunction

  function automatic sno_red_t decode_repair(logic [CHAIN_W-1:0] word);
    sno_repair_t entry;
    sno_red_t    red;
    entry = sno_repair_t'({2'b00, word});
    red   = '0;
    for (int spare = 0; spare < int'(CFG.spare_rows); spare++) begin
      if (entry.rows[spare].state == SPARE_USED) begin
        red.row_en[spare]   = 1'b1;
        red.row_addr[spare] = entry.rows[spare].row;
      end
    end
    for (int spare = 0; spare < int'(CFG.spare_cols); spare++) begin
      if (entry.cols[spare].state == SPARE_USED) begin
        red.col_en[spare] = 1'b1;
        red.col_io[spare] = entry.cols[spare].io;
      end
    end
    return red;
  endfunction

  function automatic word_t random_word();
    word_t word;
    for (int unsigned chunk = 0; chunk < DATA_W; chunk += 16) word[chunk+:16] = 16'($urandom);
    return word;
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    return ADDR_W'($urandom_range(0, DEPTH - 1));
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic sno_fn_port_t fn_port_random(int percent);
    sno_fn_port_t port;
    port       = '0;
    port.req   = $urandom_range(0, 99) < percent;
    port.we    = 1'($urandom);
    port.addr  = random_addr();
    port.wdata = random_word();
    port.bwe   = random_word();
    return port;
  endfunction

  function automatic sno_fn_req_t fn_random(int percent);
    sno_fn_req_t request;
    request.a = fn_port_random(percent);
    request.b = fn_port_random(percent);
    if (request.a.addr == request.b.addr)
      request.b.addr = ADDR_W'((int'(request.a.addr) + 1) % DEPTH);
    return request;
  endfunction

  // A write of every bit on the port that takes functional writes
  function automatic sno_fn_req_t fn_write(logic [ADDR_W-1:0] addr, word_t data);
    sno_fn_port_t port;
    sno_fn_req_t  request;
    port       = '0;
    port.req   = 1'b1;
    port.we    = 1'b1;
    port.addr  = addr;
    port.wdata = data;
    port.bwe   = '1;
    request    = '0;
    if (IS_2P) request.b = port;
    else request.a = port;
    return request;
  endfunction

  // A read that port a or the two-port write side would take
  function automatic sno_fn_req_t fn_read_a();
    sno_fn_req_t request;
    request        = '0;
    request.a.req  = 1'b1;
    request.a.addr = random_addr();
    return request;
  endfunction

  function automatic sno_tbus_req_t tbus_idle(bit own, int unsigned collar);
    sno_tbus_req_t request;
    request        = '0;
    request.own    = own;
    request.collar = COLLAR_W'(collar);
    return request;
  endfunction

  pattern op_pattern;
  pattern pair_pattern;

  // A random test operation with its expected macro ports one cycle later.
  // The given share of operations is transparent, half of the main ones origin
  // reads or origin-relative writes. A paired write never carries desc.origin.
  // A ROM collar is sent reads only, with main_b set at random to show that
  // it has no effect.
  function automatic sno_tbus_req_t tbus_random(output word_t op_word, output word_t pair_word,
                                                input int transparent = 0);
    sno_tbus_req_t request;
    request = tbus_idle(1'b1, LOCAL);
    op_pattern.draw(GEOM);
    pair_pattern.draw(GEOM);
    if ($urandom_range(0, 99) < transparent) op_pattern.draw_transparent(GEOM, 1'($urandom));
    if ($urandom_range(0, 99) < transparent) pair_pattern.draw_transparent(GEOM, 1'b0);
    op_word         = op_pattern.word(GEOM);
    pair_word       = pair_pattern.word(GEOM);
    request.op.en   = $urandom_range(0, 9) < 8;
    request.op.we   = IS_ROM ? 1'b0 : 1'($urandom);
    request.op.addr = random_addr();
    request.op.desc = op_pattern.desc();
    request.main_b  = (IS_DP || IS_ROM) ? 1'($urandom) : 1'b0;
    if (!IS_SP && !IS_ROM && request.op.en && !request.op.we && $urandom_range(0, 1) == 1) begin
      request.pair.en = 1'b1;
      request.pair.we = 1'b1;
      request.pair.addr =
          ADDR_W'((int'(request.op.addr) + 1 + $urandom_range(0, DEPTH - 2)) % DEPTH);
      request.pair.desc = pair_pattern.desc();
    end
    return request;
  endfunction

  // A test write enables only the bits of its mask pattern
  function automatic sno_mem_port_t expect_port(bit enable, bit write, logic [ADDR_W-1:0] addr,
                                                word_t data, sno_wmask_e wmask);
    sno_mem_port_t port;
    port = '0;
    if (enable) begin
      port.en   = 1'b1;
      port.we   = write;
      port.addr = addr;
      if (write) begin
        port.wdata = data & mask;
        port.bwe   = mask_pattern(wmask, WIDTH);
      end
    end
    return port;
  endfunction

  // Transparent operations enable every bit below the width
  function automatic planned_t plan(bit enable, bit write, sno_tbus_op_t op, word_t word);
    planned_t   planned;
    sno_wmask_e wmask;
    wmask          = (op.desc.transp || op.desc.origin) ? WMASK_ALL : op.desc.wmask;
    planned.port   = expect_port(enable, write, op.addr, word, wmask);
    planned.origin = enable && op.desc.origin;
    planned.word   = word;
    return planned;
  endfunction

  // An origin-relative write stores the origin register XOR its pattern
  function automatic sno_mem_port_t resolve(planned_t planned);
    sno_mem_port_t port;
    port = planned.port;
    if (planned.origin && port.we) port.wdata = (origin_model ^ planned.word) & mask;
    return port;
  endfunction

  // ==========================================================================
  // One cycle: drive, settle, check, update the reference
  // ==========================================================================

  task automatic step(input sno_fn_req_t fn_in, input sno_tbus_req_t tbus_in,
                      input word_t op_word = '0, input word_t pair_word = '0,
                      input bit shift = 1'b0, input bit chain_bit = 1'b0, input bit update = 1'b0,
                      input bit capture = 1'b0);
    bit            own_here;
    bit            blocked;
    bit            gnt_a;
    bit            gnt_b;
    sno_mem_port_t port_a;
    sno_mem_port_t port_b;
    read_t         read;
    @(negedge clk);
    fn_req       = fn_in;
    tbus_req     = tbus_in;
    chain_shift  = shift;
    chain_in     = chain_bit;
    chain_update  = update;
    chain_capture = capture;
    #1;

    // Ownership and grants
    own_here = tbus_in.own && tbus_in.collar == COLLAR_W'(LOCAL);
    blocked  = own_here || own_gnt_model;
    gnt_a    = fn_in.a.req && !blocked && (IS_SP || IS_DP || !fn_in.a.we);
    gnt_b    = fn_in.b.req && !blocked && (IS_DP || (IS_2P && fn_in.b.we));
    if (tbus_rsp.own_gnt !== own_gnt_model)
      fail($sformatf("own_gnt %b, expected %b", tbus_rsp.own_gnt, own_gnt_model));
    if (fn_rsp.gnt_a !== gnt_a || fn_rsp.gnt_b !== gnt_b)
      fail($sformatf("grants %b%b, expected %b%b", fn_rsp.gnt_a, fn_rsp.gnt_b, gnt_a, gnt_b));
    grants_seen += int'(gnt_a) + int'(gnt_b);
    if (IS_ROM && !blocked) refused_writes += int'(fn_in.a.req && fn_in.a.we) + int'(fn_in.b.req);

    // An origin read issued at t loads the register at the end of t + 1 + RL,
    // so writes that reach the macro from t + 2 + RL on see the new value.
    foreach (reads[index]) begin
      if (reads[index].due == cycle && reads[index].origin) begin
        origin_model = (reads[index].data ^ reads[index].flip) & mask;
        origin_loads++;
      end
    end

    // Macro port
    if (own_gnt_model) begin
      port_a = resolve(test_a_next);
      port_b = resolve(test_b_next);
      origin_writes += int'(test_a_next.origin && port_a.we);
      origin_writes += int'(test_b_next.origin && port_b.we);
    end else begin
      port_a = expect_port(gnt_a, fn_in.a.we, fn_in.a.addr, '0, WMASK_ALL);
      port_b = expect_port(gnt_b, fn_in.b.we, fn_in.b.addr, '0, WMASK_ALL);
      // Functional data and enables pass through on reads too, except to a ROM
      if (gnt_a && !IS_ROM) begin
        port_a.wdata = fn_in.a.wdata & mask;
        port_a.bwe   = fn_in.a.bwe & mask;
      end
      if (gnt_b) begin
        port_b.wdata = fn_in.b.wdata & mask;
        port_b.bwe   = fn_in.b.bwe & mask;
      end
    end
    if (mem_req.a !== port_a) fail($sformatf("port a %p, expected %p", mem_req.a, port_a));
    if (mem_req.b !== port_b) fail($sformatf("port b %p, expected %p", mem_req.b, port_b));
    if (mem_req.red !== red_model)
      fail($sformatf("redundancy pins %p, expected %p", mem_req.red, red_model));
    if (IS_ROM && tbus_rsp.repair !== '0)
      fail($sformatf("ROM collar answers repair %h", tbus_rsp.repair));

    // Read data due now
    if (reads.size() != 0 && reads[0].due < cycle) fail("a read was never checked");
    begin
      bit test_due;
      test_due = 1'b0;
      while (reads.size() != 0 && reads[0].due == cycle) begin
        read = reads.pop_front();
        if (read.test) begin
          test_due = 1'b1;
          test_reads_checked++;
          if (tbus_rsp.rvalid !== 1'b1 || tbus_rsp.rdata !== read.data)
            fail($sformatf(
                 "test read data %h valid %b, expected %h",
                 tbus_rsp.rdata,
                 tbus_rsp.rvalid,
                 read.data
                 ));
        end else begin
          fn_reads_checked++;
          if ((read.port_b ? fn_rsp.rdata_b : fn_rsp.rdata_a) !== read.data)
            fail($sformatf(
                 "functional read on port %s gave %h, expected %h",
                 read.port_b ? "b" : "a",
                 read.port_b ? fn_rsp.rdata_b : fn_rsp.rdata_a,
                 read.data
                 ));
        end
      end
      if (!test_due && (tbus_rsp.rvalid !== 1'b0 || tbus_rsp.rdata !== '0))
        fail($sformatf("test bus data %h valid %b with no read due", tbus_rsp.rdata, tbus_rsp.rvalid
             ));
      // A collar that is not named and has nothing in flight answers all zero
      if (!own_here && !own_gnt_model && !test_due && tbus_rsp !== '0)
        fail($sformatf("test bus response %h while not named", tbus_rsp));
    end

    // Reads issued now, then writes
    if (port_a.en && !port_a.we) begin
      read = '{
          due: cycle + int'(LATENCY) + (own_gnt_model ? 1 : 0),
          test: own_gnt_model,
          port_b: 1'b0,
          data: shadow[port_a.addr],
          origin: own_gnt_model && test_a_next.origin,
          flip: test_a_next.word
      };
      reads.push_back(read);
      if (!own_gnt_model) last_fn_read = cycle;
    end
    if (port_b.en && !port_b.we) begin
      read = '{
          due: cycle + int'(LATENCY) + (own_gnt_model ? 1 : 0),
          test: own_gnt_model,
          port_b: 1'b1,
          data: shadow[port_b.addr],
          origin: own_gnt_model && test_b_next.origin,
          flip: test_b_next.word
      };
      reads.push_back(read);
      if (!own_gnt_model) last_fn_read = cycle;
    end
    if (port_a.en && port_a.we)
      shadow[port_a.addr] = (shadow[port_a.addr] & ~port_a.bwe) | (port_a.wdata & port_a.bwe);
    if (port_b.en && port_b.we)
      shadow[port_b.addr] = (shadow[port_b.addr] & ~port_b.bwe) | (port_b.wdata & port_b.bwe);

    // Test operation for the next cycle, taken only while granted
    test_a_next = NO_PLAN;
    test_b_next = NO_PLAN;
    if (own_here && own_gnt_model) begin
      sno_tbus_op_t op;
      sno_tbus_op_t pair;
      op   = tbus_in.op;
      pair = tbus_in.pair;
      if (IS_ROM) begin
        test_a_next = plan(op.en && !op.we, 1'b0, op, op_word);
      end else if (IS_SP) begin
        test_a_next = plan(op.en, op.we, op, op_word);
      end else if (IS_2P) begin
        test_a_next = plan(op.en && !op.we, 1'b0, op, op_word);
        if (op.en && op.we) test_b_next = plan(1'b1, 1'b1, op, op_word);
        else test_b_next = plan(pair.en, 1'b1, pair, pair_word);
      end else if (tbus_in.main_b) begin
        test_b_next = plan(op.en, op.we, op, op_word);
        test_a_next = plan(pair.en, pair.we, pair, pair_word);
      end else begin
        test_a_next = plan(op.en, op.we, op, op_word);
        test_b_next = plan(pair.en, pair.we, pair, pair_word);
      end
      if (op.en && op.we && !op.desc.transp && op.desc.wmask != WMASK_ALL) masked_writes++;
    end

    // Ownership is granted the cycle after the last functional read returned
    if (own_here && !own_gnt_model && last_fn_read + int'(LATENCY) > cycle) drain_waits++;
    own_gnt_model = own_here && (last_fn_read + int'(LATENCY) <= cycle);

    // Repair stages, or the straight chain of a ROM
    if (IS_ROM) begin
      if (chain_out !== chain_bit)
        fail($sformatf("ROM chain out %b, chain in %b", chain_out, chain_bit));
      chain_passes += int'(shift);
    end else if (own_here && tbus_in.repair_we) update_model = tbus_in.repair[CHAIN_W-1:0];
    else if (update) update_model = chain_model;
    red_model = decode_repair(update_model);
    if (capture && !IS_ROM) begin
      chain_model = update_model;
      captures++;
    end
    if (shift && !IS_ROM) begin
      if (chain_out !== chain_model[0])
        fail($sformatf("chain out %b, expected %b", chain_out, chain_model[0]));
      chain_model = {chain_bit, chain_model[CHAIN_W-1:1]};
    end
    cycle++;
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================

  task automatic functional(int cycles, int percent, bit own, int unsigned collar);
    repeat (cycles) step(fn_random(percent), tbus_idle(own, collar));
  endtask

  // Reads are kept in flight up to the cycle own rises, and the grant must
  // wait for every one of them.
  task automatic take_ownership(int transparent = 0);
    int            start;
    sno_tbus_req_t request;
    word_t         op_word;
    word_t         pair_word;
    repeat (int'(LATENCY) + 1) step(fn_read_a(), tbus_idle(1'b0, LOCAL));
    start = cycle;
    while (!own_gnt_model) begin
      // Test operations sent before the grant must not reach the macro
      request = tbus_random(op_word, pair_word, transparent);
      step(fn_random(80), request, op_word, pair_word);
      if (cycle - start > 8) begin
        fail("ownership not granted");
        break;
      end
    end
  endtask

  task automatic test_traffic(int cycles, int transparent = 0);
    sno_tbus_req_t request;
    word_t         op_word;
    word_t         pair_word;
    repeat (cycles) begin
      request = tbus_random(op_word, pair_word, transparent);
      step(fn_random(50), request, op_word, pair_word);
    end
    // Own may also fall straight after the last operation
    if ($urandom_range(0, 1) == 1) begin
      repeat (int'(LATENCY) + 3) step(fn_random(50), tbus_idle(1'b1, LOCAL));
    end
  endtask

  task automatic repair_checks();
    logic          [CHAIN_W-1:0] word;
    sno_tbus_req_t               request;
    for (int pass = 0; pass < 3; pass++) begin
      for (int unsigned chunk = 0; chunk < CHAIN_W; chunk += 16) word[chunk+:16] = 16'($urandom);
      for (int unsigned index = 0; index < CHAIN_W; index++) begin
        step(fn_random(30), tbus_idle(1'b0, LOCAL), '0, '0, 1'b1, word[index]);
        if ($urandom_range(0, 3) == 0) step(fn_random(30), tbus_idle(1'b0, LOCAL));
      end
      if (chain_model !== word) fail("chain stage does not hold the word shifted in");
      step(fn_random(30), tbus_idle(1'b0, LOCAL), '0, '0, 1'b0, 1'b0, 1'b1);
      repeat (3) step(fn_random(30), tbus_idle(1'b0, LOCAL));
    end

    // repair_we counts only for the owned collar
    request = tbus_idle(1'b0, LOCAL);
    request.repair_we = 1'b1;
    request.repair = sno_repair_t'({random_word()});
    step(fn_random(30), request);
    request.own    = 1'b1;
    request.collar = COLLAR_W'((LOCAL + 1) % 16);
    step(fn_random(30), request);
    take_ownership();
    request.collar = COLLAR_W'(LOCAL);
    for (int pass = 0; pass < 4; pass++) begin
      request.repair = sno_repair_t'({random_word()});
      step(fn_random(30), request);
      step(fn_random(30), tbus_idle(1'b1, LOCAL));
    end
    step(fn_random(30), tbus_idle(1'b0, LOCAL));

    // Capture copies the update stage back into the chain
    for (int pass = 0; pass < 2; pass++) begin
      step(fn_random(30), tbus_idle(1'b0, LOCAL), '0, '0, 1'b0, 1'b0, 1'b0, 1'b1);
      repeat ($urandom_range(0, 3)) step(fn_random(30), tbus_idle(1'b0, LOCAL));
      for (int unsigned index = 0; index < CHAIN_W; index++) begin
        step(fn_random(30), tbus_idle(1'b0, LOCAL), '0, '0, 1'b1, 1'($urandom));
      end
      step(fn_random(30), tbus_idle(1'b0, LOCAL), '0, '0, 1'b0, 1'b0, 1'b1);
      repeat (2) step(fn_random(30), tbus_idle(1'b0, LOCAL));
    end
  endtask

  // The chain passes a ROM collar in the same cycle, and the strobes change
  // neither the redundancy pins nor the test bus response.
  task automatic rom_chain_checks();
    for (int unsigned index = 0; index < 3 * CHAIN_W; index++) begin
      step(fn_random(30), tbus_idle(1'b0, LOCAL), '0, '0, 1'b1, 1'($urandom));
      case ($urandom_range(0, 7))
        0: step(fn_random(30), tbus_idle(1'b0, LOCAL), '0, '0, 1'b0, 1'($urandom), 1'b1);
        1: step(fn_random(30), tbus_idle(1'b0, LOCAL), '0, '0, 1'b0, 1'($urandom), 1'b0, 1'b1);
        default: ;
      endcase
    end
    take_ownership();
    repeat (8) step(fn_random(30), tbus_idle(1'b1, LOCAL), '0, '0, 1'b1, 1'($urandom));
    step(fn_random(30), tbus_idle(1'b0, LOCAL));
  endtask

  // A functional write to a ROM is refused on either port, and the word then
  // reads as the image has it.
  task automatic rom_write_refusal();
    logic [ADDR_W-1:0] addr;
    sno_fn_req_t       request;
    word_t             image_word;
    for (int pass = 0; pass < 16; pass++) begin
      addr       = random_addr();
      image_word = shadow[addr];
      request    = fn_write(addr, ~image_word);
      if (pass % 2 == 1) request.b = request.a;
      step(request, tbus_idle(1'b0, LOCAL));
      request        = fn_read_a();
      request.a.addr = addr;
      step(request, tbus_idle(1'b0, LOCAL));
      repeat (int'(LATENCY)) step(fn_random(30), tbus_idle(1'b0, LOCAL));
      if (u_macro.memory[int'(addr)] !== image_word)
        fail($sformatf("ROM word %0d holds %h after a refused write, image %h", addr,
                       u_macro.memory[int'(addr)], image_word));
    end
  endtask

  // ==========================================================================
  // Origin register
  // ==========================================================================

  function automatic sno_tbus_req_t transparent_op(bit write, bit origin, logic [ADDR_W-1:0] addr,
                                                   sno_bg_e bg, int unsigned intra_k, bit flip,
                                                   bit main_b);
    sno_tbus_req_t request;
    request         = tbus_idle(1'b1, LOCAL);
    request.main_b  = main_b;
    request.op.en   = 1'b1;
    request.op.we   = write;
    request.op.addr = addr;
    request.op.desc = descriptor(bg, intra_k, $urandom, $urandom, flip, 1'($urandom), WMASK_ALL,
                                 1'b1, origin);
    return request;
  endfunction

  task automatic issue(sno_tbus_req_t request, word_t op_word = '0, word_t pair_word = '0);
    step(fn_random(30), request, op_word, pair_word);
  endtask

  // The port that carries a main write
  task automatic check_write(bit main_b, logic [ADDR_W-1:0] addr, word_t data, string what);
    sno_mem_port_t port;
    port = (IS_2P || (IS_DP && main_b)) ? mem_req.b : mem_req.a;
    origin_checks++;
    if (!port.en || !port.we || port.addr !== addr || port.wdata !== data || port.bwe !== mask)
      fail($sformatf("%s: port %p, expected word %0d data %h with every bit enabled", what, port,
                     addr, data));
  endtask

  task automatic check_stored(logic [ADDR_W-1:0] addr, word_t data, string what);
    origin_checks++;
    if (u_macro.memory[int'(addr)] !== data)
      fail($sformatf("%s: word %0d holds %h, expected %h", what, addr, u_macro.memory[int'(addr)],
                     data));
  endtask

  // The word of the next pass gets fresh random content while the collar is
  // released, so that it differs from the origin the register still holds.
  // The fill is the last functional write before the grant. Functional
  // requests wait one cycle after own falls.
  task automatic release_and_fill(logic [ADDR_W-1:0] target, int transparent);
    word_t data;
    do data = random_word() & mask; while (data == origin_model);
    functional($urandom_range(1, 4), 70, 1'b0, LOCAL);
    step(fn_write(target, data), tbus_idle(1'b0, LOCAL));
    if (shadow[target] !== data) fail("fill write not granted");
    take_ownership(transparent);
  endtask

  // Test pass at one address: an origin read at t with flip 0, an
  // origin-relative write of another word at t + RL, which still meets the
  // previous origin, and the write of the same word at t + RL + 1, which
  // stores the original word XOR F. The restore pass then reads the flipped
  // word with flip 1, holds the origin over idle cycles and other traffic,
  // and writes it back with flip 0. A last write after own has fallen and
  // risen again shows the register held through the release.
  task automatic origin_pass(sno_bg_e bg, int unsigned intra_k, bit main_b,
                             inout logic [ADDR_W-1:0] target);
    logic [ADDR_W-1:0] early;
    word_t             flip;
    word_t             original;
    word_t             previous;
    sno_tbus_req_t     request;
    word_t             op_word;
    word_t             pair_word;

    flip     = flip_word(bg, intra_k, WIDTH);
    early    = ADDR_W'((int'(target) + 1 + $urandom_range(0, DEPTH - 2)) % DEPTH);
    original = shadow[target];
    previous = origin_model;
    if (original == previous) fail("the word under test equals the previous origin");

    // Test pass
    issue(transparent_op(1'b0, 1'b1, target, bg, intra_k, 1'b0, main_b));
    repeat (int'(LATENCY) - 1) issue(tbus_idle(1'b1, LOCAL));
    issue(transparent_op(1'b1, 1'b1, early, bg, intra_k, 1'b1, main_b), flip);
    issue(transparent_op(1'b1, 1'b1, target, bg, intra_k, 1'b1, main_b), flip);
    check_write(main_b, early, previous ^ flip, "origin-relative write at t + RL");
    issue(tbus_idle(1'b1, LOCAL));
    check_write(main_b, target, original ^ flip, "origin-relative write at t + RL + 1");
    issue(tbus_idle(1'b1, LOCAL));
    check_stored(target, original ^ flip, "test pass");

    // Restore pass with a hold
    issue(transparent_op(1'b0, 1'b1, target, bg, intra_k, 1'b1, main_b), flip);
    repeat (int'(LATENCY) + $urandom_range(0, 12)) begin
      request = tbus_random(op_word, pair_word, 50);
      request.op.desc.origin   = 1'b0;
      request.pair.desc.origin = 1'b0;
      if (request.op.addr == target || request.pair.addr == target || $urandom_range(0, 2) == 0) begin
        request.op.en   = 1'b0;
        request.pair.en = 1'b0;
      end
      issue(request, op_word, pair_word);
    end
    issue(transparent_op(1'b1, 1'b1, target, bg, intra_k, 1'b0, main_b));
    issue(tbus_idle(1'b1, LOCAL));
    check_write(main_b, target, original, "origin-relative write after a hold");
    issue(tbus_idle(1'b1, LOCAL));
    check_stored(target, original, "restore pass");

    // Release and grant again, with origin reads sent before the grant
    do target = random_addr(); while (target == early);
    release_and_fill(target, 100);
    issue(transparent_op(1'b1, 1'b1, early, bg, intra_k, 1'b1, main_b), flip);
    issue(tbus_idle(1'b1, LOCAL));
    check_write(main_b, early, original ^ flip, "origin-relative write after a new grant");
    repeat (int'(LATENCY) + 1) issue(tbus_idle(1'b1, LOCAL));
  endtask

  task automatic origin_checks_all();
    logic [ADDR_W-1:0] target;
    target = random_addr();
    release_and_fill(target, 0);
    for (int main_b = 0; main_b <= int'(!IS_SP); main_b++) begin
      origin_pass(BG_SOLID, 0, 1'(main_b), target);
      for (int unsigned intra_k = 1; intra_k <= INTRA_MAX; intra_k++) begin
        origin_pass(BG_INTRA, intra_k, 1'(main_b), target);
      end
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    // Every bench draws its own stream from the run seed
    process::self().srandom($urandom + GIDX * 7919);
    op_pattern   = new();
    pair_pattern = new();
    mask         = width_mask(WIDTH);
    foreach (shadow[index]) shadow[index] = '0;
    if (IS_ROM) begin
      rom_image_t image;
      if (load_rom_image(image) != 0) fail($sformatf("ROM image %s not read whole", ROM_IMAGE));
      foreach (shadow[index]) shadow[index] = image[index] & mask;
    end
    cycle              = 0;
    errors             = 0;
    last_fn_read       = -100;
    own_gnt_model      = 1'b0;
    test_a_next        = NO_PLAN;
    test_b_next        = NO_PLAN;
    origin_model       = '0;
    origin_loads       = 0;
    origin_writes      = 0;
    origin_checks      = 0;
    refused_writes     = 0;
    chain_passes       = 0;
    red_model          = '0;
    chain_model        = '0;
    update_model       = '0;
    masked_writes      = 0;
    captures           = 0;
    fn_reads_checked   = 0;
    test_reads_checked = 0;
    grants_seen        = 0;
    drain_waits        = 0;
    done_o             = 1'b0;
    errors_o           = 0;
    fn_req             = '0;
    tbus_req           = '0;
    chain_in           = 1'b0;
    chain_shift        = 1'b0;
    chain_update       = 1'b0;
    chain_capture      = 1'b0;
    @(posedge rst_n);

    functional(200, 70, 1'b0, LOCAL);
    // Traffic for another collar changes nothing here
    repeat (40) begin
      sno_tbus_req_t request;
      word_t         op_word;
      word_t         pair_word;
      request        = tbus_random(op_word, pair_word);
      request.collar = COLLAR_W'((LOCAL + 3) % 16);
      step(fn_random(70), request, op_word, pair_word);
    end
    for (int round = 0; round < int'(ROUNDS); round++) begin
      take_ownership();
      test_traffic(300);
      functional(100, 70, 1'b0, LOCAL);
      functional(10, 70, 1'b0, LOCAL);
    end
    if (IS_ROM) begin
      rom_chain_checks();
      functional(20, 70, 1'b0, LOCAL);
      rom_write_refusal();
      take_ownership();
      test_traffic(300, 40);
      functional(20, 70, 1'b0, LOCAL);
    end else begin
      repair_checks();
      functional(20, 70, 1'b0, LOCAL);

      // Transparent operations, directed and then mixed with the others
      origin_checks_all();
      test_traffic(300, 40);
      functional(20, 70, 1'b0, LOCAL);
    end

    if (IS_ROM && (fn_reads_checked < 100 || test_reads_checked < 100 ||
                   (LATENCY > 1 && drain_waits == 0) || refused_writes < 100 ||
                   chain_passes < 3 * int'(CHAIN_W)))
      fail($sformatf(
           "too little checked: %0d functional reads, %0d test reads, %0d drain waits, %0d refused writes, %0d chain bits",
           fn_reads_checked,
           test_reads_checked,
           drain_waits,
           refused_writes,
           chain_passes
           ));
    if (!IS_ROM && (fn_reads_checked < 100 || test_reads_checked < 100 || (LATENCY > 1 && drain_waits == 0) ||
        masked_writes < 20 || captures != 2))
      fail($sformatf(
           "too little checked: %0d functional reads, %0d test reads, %0d drain waits, %0d masked writes, %0d captures",
           fn_reads_checked,
           test_reads_checked,
           drain_waits,
           masked_writes,
           captures
           ));
    // Six checks in every pass, nine patterns, main port a and b
    if (!IS_ROM && (origin_checks != 6 * 9 * (IS_SP ? 1 : 2) || origin_loads < 2 * origin_checks / 6 + 10 ||
        origin_writes < 3 * origin_checks / 6 + 10))
      fail($sformatf(
           "too little checked: %0d origin checks, %0d origin loads, %0d origin-relative writes",
           origin_checks,
           origin_loads,
           origin_writes
           ));
    $display(
        "build %0dx%0d collar %0d (%s, RL %0d, width %0d, mirror %0b): %0d functional reads, %0d test reads, %0d masked writes, %0d grants, %0d drain cycles, %0d origin loads, %0d origin-relative writes, %0d refused writes, %0d errors",
        CFG.num_ctrl, CFG.collars_per_ctrl, GIDX, GEOM.port_type.name(), LATENCY, WIDTH, GEOM.mirror, fn_reads_checked,
        test_reads_checked, masked_writes, grants_seen, drain_waits, origin_loads, origin_writes, refused_writes, errors);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
