// ============================================================================
// sno_fv_collar_cam.sv : CAM collar ownership and search timing proof
// ============================================================================

module sno_fv_collar_cam #(
    parameter int unsigned GIDX = 0
) (
    input logic                   clk_i,
    input logic                   rst_n_i,
    input sno_pkg::sno_cam_req_t  fn_req_i,
    input sno_pkg::sno_cam_rsp_t  mem_rsp_i,
    input sno_pkg::sno_tbus_req_t tbus_req_i
);

  import sno_pkg::*;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  // One controller with a RAM collar and CAM collars at SL 1 to 3, picked by
  // GIDX
  function automatic sno_cfg_t small_cfg();
    sno_cfg_t cfg;
    cfg                  = '0;
    cfg.num_ctrl         = 4'd1;
    cfg.collars_per_ctrl = 5'd4;
    cfg.spare_rows       = 3'd2;
    cfg.spare_cols       = 2'd1;
    cfg.fail_list        = 5'd4;
    cfg.collar[0]        = cam_entry(16, 8, 1, 1);
    cfg.collar[1]        = cam_entry(17, 8, 2, 1);
    cfg.collar[2]        = cam_entry(16, 9, 3, 1);
    cfg.collar[3]        = collar_entry(PORT_SP, 64, 8, 1, 4, perm_identity(), 1'b0, 1);
    return cfg;
  endfunction

  localparam sno_cfg_t CFG = small_cfg();
  localparam sno_collar_cfg_t GEOM = CFG.collar[GIDX];
  localparam int unsigned LATENCY = int'(GEOM.latency);
  localparam int unsigned ENTRIES = int'(GEOM.depth);
  localparam int unsigned ENTRY_BITS = cam_addr_bits(ENTRIES);
  localparam logic [DATA_W-1:0] MASK = {DATA_W{1'b1}} >> (DATA_W - int'(GEOM.width));
  localparam int unsigned AGE_W = 3;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  sno_cam_fn_rsp_t fn_rsp;
  sno_cam_req_t    mem_req;
  sno_tbus_rsp_t   tbus_rsp;

  sno_collar_cam #(
      .CFG (CFG),
      .GIDX(GIDX)
  ) u_collar (
      .clk_i     (clk_i),
      .rst_n_i   (rst_n_i),
      .fn_req_i  (fn_req_i),
      .fn_rsp_o  (fn_rsp),
      .mem_req_o (mem_req),
      .mem_rsp_i (mem_rsp_i),
      .tbus_req_i(tbus_req_i),
      .tbus_rsp_o(tbus_rsp)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  // The test bus and the functional port are left free, so pair, origin and
  // repair operations and operations sent before own_gnt are all tried.
  logic started = 1'b0;

  always_ff @(posedge clk_i) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n_i);
  end

  // ==========================================================================
  // Observers
  // ==========================================================================

  function automatic logic [DATA_W-1:0] data_pattern(sno_desc_t desc);
    logic [DATA_W-1:0] pattern;
    logic [       7:0] index;
    logic              intra;
    logic              plain;
    for (int b = 0; b < int'(DATA_W); b++) begin
      index = 8'(b);
      intra = desc.intra_k >= 4'd1 && desc.intra_k <= 4'(INTRA_MAX) && index[3'(desc.intra_k-4'd1)];
      unique case (desc.bg)
        BG_CHECKER:     plain = desc.row_parity ^ desc.col_parity;
        BG_INV_CHECKER: plain = !(desc.row_parity ^ desc.col_parity);
        BG_ROW_STRIPE:  plain = desc.row_parity;
        BG_COL_STRIPE:  plain = desc.col_parity;
        BG_INTRA:       plain = intra;
        default:        plain = 1'b0;
      endcase
      if (desc.transp) begin
        plain = (desc.bg == BG_SOLID || (desc.bg == BG_INTRA && intra)) && desc.invert;
        pattern[b] = MASK[b] && plain;
      end else begin
        pattern[b] = MASK[b] && (plain ^ desc.invert);
      end
    end
    return pattern;
  endfunction

  function automatic logic [DATA_W-1:0] response_word(sno_cam_rsp_t rsp);
    logic [DATA_W-1:0] word;
    word = '0;
    for (int e = 0; e < int'(ENTRIES); e++) word[e] = rsp.match[e];
    for (int b = 0; b < int'(ENTRY_BITS); b++) word[int'(ENTRIES)+b] = rsp.addr[b];
    word[ENTRIES+ENTRY_BITS]   = rsp.hit;
    word[ENTRIES+ENTRY_BITS+1] = rsp.multi;
    return word;
  endfunction

  logic                       named;
  logic                       own_gnt;
  logic                       accepted_write;
  logic                       accepted_search;
  logic         [  AGE_W-1:0] search_age_q;
  logic         [  AGE_W-1:0] wait_q;
  logic                       named_q;
  logic                       past_valid_q;
  logic                       write_q;
  logic                       search_q;
  sno_tbus_op_t               op_q;
  logic         [ DATA_W-1:0] key_q;
  logic         [LATENCY+1:0] search_line_q;
  logic         [ DATA_W-1:0] return_word_q;

  assign named = tbus_req_i.own && (tbus_req_i.collar == COLLAR_W'(GIDX));
  assign own_gnt = tbus_rsp.own_gnt;
  assign accepted_write  = named && own_gnt && tbus_req_i.op.en && tbus_req_i.op.we &&
      !tbus_req_i.op.desc.origin;
  assign accepted_search = named && own_gnt && tbus_req_i.op.en && !tbus_req_i.op.we &&
      !tbus_req_i.op.desc.origin;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      search_age_q  <= '1;
      wait_q        <= '0;
      named_q       <= 1'b0;
      past_valid_q  <= 1'b0;
      write_q       <= 1'b0;
      search_q      <= 1'b0;
      op_q          <= '0;
      key_q         <= '0;
      search_line_q <= '0;
      return_word_q <= '0;
    end else begin
      past_valid_q <= 1'b1;
      search_age_q  <= fn_rsp.search_gnt ? AGE_W'(1) :
                       (search_age_q == '1) ? search_age_q : search_age_q + 1'b1;
      wait_q <= (named && !own_gnt) ? wait_q + 1'b1 : '0;
      named_q <= named;
      write_q <= accepted_write;
      search_q <= accepted_search;
      op_q <= tbus_req_i.op;
      key_q <= (data_pattern(
          tbus_req_i.op.desc
      ) ^ (tbus_req_i.op.desc.cam_flip ? DATA_W'(1) << tbus_req_i.op.addr : '0)) & MASK;
      search_line_q <= {search_line_q[LATENCY:0], accepted_search};
      return_word_q <= response_word(mem_rsp_i);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Exclusive ownership
  test_op_needs_grant :
  assert property (@(posedge clk_i) !rst_n_i || own_gnt ||
    (mem_req.we == fn_rsp.write_gnt && mem_req.se == fn_rsp.search_gnt));

  owned_op_was_accepted :
  assert property (@(posedge clk_i) !rst_n_i || !past_valid_q || !own_gnt ||
    ((mem_req.we == write_q) && (mem_req.se == search_q)));

  no_functional_while_owned :
  assert property (@(posedge clk_i) !rst_n_i ||
    !(named || own_gnt) || (!fn_rsp.write_gnt && !fn_rsp.search_gnt));

  functional_granted_when_free :
  assert property (@(posedge clk_i) !rst_n_i || named || own_gnt ||
    (fn_rsp.write_gnt == fn_req_i.we && fn_rsp.search_gnt == fn_req_i.se));

  functional_passes_through :
  assert property (@(posedge clk_i) !rst_n_i || own_gnt ||
    ((!fn_rsp.write_gnt || (mem_req.entry == fn_req_i.entry &&
                        mem_req.word == (fn_req_i.word & MASK) &&
                        mem_req.valid == fn_req_i.valid)) &&
     (!fn_rsp.search_gnt || mem_req.key == (fn_req_i.key & MASK))));

  functional_response :
  assert property (@(posedge clk_i) !rst_n_i || fn_rsp.search == mem_rsp_i);

  grant_after_drain :
  assert property (@(posedge clk_i) !rst_n_i || !own_gnt || search_age_q > AGE_W'(LATENCY));

  grant_within_latency :
  assert property (@(posedge clk_i) !rst_n_i || wait_q <= AGE_W'(LATENCY));

  // Test operations one cycle after the bus
  test_write_content :
  assert property (@(posedge clk_i) !rst_n_i || !past_valid_q || !write_q ||
    (mem_req.entry == op_q.addr[CAM_ADDR_W-1:0] && mem_req.valid == op_q.desc.cam_valid &&
     mem_req.word == data_pattern(
      op_q.desc
  )));

  test_search_key :
  assert property (@(posedge clk_i) !rst_n_i || !past_valid_q || !search_q || mem_req.key == key_q);

  // Response word at S4+SL
  response_on_time :
  assert property (@(posedge clk_i) !rst_n_i || tbus_rsp.rvalid == search_line_q[LATENCY+1]);

  response_data :
  assert property (@(posedge clk_i) !rst_n_i ||
    tbus_rsp.rdata == (tbus_rsp.rvalid ? return_word_q : '0));

  // No repair register
  no_repair_response :
  assert property (@(posedge clk_i) tbus_rsp.repair == '0);

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always @(posedge clk_i) begin
    if (rst_n_i) begin
      cover_drain_wait : cover (wait_q == AGE_W'(LATENCY));
      cover_test_write : cover (write_q && past_valid_q && mem_req.valid);
      cover_flip_search : cover (search_q && past_valid_q && op_q.desc.cam_flip);
      cover_response : cover (tbus_rsp.rvalid && tbus_rsp.rdata[ENTRIES+ENTRY_BITS]);
      cover_origin_dropped :
      cover (past_valid_q && own_gnt && named_q && op_q.en && op_q.desc.origin && mem_req == '0);
      cover_functional_both : cover (fn_rsp.write_gnt && fn_rsp.search_gnt);
    end
  end

endmodule
