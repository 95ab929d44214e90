// ============================================================================
// sno_collar.sv : test and functional collar of a RAM or ROM
// ============================================================================

module sno_collar #(
    parameter sno_pkg::sno_cfg_t CFG        = sno_pkg::SNO_CFG_DEFAULT,
    parameter int unsigned       GIDX       = 0,
    parameter type               fn_req_t   = sno_pkg::sno_fn_req_t,
    parameter type               fn_rsp_t   = sno_pkg::sno_fn_rsp_t,
    parameter type               mem_req_t  = sno_pkg::sno_mem_req_t,
    parameter type               mem_rsp_t  = sno_pkg::sno_mem_rsp_t,
    parameter type               tbus_req_t = sno_pkg::sno_tbus_req_t,
    parameter type               tbus_rsp_t = sno_pkg::sno_tbus_rsp_t
) (
    input  logic      clk_i,
    input  logic      rst_n_i,
    input  fn_req_t   fn_req_i,
    output fn_rsp_t   fn_rsp_o,
    output mem_req_t  mem_req_o,
    input  mem_rsp_t  mem_rsp_i,
    input  tbus_req_t tbus_req_i,
    output tbus_rsp_t tbus_rsp_o,
    input  logic      chain_i,
    output logic      chain_o,
    input  logic      chain_shift_i,
    input  logic      chain_update_i,
    input  logic      chain_capture_i
);

  import sno_pkg::*;

  // ==========================================================================
  // Geometry
  // ==========================================================================

  localparam sno_collar_cfg_t GEOM = CFG.collar[GIDX];
  localparam int unsigned LOCAL = GIDX % int'(CFG.collars_per_ctrl);
  localparam int unsigned LATENCY = int'(GEOM.latency);
  localparam int unsigned WIDTH = int'(GEOM.width);
  localparam logic IS_SP = GEOM.port_type == PORT_SP;
  localparam logic IS_2P = GEOM.port_type == PORT_2P;
  localparam logic IS_DP = GEOM.port_type == PORT_DP;
  localparam logic [MAX_COLLARS-1:0] ROM_MASK = rom_collars(CFG);
  localparam logic IS_ROM = ROM_MASK[GIDX];
  localparam logic [DATA_W-1:0] WIDTH_MASK = {DATA_W{1'b1}} >> (DATA_W - WIDTH);
  localparam logic [DATA_W-1:0] READ_MASK = {DATA_W{1'b1}} >> (DATA_W - cmp_width(GEOM));

  // Port a of a two-port macro only reads and port b only writes. A ROM has
  // port a only, and it never writes.
  function automatic logic port_a_takes(logic write);
    return IS_SP || IS_DP || ((IS_2P || IS_ROM) && !write);
  endfunction

  function automatic logic port_b_takes(logic write);
    return IS_DP || (IS_2P && write);
  endfunction

  // Flip mask of a read in flight: none, intra-word k or solid
  localparam int unsigned FLIP_W = 4;
  localparam logic [FLIP_W-1:0] FLIP_NONE = '0;
  localparam logic [FLIP_W-1:0] FLIP_SOLID = FLIP_W'(INTRA_MAX + 1);

  typedef struct packed {
    logic              origin;
    logic [FLIP_W-1:0] flip;
  } origin_read_t;

  // ==========================================================================
  // Ownership
  // ==========================================================================

  logic own_here;
  logic own_gnt;
  logic drained;
  logic fn_blocked;
  logic capture;
  logic fn_read;

  sno_collar_own #(
      .LOCAL  (LOCAL),
      .LATENCY(LATENCY)
  ) u_own (
      .clk_i     (clk_i),
      .rst_n_i   (rst_n_i),
      .own_i     (tbus_req_i.own),
      .collar_i  (tbus_req_i.collar),
      .fn_read_i (fn_read),
      .own_here_o(own_here),
      .own_gnt_o (own_gnt),
      .drained_o (drained),
      .blocked_o (fn_blocked),
      .capture_o (capture)
  );

  // ==========================================================================
  // Functional path
  // ==========================================================================

  logic          fn_gnt_a;
  logic          fn_gnt_b;
  sno_mem_port_t fn_port_a;
  sno_mem_port_t fn_port_b;

  assign fn_gnt_a = fn_req_i.a.req && !fn_blocked && port_a_takes(fn_req_i.a.we);
  assign fn_gnt_b = fn_req_i.b.req && !fn_blocked && port_b_takes(fn_req_i.b.we);
  assign fn_read  = (fn_gnt_a && !fn_req_i.a.we) || (fn_gnt_b && !fn_req_i.b.we);

  always_comb begin
    fn_port_a = '0;
    if (fn_gnt_a) begin
      fn_port_a.en   = 1'b1;
      fn_port_a.we   = fn_req_i.a.we;
      fn_port_a.addr = fn_req_i.a.addr;
      if (!IS_ROM) begin
        fn_port_a.wdata = fn_req_i.a.wdata & WIDTH_MASK;
        fn_port_a.bwe   = fn_req_i.a.bwe & WIDTH_MASK;
      end
    end
    fn_port_b = '0;
    if (fn_gnt_b) begin
      fn_port_b.en    = 1'b1;
      fn_port_b.we    = fn_req_i.b.we;
      fn_port_b.addr  = fn_req_i.b.addr;
      fn_port_b.wdata = fn_req_i.b.wdata & WIDTH_MASK;
      fn_port_b.bwe   = fn_req_i.b.bwe & WIDTH_MASK;
    end
  end

  always_comb begin
    fn_rsp_o         = '0;
    fn_rsp_o.gnt_a   = fn_gnt_a;
    fn_rsp_o.gnt_b   = fn_gnt_b;
    fn_rsp_o.rdata_a = mem_rsp_i.rdata_a & WIDTH_MASK;
    if (IS_DP) begin
      fn_rsp_o.rdata_b = mem_rsp_i.rdata_b & WIDTH_MASK;
    end
  end

  // ==========================================================================
  // Test request register (S3)
  // ==========================================================================

  sno_tbus_op_t op_q;
  sno_tbus_op_t pair_q;
  logic         main_b_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      op_q     <= '0;
      pair_q   <= '0;
      main_b_q <= 1'b0;
    end else if (capture) begin
      op_q     <= tbus_req_i.op;
      pair_q   <= tbus_req_i.pair;
      main_b_q <= tbus_req_i.main_b;
    end else begin
      op_q.en   <= 1'b0;
      pair_q.en <= 1'b0;
    end
  end

  // ==========================================================================
  // Data expansion
  // ==========================================================================

  logic [DATA_W-1:0] op_data;
  logic [DATA_W-1:0] op_mask;
  logic [DATA_W-1:0] pair_data;
  logic [DATA_W-1:0] pair_mask;
  logic [DATA_W-1:0] unused_op_expect;
  logic [DATA_W-1:0] unused_pair_expect;

  sno_bg u_bg_op (
      .desc_i  (op_q.desc),
      .width_i (WIDTH_W'(WIDTH)),
      .mirror_i(GEOM.mirror),
      .data_o  (op_data),
      .expect_o(unused_op_expect),
      .mask_o  (op_mask)
  );

  sno_bg u_bg_pair (
      .desc_i  (pair_q.desc),
      .width_i (WIDTH_W'(WIDTH)),
      .mirror_i(GEOM.mirror),
      .data_o  (pair_data),
      .expect_o(unused_pair_expect),
      .mask_o  (pair_mask)
  );

  // ==========================================================================
  // Origin-relative writes
  // ==========================================================================

  logic [DATA_W-1:0] origin_q;
  logic [DATA_W-1:0] op_write_data;
  logic [DATA_W-1:0] op_write_mask;

  // The write data comes from the origin register only, never from the read
  // data of the same cycle, so no path runs from the macro outputs to its
  // inputs. Only the main operation can be origin-relative, because a
  // transparent program has no interaction element (rule T3).
  always_comb begin
    op_write_data = op_data;
    op_write_mask = op_mask;
    if (op_q.desc.origin) begin
      op_write_data = origin_q ^ op_data;
      op_write_mask = WIDTH_MASK;
    end
  end

  // ==========================================================================
  // Port mapping
  // ==========================================================================

  // A test write enables the bits of its mask pattern only.
  function automatic sno_mem_port_t test_port(logic enable, logic write, logic [ADDR_W-1:0] addr,
                                              logic [DATA_W-1:0] data, logic [DATA_W-1:0] mask);
    sno_mem_port_t port;
    port = '0;
    if (enable) begin
      port.en   = 1'b1;
      port.we   = write;
      port.addr = addr;
      if (write) begin
        port.wdata = data & WIDTH_MASK;
        port.bwe   = mask & WIDTH_MASK;
      end
    end
    return port;
  endfunction

  sno_mem_port_t test_port_a;
  sno_mem_port_t test_port_b;
  logic          test_read;
  logic          test_read_b;

  always_comb begin
    test_port_a = '0;
    test_port_b = '0;
    if (IS_ROM) begin
      test_port_a = test_port(op_q.en && !op_q.we, 1'b0, op_q.addr, '0, '0);
    end else if (IS_SP) begin
      test_port_a = test_port(op_q.en, op_q.we, op_q.addr, op_write_data, op_write_mask);
    end else if (IS_2P) begin
      test_port_a = test_port(op_q.en && !op_q.we, 1'b0, op_q.addr, op_write_data, op_write_mask);
      if (op_q.en && op_q.we) begin
        test_port_b = test_port(1'b1, 1'b1, op_q.addr, op_write_data, op_write_mask);
      end else begin
        test_port_b = test_port(pair_q.en, 1'b1, pair_q.addr, pair_data, pair_mask);
      end
    end else if (main_b_q) begin
      test_port_a = test_port(pair_q.en, pair_q.we, pair_q.addr, pair_data, pair_mask);
      test_port_b = test_port(op_q.en, op_q.we, op_q.addr, op_write_data, op_write_mask);
    end else begin
      test_port_a = test_port(op_q.en, op_q.we, op_q.addr, op_write_data, op_write_mask);
      test_port_b = test_port(pair_q.en, pair_q.we, pair_q.addr, pair_data, pair_mask);
    end
  end

  assign test_read   = op_q.en && !op_q.we;
  assign test_read_b = IS_DP && main_b_q;

  // ==========================================================================
  // Read data register (S4+RL)
  // ==========================================================================

  logic [LATENCY-1:0] read_b_pipe_q;
  logic               rvalid;
  logic [ DATA_W-1:0] rdata;
  logic               read_back;
  logic               reads_in_flight;
  logic [ DATA_W-1:0] read_data;

  assign read_data = read_b_pipe_q[LATENCY-1] ? mem_rsp_i.rdata_b : mem_rsp_i.rdata_a;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      read_b_pipe_q <= '0;
    end else begin
      read_b_pipe_q <= LATENCY'({read_b_pipe_q, test_read_b});
    end
  end

  sno_collar_rdata #(
      .LATENCY  (LATENCY),
      .READ_MASK(READ_MASK)
  ) u_rdata (
      .clk_i    (clk_i),
      .rst_n_i  (rst_n_i),
      .read_i   (test_read),
      .data_i   (read_data),
      .back_o   (read_back),
      .pending_o(reads_in_flight),
      .rvalid_o (rvalid),
      .rdata_o  (rdata)
  );

  // ==========================================================================
  // Origin register (S4+RL)
  // ==========================================================================

  // Each read carries its flip code rather than its pattern, which is rebuilt
  // when the data returns.
  origin_read_t               origin_read;
  origin_read_t [LATENCY-1:0] origin_pipe_q;
  origin_read_t               origin_due;
  sno_desc_t                  origin_desc;
  logic                       origin_load;
  logic         [ DATA_W-1:0] origin_flip;
  logic         [ DATA_W-1:0] unused_origin_expect;
  logic         [ DATA_W-1:0] unused_origin_mask;

  assign origin_due  = origin_pipe_q[LATENCY-1];
  assign origin_load = read_back && origin_due.origin;

  always_comb begin
    origin_read.origin = test_read && op_q.desc.origin;
    origin_read.flip   = FLIP_NONE;
    if (op_q.desc.transp && op_q.desc.invert) begin
      if (op_q.desc.bg == BG_SOLID) begin
        origin_read.flip = FLIP_SOLID;
      end else if (op_q.desc.bg == BG_INTRA && op_q.desc.intra_k <= 4'(INTRA_MAX)) begin
        origin_read.flip = op_q.desc.intra_k;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      origin_pipe_q <= '0;
    end else begin
      origin_pipe_q[0] <= origin_read;
      for (int stage = 1; stage < int'(LATENCY); stage++) begin
        origin_pipe_q[stage] <= origin_pipe_q[stage-1];
      end
    end
  end

  always_comb begin
    origin_desc         = '0;
    origin_desc.transp  = 1'b1;
    origin_desc.invert  = origin_due.flip != FLIP_NONE;
    origin_desc.bg      = (origin_due.flip == FLIP_SOLID) ? BG_SOLID : BG_INTRA;
    origin_desc.intra_k = origin_due.flip;
  end

  sno_bg u_bg_origin (
      .desc_i  (origin_desc),
      .width_i (WIDTH_W'(WIDTH)),
      .mirror_i(GEOM.mirror),
      .data_o  (origin_flip),
      .expect_o(unused_origin_expect),
      .mask_o  (unused_origin_mask)
  );

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      origin_q <= '0;
    end else if (origin_load) begin
      origin_q <= (read_data ^ origin_flip) & WIDTH_MASK;
    end
  end

  // ==========================================================================
  // Macro port and repair register
  // ==========================================================================

  logic [CHAIN_W-1:0] update;
  logic               repair_load;

  // A repair write is taken only once functional reads have drained, so the
  // redundancy pins never change under a read in flight.
  assign repair_load = capture && tbus_req_i.repair_we;

  if (IS_ROM) begin : g_rom
    sno_mem_port_t read_port;
    logic          read_en;
    logic          unused_rom;

    // Only en and addr of port a are driven. The write enable, data and
    // bit-write enables, port b and the redundancy pins are tied low, and a
    // write that reached this point would still be dropped.
    assign read_port = own_gnt ? test_port_a : fn_port_a;
    assign read_en   = read_port.en && !read_port.we;

    always_comb begin
      mem_req_o        = '0;
      mem_req_o.a.en   = read_en;
      mem_req_o.a.addr = read_en ? read_port.addr : '0;
    end

    // No spares and no repair register, so the chain passes straight through
    // and is not counted in its length.
    assign chain_o = chain_i;
    assign update = '0;
    assign unused_rom = ^{test_port_b, fn_port_b, read_port.wdata, read_port.bwe, chain_shift_i,
                          chain_update_i, chain_capture_i, repair_load, tbus_req_i.repair};
  end else begin : g_ram
    sno_red_t red;

    always_comb begin
      mem_req_o     = '0;
      mem_req_o.a   = own_gnt ? test_port_a : fn_port_a;
      mem_req_o.b   = own_gnt ? test_port_b : fn_port_b;
      mem_req_o.red = red;
    end

    sno_collar_repair #(
        .CFG(CFG)
    ) u_repair (
        .clk_i          (clk_i),
        .rst_n_i        (rst_n_i),
        .chain_i        (chain_i),
        .chain_o        (chain_o),
        .chain_shift_i  (chain_shift_i),
        .chain_update_i (chain_update_i),
        .chain_capture_i(chain_capture_i),
        .load_i         (repair_load),
        .repair_i       (tbus_req_i.repair[CHAIN_W-1:0]),
        .update_o       (update),
        .red_o          (red)
    );
  end

  // ==========================================================================
  // Test bus response
  // ==========================================================================

  always_comb begin
    tbus_rsp_o         = '0;
    tbus_rsp_o.own_gnt = own_gnt;
    tbus_rsp_o.rvalid  = rvalid;
    tbus_rsp_o.rdata   = rdata;
    tbus_rsp_o.repair  = capture ? update : '0;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (GIDX < int'(CFG.num_ctrl) * int'(CFG.collars_per_ctrl))
    else $fatal(1, "sno_collar: GIDX %0d outside the build", GIDX);
    assert (GEOM.port_type != PORT_CAM)
    else $fatal(1, "sno_collar: collar %0d is a CAM, which sno_collar_cam serves", GIDX);
  end

  test_op_needs_grant :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) (op_q.en || pair_q.en) |-> own_gnt);

  no_functional_while_owned :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    (fn_rsp_o.gnt_a || fn_rsp_o.gnt_b) |-> !own_here && !own_gnt);

  grant_after_drain :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) own_gnt |-> drained);

  ungranted_stays_off :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    !own_gnt |-> (mem_req_o.a.en == fn_gnt_a) && (mem_req_o.b.en == fn_gnt_b));

  if (IS_2P) begin : g_assert_2p
    port_a_never_writes :
    assert property (@(posedge clk_i) disable iff (!rst_n_i) !mem_req_o.a.we);

    port_b_always_writes :
    assert property (@(posedge clk_i) disable iff (!rst_n_i) mem_req_o.b.we == mem_req_o.b.en);
  end

  if (IS_SP) begin : g_assert_sp
    port_b_idle :
    assert property (@(posedge clk_i) disable iff (!rst_n_i) mem_req_o.b == '0);
  end

  width_zero_out :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    ((mem_req_o.a.wdata | mem_req_o.a.bwe | mem_req_o.b.wdata | mem_req_o.b.bwe |
      fn_rsp_o.rdata_a | fn_rsp_o.rdata_b) & ~WIDTH_MASK) == '0 &&
    (tbus_rsp_o.rdata & ~READ_MASK) == '0);

  if (!IS_ROM) begin : g_assert_ram
    functional_bwe_through :
    assert property (@(posedge clk_i) disable iff (!rst_n_i)
      (fn_gnt_a |-> mem_req_o.a.bwe == (fn_req_i.a.bwe & WIDTH_MASK)) and
      (fn_gnt_b |-> mem_req_o.b.bwe == (fn_req_i.b.bwe & WIDTH_MASK)));
  end

  if (IS_ROM) begin : g_assert_rom
    rom_macro_never_written :
    assert property (@(posedge clk_i) disable iff (!rst_n_i)
      !mem_req_o.a.we && mem_req_o.a.wdata == '0 && mem_req_o.a.bwe == '0 &&
      mem_req_o.b == '0 && mem_req_o.red == '0)
    else $error("ROM collar drives a write, port b or a redundancy pin");

    rom_functional_write_refused :
    assert property (@(posedge clk_i) disable iff (!rst_n_i)
      !fn_gnt_b && !(fn_gnt_a && fn_req_i.a.we))
    else $error("ROM collar granted a functional write");

    // The controller sends a ROM collar reads only. A write that came anyway
    // would be dropped above, but it shows a controller fault.
    rom_test_bus_reads_only :
    assert property (@(posedge clk_i) disable iff (!rst_n_i)
      own_here |-> !(tbus_req_i.op.en && tbus_req_i.op.we) && !tbus_req_i.pair.en &&
                   !tbus_req_i.repair_we)
    else $error("ROM collar named with a test write, paired write or repair write");

    rom_chain_passes_by :
    assert property (@(posedge clk_i) disable iff (!rst_n_i) chain_o == chain_i && update == '0);
  end

  // An origin-relative write enables every bit below the width, and a paired
  // write the bits of its mask pattern only.
  logic [DATA_W-1:0] op_enables;
  logic [DATA_W-1:0] pair_enables;

  assign op_enables   = op_q.desc.origin ? WIDTH_MASK : op_mask;
  assign pair_enables = pair_mask;

  test_write_masked_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    own_gnt && mem_req_o.a.en && mem_req_o.a.we |->
    mem_req_o.a.bwe == (main_b_q && IS_DP ? pair_enables : op_enables));

  test_write_masked_b :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    own_gnt && mem_req_o.b.en && mem_req_o.b.we |->
    mem_req_o.b.bwe == ((op_q.en && op_q.we && !(IS_DP && !main_b_q)) ? op_enables : pair_enables));

  test_read_no_enables :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    own_gnt |-> (mem_req_o.a.we || mem_req_o.a.bwe == '0) &&
                  (mem_req_o.b.we || mem_req_o.b.bwe == '0));

  // Reads alone, as in a signature pass, never write the macro.
  no_write_without_bus_write :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) own_gnt && $past(
      !(capture && ((tbus_req_i.op.en && tbus_req_i.op.we) || tbus_req_i.pair.en))
  ) |-> !mem_req_o.a.we && !mem_req_o.b.we && mem_req_o.a.bwe == '0 && mem_req_o.b.bwe == '0);

  repair_write_after_drain :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    repair_load |-> own_gnt && drained && !fn_rsp_o.gnt_a && !fn_rsp_o.gnt_b);

  quiet_when_not_named :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    !own_here && !own_gnt && !reads_in_flight |-> tbus_rsp_o == '0);

  // Origin register
  logic          origin_bus_read;
  logic          op_write_on_b;
  logic          pair_write_on_b;
  logic          pair_write_applied;
  sno_mem_port_t op_write_port;
  sno_mem_port_t pair_write_port;

  assign op_write_on_b = IS_2P || (IS_DP && main_b_q);
  assign pair_write_on_b = !(IS_DP && main_b_q);
  assign op_write_port = op_write_on_b ? mem_req_o.b : mem_req_o.a;
  assign pair_write_port = pair_write_on_b ? mem_req_o.b : mem_req_o.a;

  assign pair_write_applied = pair_q.en && !IS_SP && (IS_2P ? !(op_q.en && op_q.we) : pair_q.we);

  assign origin_bus_read = capture && tbus_req_i.op.en && !tbus_req_i.op.we &&
      tbus_req_i.op.desc.origin;

  origin_write_data :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    own_gnt && op_q.en && op_q.we && op_q.desc.origin |->
    op_write_port.en && op_write_port.we && op_write_port.addr == op_q.addr &&
    op_write_port.wdata == ((origin_q ^ op_data) & WIDTH_MASK) && op_write_port.bwe == WIDTH_MASK);

  pair_write_pattern :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    own_gnt && pair_write_applied |->
    pair_write_port.en && pair_write_port.we && pair_write_port.addr == pair_q.addr &&
    pair_write_port.wdata == (pair_data & WIDTH_MASK) && pair_write_port.bwe == pair_enables);

  origin_loads_on_data_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) origin_load == $past(
      origin_bus_read, LATENCY + 1
  ));

  origin_holds :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) !origin_load |=> $stable(origin_q));

  origin_zero_above_width :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) (origin_q & ~WIDTH_MASK) == '0);

  pair_never_origin :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    own_here && tbus_req_i.pair.en |-> !tbus_req_i.pair.desc.origin);
`endif

endmodule
