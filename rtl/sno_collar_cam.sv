// ============================================================================
// sno_collar_cam.sv : test and functional collar of a CAM
// ============================================================================

module sno_collar_cam #(
    parameter sno_pkg::sno_cfg_t CFG        = sno_pkg::SNO_CFG_CAM,
    parameter int unsigned       GIDX       = 0,
    parameter type               fn_req_t   = sno_pkg::sno_cam_req_t,
    parameter type               fn_rsp_t   = sno_pkg::sno_cam_fn_rsp_t,
    parameter type               mem_req_t  = sno_pkg::sno_cam_req_t,
    parameter type               mem_rsp_t  = sno_pkg::sno_cam_rsp_t,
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
    output tbus_rsp_t tbus_rsp_o
);

  import sno_pkg::*;

  // ==========================================================================
  // Geometry
  // ==========================================================================

  localparam sno_collar_cfg_t GEOM = CFG.collar[GIDX];
  localparam int unsigned LOCAL = GIDX % int'(CFG.collars_per_ctrl);
  localparam int unsigned LATENCY = int'(GEOM.latency);
  localparam int unsigned WIDTH = int'(GEOM.width);
  // Held in range so that an entry the configuration check rejects still
  // elaborates as far as that check.
  localparam int unsigned ENTRIES = (int'(GEOM.depth) < MIN_CAM_ENTRIES) ? MIN_CAM_ENTRIES :
      (int'(GEOM.depth) > MAX_CAM_ENTRIES) ? MAX_CAM_ENTRIES : int'(GEOM.depth);
  localparam int unsigned ENTRY_BITS = cam_addr_bits(ENTRIES);
  localparam int unsigned HIT_BIT = ENTRIES + ENTRY_BITS;
  localparam int unsigned MULTI_BIT = HIT_BIT + 1;
  localparam logic [DATA_W-1:0] WIDTH_MASK = {DATA_W{1'b1}} >> (DATA_W - WIDTH);
  // A search returns its response word in place of read data.
  localparam logic [DATA_W-1:0] READ_MASK = {DATA_W{1'b1}} >> (DATA_W - cmp_width(GEOM));

  // ==========================================================================
  // Ownership
  // ==========================================================================

  logic own_here;
  logic own_gnt;
  logic drained;
  logic fn_blocked;
  logic capture;
  logic fn_search_gnt;

  // A functional search drains as a read does.
  sno_collar_own #(
      .LOCAL  (LOCAL),
      .LATENCY(LATENCY)
  ) u_own (
      .clk_i     (clk_i),
      .rst_n_i   (rst_n_i),
      .own_i     (tbus_req_i.own),
      .collar_i  (tbus_req_i.collar),
      .fn_read_i (fn_search_gnt),
      .own_here_o(own_here),
      .own_gnt_o (own_gnt),
      .drained_o (drained),
      .blocked_o (fn_blocked),
      .capture_o (capture)
  );

  // ==========================================================================
  // Functional writes and searches
  // ==========================================================================

  logic         fn_write_gnt;
  sno_cam_req_t fn_port;

  assign fn_write_gnt  = fn_req_i.we && !fn_blocked;
  assign fn_search_gnt = fn_req_i.se && !fn_blocked;

  always_comb begin
    fn_port = '0;
    if (fn_write_gnt) begin
      fn_port.we    = 1'b1;
      fn_port.entry = fn_req_i.entry;
      fn_port.word  = fn_req_i.word & WIDTH_MASK;
      fn_port.valid = fn_req_i.valid;
    end
    if (fn_search_gnt) begin
      fn_port.se  = 1'b1;
      fn_port.key = fn_req_i.key & WIDTH_MASK;
    end
  end

  always_comb begin
    fn_rsp_o            = '0;
    fn_rsp_o.write_gnt  = fn_write_gnt;
    fn_rsp_o.search_gnt = fn_search_gnt;
    fn_rsp_o.search     = mem_rsp_i;
  end

  // ==========================================================================
  // Test request register (S3)
  // ==========================================================================

  // Pair operations, the main port flag and repair writes are not taken.
  sno_tbus_op_t op_q;
  logic         unused_bus;

  assign unused_bus = ^{tbus_req_i.main_b, tbus_req_i.pair, tbus_req_i.repair_we, tbus_req_i.repair};

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      op_q <= '0;
    end else if (capture) begin
      op_q <= tbus_req_i.op;
    end else begin
      op_q.en <= 1'b0;
    end
  end

  // ==========================================================================
  // Data expansion
  // ==========================================================================

  logic [DATA_W-1:0] op_data;
  logic [DATA_W-1:0] unused_op_expect;
  logic [DATA_W-1:0] unused_op_mask;

  sno_bg u_bg_op (
      .desc_i  (op_q.desc),
      .width_i (WIDTH_W'(WIDTH)),
      .mirror_i(GEOM.mirror),
      .data_o  (op_data),
      .expect_o(unused_op_expect),
      .mask_o  (unused_op_mask)
  );

  // ==========================================================================
  // Test writes and searches
  // ==========================================================================

  // An operation that carries the origin flag cannot come from CAM-ML, so it
  // is dropped here rather than sent to the macro.
  logic                      test_write;
  logic                      test_search;
  logic         [DATA_W-1:0] key_flip;
  sno_cam_req_t              test_port;

  assign test_write  = op_q.en && op_q.we && !op_q.desc.origin;
  assign test_search = op_q.en && !op_q.we && !op_q.desc.origin;
  assign key_flip    = op_q.desc.cam_flip ? (DATA_W'(1) << op_q.addr) : '0;

  always_comb begin
    test_port = '0;
    if (test_write) begin
      test_port.we    = 1'b1;
      test_port.entry = op_q.addr[CAM_ADDR_W-1:0];
      test_port.word  = op_data & WIDTH_MASK;
      test_port.valid = op_q.desc.cam_valid;
    end
    if (test_search) begin
      test_port.se  = 1'b1;
      test_port.key = (op_data ^ key_flip) & WIDTH_MASK;
    end
  end

  assign mem_req_o = own_gnt ? test_port : fn_port;

  // ==========================================================================
  // Response word and read data register (S4+SL)
  // ==========================================================================

  // Wiring only, so the search outputs are registered unchanged.
  logic [DATA_W-1:0] rsp_word;
  logic              unused_rsp;
  logic              unused_read_back;
  logic              reads_in_flight;
  logic              rvalid;
  logic [DATA_W-1:0] rdata;

  always_comb begin
    rsp_word                      = '0;
    rsp_word[ENTRIES-1:0]         = mem_rsp_i.match[ENTRIES-1:0];
    rsp_word[ENTRIES+:ENTRY_BITS] = mem_rsp_i.addr[ENTRY_BITS-1:0];
    rsp_word[HIT_BIT]             = mem_rsp_i.hit;
    rsp_word[MULTI_BIT]           = mem_rsp_i.multi;
  end

  // Match lines above the entries and entry bits above the code width
  assign unused_rsp = ^{mem_rsp_i.match, mem_rsp_i.addr};

  sno_collar_rdata #(
      .LATENCY  (LATENCY),
      .READ_MASK(READ_MASK)
  ) u_rdata (
      .clk_i    (clk_i),
      .rst_n_i  (rst_n_i),
      .read_i   (test_search),
      .data_i   (rsp_word),
      .back_o   (unused_read_back),
      .pending_o(reads_in_flight),
      .rvalid_o (rvalid),
      .rdata_o  (rdata)
  );

  // ==========================================================================
  // Test bus response
  // ==========================================================================

  // No repair register, so the repair field stays zero.
  always_comb begin
    tbus_rsp_o         = '0;
    tbus_rsp_o.own_gnt = own_gnt;
    tbus_rsp_o.rvalid  = rvalid;
    tbus_rsp_o.rdata   = rdata;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (GIDX < int'(CFG.num_ctrl) * int'(CFG.collars_per_ctrl))
    else $fatal(1, "sno_collar_cam: GIDX %0d outside the build", GIDX);
    assert (GEOM.port_type == PORT_CAM && cfg_check_cam(GEOM) == CFG_OK)
    else $fatal(1, "sno_collar_cam: not a legal CAM entry");
  end

  test_op_needs_grant :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) op_q.en |-> own_gnt);

  no_functional_while_owned :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    (fn_rsp_o.write_gnt || fn_rsp_o.search_gnt) |-> !own_here && !own_gnt);

  grant_after_drain :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) own_gnt |-> drained);

  owned_port_is_test :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    own_gnt |-> !fn_write_gnt && !fn_search_gnt && mem_req_o == test_port);

  functional_port_passes :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) !own_gnt |-> mem_req_o == fn_port);

  ungranted_stays_off :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    !own_gnt |-> (mem_req_o.we == fn_write_gnt) && (mem_req_o.se == fn_search_gnt));

  word_and_key_in_width :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    ((mem_req_o.word | mem_req_o.key) & ~WIDTH_MASK) == '0);

  idle_fields_zero :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    (mem_req_o.we || (mem_req_o.entry == '0 && mem_req_o.word == '0 && !mem_req_o.valid)) &&
    (mem_req_o.se || mem_req_o.key == '0));

  width_zero_out :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) (tbus_rsp_o.rdata & ~READ_MASK) == '0);

  cam_response_passes :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) fn_rsp_o.search == mem_rsp_i);

  // The controller sends a CAM collar writes and searches only. Anything
  // else is dropped above, but it shows a controller fault.
  cam_test_bus_ops_only :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    own_here |-> !tbus_req_i.pair.en && !tbus_req_i.repair_we &&
                 !(tbus_req_i.op.en && tbus_req_i.op.desc.origin))
  else $error("CAM collar named with a paired, origin or repair operation");

  cam_write_from_bus :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) own_gnt && mem_req_o.we |-> $past(
      capture && tbus_req_i.op.en && tbus_req_i.op.we
  ));

  cam_search_from_bus :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) own_gnt && mem_req_o.se |-> $past(
      capture && tbus_req_i.op.en && !tbus_req_i.op.we
  ));

  cam_no_repair_response :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) tbus_rsp_o.repair == '0);

  quiet_when_not_named :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    !own_here && !own_gnt && !reads_in_flight |-> tbus_rsp_o == '0);

  pair_never_origin :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    own_here && tbus_req_i.pair.en |-> !tbus_req_i.pair.desc.origin);
`endif

endmodule
