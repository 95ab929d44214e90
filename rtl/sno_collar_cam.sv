// ============================================================================
// sno_collar_cam.sv : write and search ports of a CAM collar
// ============================================================================

module sno_collar_cam #(
    parameter sno_pkg::sno_collar_cfg_t GEOM = sno_pkg::cam_entry(16, 8, 1, 1)
) (
    input  logic                                        clk_i,
    input  logic                                        rst_n_i,
    input  logic                                        own_gnt_i,
    input  logic                                        blocked_i,
    input  sno_pkg::sno_cam_req_t                       fn_req_i,
    output logic                                        fn_write_gnt_o,
    output logic                                        fn_search_gnt_o,
    input  sno_pkg::sno_tbus_op_t                       op_i,
    input  logic                  [sno_pkg::DATA_W-1:0] op_data_i,
    output logic                                        test_search_o,
    output sno_pkg::sno_cam_req_t                       mem_req_o,
    input  sno_pkg::sno_cam_rsp_t                       mem_rsp_i,
    output logic                  [sno_pkg::DATA_W-1:0] rsp_word_o
);

  import sno_pkg::*;

  // ==========================================================================
  // Geometry
  // ==========================================================================

  // Held in range so that an entry the configuration check rejects still
  // elaborates as far as that check.
  localparam int unsigned ENTRIES = (int'(GEOM.depth) < MIN_CAM_ENTRIES) ? MIN_CAM_ENTRIES :
      (int'(GEOM.depth) > MAX_CAM_ENTRIES) ? MAX_CAM_ENTRIES : int'(GEOM.depth);
  localparam int unsigned WIDTH = int'(GEOM.width);
  localparam int unsigned ENTRY_BITS = cam_addr_bits(ENTRIES);
  localparam int unsigned HIT_BIT = ENTRIES + ENTRY_BITS;
  localparam int unsigned MULTI_BIT = HIT_BIT + 1;
  localparam logic [DATA_W-1:0] WIDTH_MASK = {DATA_W{1'b1}} >> (DATA_W - WIDTH);

  // ==========================================================================
  // Functional writes and searches
  // ==========================================================================

  sno_cam_req_t fn_port;

  assign fn_write_gnt_o  = fn_req_i.we && !blocked_i;
  assign fn_search_gnt_o = fn_req_i.se && !blocked_i;

  always_comb begin
    fn_port = '0;
    if (fn_write_gnt_o) begin
      fn_port.we    = 1'b1;
      fn_port.entry = fn_req_i.entry;
      fn_port.word  = fn_req_i.word & WIDTH_MASK;
      fn_port.valid = fn_req_i.valid;
    end
    if (fn_search_gnt_o) begin
      fn_port.se  = 1'b1;
      fn_port.key = fn_req_i.key & WIDTH_MASK;
    end
  end

  // ==========================================================================
  // Test writes and searches
  // ==========================================================================

  // An operation that carries the origin flag cannot come from CAM-ML, so it
  // is dropped here rather than sent to the macro.
  logic                      test_write;
  logic         [DATA_W-1:0] key_flip;
  sno_cam_req_t              test_port;

  assign test_write    = op_i.en && op_i.we && !op_i.desc.origin;
  assign test_search_o = op_i.en && !op_i.we && !op_i.desc.origin;
  assign key_flip      = op_i.desc.cam_flip ? (DATA_W'(1) << op_i.addr) : '0;

  always_comb begin
    test_port = '0;
    if (test_write) begin
      test_port.we    = 1'b1;
      test_port.entry = op_i.addr[CAM_ADDR_W-1:0];
      test_port.word  = op_data_i & WIDTH_MASK;
      test_port.valid = op_i.desc.cam_valid;
    end
    if (test_search_o) begin
      test_port.se  = 1'b1;
      test_port.key = (op_data_i ^ key_flip) & WIDTH_MASK;
    end
  end

  assign mem_req_o = own_gnt_i ? test_port : fn_port;

  // ==========================================================================
  // Response word
  // ==========================================================================

  // Wiring only. The read data register of the collar takes this word at
  // S4+SL, so the search outputs are registered unchanged.
  always_comb begin
    rsp_word_o                      = '0;
    rsp_word_o[ENTRIES-1:0]         = mem_rsp_i.match[ENTRIES-1:0];
    rsp_word_o[ENTRIES+:ENTRY_BITS] = mem_rsp_i.addr[ENTRY_BITS-1:0];
    rsp_word_o[HIT_BIT]             = mem_rsp_i.hit;
    rsp_word_o[MULTI_BIT]           = mem_rsp_i.multi;
  end

  // Match lines above the entries and entry bits above the code width
  logic unused_rsp;

  assign unused_rsp = ^{mem_rsp_i.match, mem_rsp_i.addr};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (GEOM.port_type == PORT_CAM && cfg_check_cam(GEOM) == CFG_OK)
    else $fatal(1, "sno_collar_cam: not a legal CAM entry");
  end

  owned_port_is_test :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    own_gnt_i |-> !fn_write_gnt_o && !fn_search_gnt_o && mem_req_o == test_port);

  functional_port_passes :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) !own_gnt_i |-> mem_req_o == fn_port);

  test_op_needs_grant :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    !own_gnt_i |-> (mem_req_o.we == fn_write_gnt_o) && (mem_req_o.se == fn_search_gnt_o));

  word_and_key_in_width :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    ((mem_req_o.word | mem_req_o.key) & ~WIDTH_MASK) == '0);

  idle_fields_zero :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    (mem_req_o.we || (mem_req_o.entry == '0 && mem_req_o.word == '0 && !mem_req_o.valid)) &&
    (mem_req_o.se || mem_req_o.key == '0));
`endif

endmodule
