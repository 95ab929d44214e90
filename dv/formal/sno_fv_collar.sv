// ============================================================================
// sno_fv_collar.sv : collar ownership and read timing proof
// ============================================================================

module sno_fv_collar #(
    parameter int unsigned GIDX = 0
) (
    input logic                   clk_i,
    input logic                   rst_n_i,
    input sno_pkg::sno_fn_req_t   fn_req_i,
    input sno_pkg::sno_mem_rsp_t  mem_rsp_i,
    input sno_pkg::sno_tbus_req_t tbus_req_i,
    input logic                   chain_i,
    input logic                   chain_shift_i,
    input logic                   chain_update_i
);

  import sno_pkg::*;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  // One controller with five 8-bit collars, picked by GIDX
  function automatic sno_cfg_t small_cfg();
    sno_cfg_t cfg;
    cfg                  = '0;
    cfg.num_ctrl         = 4'd1;
    cfg.collars_per_ctrl = 5'd5;
    cfg.spare_rows       = 3'd2;
    cfg.spare_cols       = 2'd1;
    cfg.fail_list        = 5'd4;
    cfg.collar[0]        = collar_entry(PORT_SP, 64, 8, 1, 4, perm_identity(), 1'b0, 1);
    cfg.collar[1]        = collar_entry(PORT_SP, 64, 8, 3, 4, perm_identity(), 1'b0, 1);
    cfg.collar[2]        = collar_entry(PORT_2P, 64, 8, 2, 4, perm_identity(), 1'b0, 1);
    cfg.collar[3]        = collar_entry(PORT_DP, 64, 8, 3, 4, perm_identity(), 1'b0, 1);
    cfg.collar[4]        = collar_entry(PORT_ROM, 64, 8, 2, 4, perm_identity(), 1'b0, 1);
    return cfg;
  endfunction

  localparam sno_cfg_t CFG = small_cfg();
  localparam sno_collar_cfg_t GEOM = CFG.collar[GIDX];
  localparam int unsigned LATENCY = int'(GEOM.latency);
  localparam logic IS_SP = GEOM.port_type == PORT_SP;
  localparam logic IS_2P = GEOM.port_type == PORT_2P;
  localparam logic IS_DP = GEOM.port_type == PORT_DP;
  localparam logic IS_ROM = GEOM.port_type == PORT_ROM;
  localparam logic [DATA_W-1:0] MASK = {DATA_W{1'b1}} >> (DATA_W - int'(GEOM.width));
  localparam logic [DATA_W-1:0] FN_MASK = IS_ROM ? '0 : MASK;
  localparam int unsigned AGE_W = 3;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  sno_fn_rsp_t   fn_rsp;
  sno_mem_req_t  mem_req;
  sno_tbus_rsp_t tbus_rsp;
  logic          chain_out;

  sno_collar #(
      .CFG (CFG),
      .GIDX(GIDX)
  ) u_collar (
      .clk_i         (clk_i),
      .rst_n_i       (rst_n_i),
      .fn_req_i      (fn_req_i),
      .fn_rsp_o      (fn_rsp),
      .mem_req_o     (mem_req),
      .mem_rsp_i     (mem_rsp_i),
      .tbus_req_i    (tbus_req_i),
      .tbus_rsp_o    (tbus_rsp),
      .chain_i       (chain_i),
      .chain_o       (chain_out),
      .chain_shift_i  (chain_shift_i),
      .chain_update_i (chain_update_i),
      .chain_capture_i(1'b0)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  // The test bus and the functional ports are left free, so the proof also
  // covers a controller that sends operations before it has seen own_gnt.
  logic started = 1'b0;

  always_ff @(posedge clk_i) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n_i);
  end

  // ==========================================================================
  // Observers
  // ==========================================================================

  logic          named;
  logic          own_gnt;
  logic          fn_read;
  logic          port_a_takes;
  logic          port_b_takes;
  logic          accepted_read;
  sno_mem_port_t expect_fn_a;
  sno_mem_port_t expect_fn_b;

  assign named         = tbus_req_i.own && (tbus_req_i.collar == COLLAR_W'(GIDX));
  assign own_gnt       = tbus_rsp.own_gnt;
  assign fn_read       = (fn_rsp.gnt_a && !fn_req_i.a.we) || (fn_rsp.gnt_b && !fn_req_i.b.we);
  assign port_a_takes  = IS_SP || IS_DP || !fn_req_i.a.we;
  assign port_b_takes  = IS_DP || (IS_2P && fn_req_i.b.we);
  assign accepted_read = named && own_gnt && tbus_req_i.op.en && !tbus_req_i.op.we;

  always_comb begin
    expect_fn_a       = '0;
    expect_fn_a.en    = 1'b1;
    expect_fn_a.we    = fn_req_i.a.we;
    expect_fn_a.addr  = fn_req_i.a.addr;
    expect_fn_a.wdata = fn_req_i.a.wdata & FN_MASK;
    expect_fn_a.bwe   = fn_req_i.a.bwe & FN_MASK;
    expect_fn_b       = '0;
    expect_fn_b.en    = 1'b1;
    expect_fn_b.we    = fn_req_i.b.we;
    expect_fn_b.addr  = fn_req_i.b.addr;
    expect_fn_b.wdata = fn_req_i.b.wdata & MASK;
    expect_fn_b.bwe   = fn_req_i.b.bwe & MASK;
  end

  // Cycles since the last functional read grant, saturating
  logic [  AGE_W-1:0] read_age_q;
  // Cycles own has been waiting for own_gnt
  logic [  AGE_W-1:0] wait_q;
  // Previous-cycle test bus acceptance
  logic               test_op_q;
  logic               test_read_q;
  logic               test_read_b_q;
  logic [ ADDR_W-1:0] test_addr_q;
  logic               named_q;
  logic               past_valid_q;
  // Previous-cycle test writes and the enables the mask pattern gives them
  logic               test_write_q;
  logic               test_write_b_q;
  logic [ ADDR_W-1:0] test_write_addr_q;
  logic [ DATA_W-1:0] test_write_mask_q;
  logic               pair_write_q;
  logic               pair_write_b_q;
  logic [ ADDR_W-1:0] pair_write_addr_q;
  logic [ DATA_W-1:0] pair_write_mask_q;
  logic               test_write_origin_q;
  logic [ DATA_W-1:0] test_write_data_q;
  logic [ DATA_W-1:0] pair_write_data_q;
  // Origin reads on their way back and the register they load
  logic               accepted_origin_read;
  logic               accepted_origin_write;
  logic [LATENCY+1:0] origin_line_q;
  sno_desc_t [LATENCY+1:0] origin_desc_line_q;
  logic [ DATA_W-1:0] origin_model_q;
  logic               origin_known_q;
  logic [ ADDR_W-1:0] origin_addr_q;
  logic [  AGE_W-1:0] since_origin_q;
  logic               quiet_since_origin_q;
  logic               transparent_owned_q;
  // Accepted reads on their way back, entry k accepted k + 1 cycles ago
  logic [LATENCY+1:0] read_line_q;
  logic [LATENCY+1:0] read_b_line_q;
  logic [ DATA_W-1:0] return_data_q;
  // No test write or paired operation accepted in the previous cycle
  logic               bus_quiet_q;
  // Previous-cycle repair write and chain update
  logic               repair_write_q;
  logic               repair_update_q;
  logic [CHAIN_W-1:0] repair_written_q;
  sno_red_t           red_q;

  function automatic logic [DATA_W-1:0] mask_pattern(sno_wmask_e wmask);
    logic [DATA_W-1:0] pattern;
    for (int b = 0; b < int'(DATA_W); b++) begin
      unique case (wmask)
        WMASK_EVEN: pattern[b] = MASK[b] && (b % 2 == 0);
        WMASK_ODD:  pattern[b] = MASK[b] && (b % 2 == 1);
        default:    pattern[b] = MASK[b];
      endcase
    end
    return pattern;
  endfunction

  // Data pattern of a descriptor at the collar's width, before any origin
  function automatic logic [DATA_W-1:0] data_pattern(sno_desc_t desc);
    logic [DATA_W-1:0] pattern;
    logic [       7:0] index;
    logic              column;
    logic              intra;
    logic              plain;
    logic              flip;
    for (int b = 0; b < int'(DATA_W); b++) begin
      index  = 8'(b);
      column = desc.col_parity ^ (GEOM.mirror && desc.mirror_en && b < int'(GEOM.width) / 2);
      intra  = desc.intra_k >= 4'd1 && desc.intra_k <= 4'(INTRA_MAX) &&
               index[3'(desc.intra_k - 4'd1)];
      unique case (desc.bg)
        BG_CHECKER:     plain = desc.row_parity ^ column;
        BG_INV_CHECKER: plain = !(desc.row_parity ^ column);
        BG_ROW_STRIPE:  plain = desc.row_parity;
        BG_COL_STRIPE:  plain = column;
        BG_INTRA:       plain = intra;
        default:        plain = 1'b0;
      endcase
      flip       = desc.bg == BG_SOLID || (desc.bg == BG_INTRA && intra);
      pattern[b] = MASK[b] && (desc.transp ? flip && desc.invert : plain ^ desc.invert);
    end
    return pattern;
  endfunction

  logic accepted_write;
  logic accepted_pair_write;

  // The test bus is left free, so a ROM collar is also sent writes, which it
  // must drop.
  assign accepted_write = named && own_gnt && tbus_req_i.op.en && tbus_req_i.op.we && !IS_ROM;
  assign accepted_pair_write = named && own_gnt && tbus_req_i.pair.en && tbus_req_i.pair.we &&
      !IS_SP && !IS_ROM && !(IS_2P && tbus_req_i.op.en && tbus_req_i.op.we);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      test_write_q      <= 1'b0;
      test_write_b_q    <= 1'b0;
      test_write_addr_q <= '0;
      test_write_mask_q <= '0;
      pair_write_q      <= 1'b0;
      pair_write_b_q    <= 1'b0;
      pair_write_addr_q <= '0;
      pair_write_mask_q <= '0;
      test_write_origin_q <= 1'b0;
      test_write_data_q   <= '0;
      pair_write_data_q   <= '0;
    end else begin
      test_write_q      <= accepted_write;
      test_write_b_q    <= IS_2P || (IS_DP && tbus_req_i.main_b);
      test_write_addr_q <= tbus_req_i.op.addr;
      test_write_mask_q <= (tbus_req_i.op.desc.transp || tbus_req_i.op.desc.origin) ? MASK :
                           mask_pattern(tbus_req_i.op.desc.wmask);
      pair_write_q      <= accepted_pair_write;
      pair_write_b_q    <= IS_2P || (IS_DP && !tbus_req_i.main_b);
      pair_write_addr_q <= tbus_req_i.pair.addr;
      pair_write_mask_q <= tbus_req_i.pair.desc.transp ? MASK :
                           mask_pattern(tbus_req_i.pair.desc.wmask);
      test_write_origin_q <= tbus_req_i.op.desc.origin;
      test_write_data_q   <= data_pattern(tbus_req_i.op.desc);
      pair_write_data_q   <= data_pattern(tbus_req_i.pair.desc);
    end
  end

  // The model register loads on the edge that ends cycle t + 1 + RL for an
  // origin read accepted in cycle t. Its value is known only while the last
  // origin read carried desc.transp, as every origin read of a transparent
  // session does.
  assign accepted_origin_read  = accepted_read && tbus_req_i.op.desc.origin;
  assign accepted_origin_write = accepted_write && tbus_req_i.op.desc.origin;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      origin_line_q        <= '0;
      origin_desc_line_q   <= '0;
      origin_model_q       <= '0;
      origin_known_q       <= 1'b1;
      origin_addr_q        <= '0;
      since_origin_q       <= '1;
      quiet_since_origin_q <= 1'b0;
      transparent_owned_q  <= 1'b0;
    end else begin
      origin_line_q      <= {origin_line_q[LATENCY:0], accepted_origin_read};
      origin_desc_line_q <= {origin_desc_line_q[LATENCY:0], tbus_req_i.op.desc};
      if (origin_line_q[LATENCY]) begin
        origin_model_q <= ((read_b_line_q[LATENCY] ? mem_rsp_i.rdata_b : mem_rsp_i.rdata_a) ^
                           data_pattern(origin_desc_line_q[LATENCY])) & MASK;
        origin_known_q <= origin_desc_line_q[LATENCY].transp;
      end

      // Last origin read and the owned idle cycles after it
      if (accepted_origin_read) begin
        origin_addr_q        <= tbus_req_i.op.addr;
        since_origin_q       <= AGE_W'(1);
        quiet_since_origin_q <= 1'b1;
      end else begin
        if (since_origin_q != '1) since_origin_q <= since_origin_q + 1'b1;
        quiet_since_origin_q <= quiet_since_origin_q && named && own_gnt &&
                                !tbus_req_i.op.en && !tbus_req_i.pair.en && fn_req_i.a.req;
      end

      // Transparent traffic seen since own rose
      transparent_owned_q <= (named || own_gnt) &&
          (transparent_owned_q || (named && own_gnt && tbus_req_i.op.en && tbus_req_i.op.desc.transp));
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      read_age_q    <= '1;
      wait_q        <= '0;
      test_op_q     <= 1'b0;
      test_read_q   <= 1'b0;
      test_read_b_q <= 1'b0;
      test_addr_q   <= '0;
      named_q       <= 1'b0;
      past_valid_q  <= 1'b0;
      read_line_q   <= '0;
      read_b_line_q <= '0;
      return_data_q <= '0;
      bus_quiet_q      <= 1'b1;
      repair_write_q   <= 1'b0;
      repair_update_q  <= 1'b0;
      repair_written_q <= '0;
      red_q            <= '0;
    end else begin
      past_valid_q  <= 1'b1;
      read_age_q    <= fn_read ? AGE_W'(1) : (read_age_q == '1) ? read_age_q : read_age_q + 1'b1;
      wait_q        <= (named && !own_gnt) ? wait_q + 1'b1 : '0;
      test_op_q     <= named && own_gnt && (tbus_req_i.op.en || tbus_req_i.pair.en);
      test_read_q   <= accepted_read;
      test_read_b_q <= IS_DP && tbus_req_i.main_b;
      test_addr_q   <= tbus_req_i.op.addr;
      named_q       <= named;
      read_line_q   <= {read_line_q[LATENCY:0], accepted_read};
      read_b_line_q <= {read_b_line_q[LATENCY:0], IS_DP && tbus_req_i.main_b};
      return_data_q <= (read_b_line_q[LATENCY] ? mem_rsp_i.rdata_b : mem_rsp_i.rdata_a) & MASK;
      bus_quiet_q      <= !(named && own_gnt && ((tbus_req_i.op.en && tbus_req_i.op.we) ||
                                                     tbus_req_i.pair.en));
      repair_write_q   <= named && own_gnt && tbus_req_i.repair_we && !IS_ROM;
      repair_update_q  <= chain_update_i;
      repair_written_q <= tbus_req_i.repair[CHAIN_W-1:0];
      red_q            <= mem_req.red;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Exclusive ownership
  test_op_needs_grant :
  assert property (@(posedge clk_i) !rst_n_i ||
    ((!mem_req.a.en || fn_rsp.gnt_a || own_gnt) && (!mem_req.b.en || fn_rsp.gnt_b || own_gnt)));

  owned_op_was_accepted :
  assert property (@(posedge clk_i) !rst_n_i || !past_valid_q ||
    !own_gnt || !(mem_req.a.en || mem_req.b.en) || test_op_q);

  no_functional_while_owned :
  assert property (@(posedge clk_i) !rst_n_i ||
    !(named || own_gnt) || (!fn_rsp.gnt_a && !fn_rsp.gnt_b));

  functional_passes_through :
  assert property (@(posedge clk_i) !rst_n_i || own_gnt ||
    ((mem_req.a == (fn_rsp.gnt_a ? expect_fn_a : '0)) &&
     (mem_req.b == (fn_rsp.gnt_b ? expect_fn_b : '0))));

  functional_granted_when_free :
  assert property (@(posedge clk_i) !rst_n_i || named || own_gnt ||
    ((fn_rsp.gnt_a == (fn_req_i.a.req && port_a_takes)) &&
     (fn_rsp.gnt_b == (fn_req_i.b.req && port_b_takes))));

  grant_after_drain :
  assert property (@(posedge clk_i) !rst_n_i || !own_gnt || read_age_q > AGE_W'(LATENCY));

  grant_only_when_named :
  assert property (@(posedge clk_i) !rst_n_i || !past_valid_q || !own_gnt || named_q);

  // Progress
  grant_within_latency :
  assert property (@(posedge clk_i) !rst_n_i || wait_q <= AGE_W'(LATENCY));

  // Read timing
  test_read_at_macro :
  assert property (@(posedge clk_i) !rst_n_i || !past_valid_q || !test_read_q ||
    (test_read_b_q ? (mem_req.b.en && !mem_req.b.we && mem_req.b.addr == test_addr_q)
                   : (mem_req.a.en && !mem_req.a.we && mem_req.a.addr == test_addr_q)));

  read_returns_on_time :
  assert property (@(posedge clk_i) !rst_n_i || tbus_rsp.rvalid == read_line_q[LATENCY+1]);

  read_data_returned :
  assert property (@(posedge clk_i) !rst_n_i ||
    tbus_rsp.rdata == (tbus_rsp.rvalid ? return_data_q : '0));

  // Test write enables
  test_write_enables :
  assert property (@(posedge clk_i) !rst_n_i || !past_valid_q || !test_write_q ||
    (test_write_b_q ? (mem_req.b.en && mem_req.b.we && mem_req.b.addr == test_write_addr_q &&
                       mem_req.b.bwe == test_write_mask_q)
                    : (mem_req.a.en && mem_req.a.we && mem_req.a.addr == test_write_addr_q &&
                       mem_req.a.bwe == test_write_mask_q)));

  pair_write_enables :
  assert property (@(posedge clk_i) !rst_n_i || !past_valid_q || !pair_write_q ||
    (pair_write_b_q ? (mem_req.b.en && mem_req.b.we && mem_req.b.addr == pair_write_addr_q &&
                       mem_req.b.bwe == pair_write_mask_q)
                    : (mem_req.a.en && mem_req.a.we && mem_req.a.addr == pair_write_addr_q &&
                       mem_req.a.bwe == pair_write_mask_q)));

  // Write data, from the pattern and the origin register only
  test_write_data :
  assert property (@(posedge clk_i) !rst_n_i || !past_valid_q || !test_write_q ||
    (test_write_origin_q && !origin_known_q) ||
    ((test_write_b_q ? mem_req.b.wdata : mem_req.a.wdata) ==
     (((test_write_origin_q ? origin_model_q : '0) ^ test_write_data_q) & MASK)));

  pair_write_data :
  assert property (@(posedge clk_i) !rst_n_i || !past_valid_q || !pair_write_q ||
    (pair_write_b_q ? mem_req.b.wdata : mem_req.a.wdata) == pair_write_data_q);

  origin_register :
  assert property (@(posedge clk_i) !rst_n_i || !origin_known_q ||
    u_collar.origin_q == origin_model_q);

  test_enables_only_on_writes :
  assert property (@(posedge clk_i) !rst_n_i || !own_gnt ||
    ((mem_req.a.we || mem_req.a.bwe == '0) && (mem_req.b.we || mem_req.b.bwe == '0)));

  // A run of reads, as in a signature pass, never writes the macro
  no_write_without_bus_write :
  assert property (@(posedge clk_i) !rst_n_i || !own_gnt || !bus_quiet_q ||
    (!mem_req.a.we && !mem_req.b.we && mem_req.a.bwe == '0 && mem_req.b.bwe == '0));

  // Port use by type
  port_use_by_type :
  assert property (@(posedge clk_i) !rst_n_i ||
    ((!IS_SP || mem_req.b == '0) && (!IS_2P || (!mem_req.a.we && mem_req.b.we == mem_req.b.en))));

  // Repair writes
  repair_pins_need_grant :
  assert property (@(posedge clk_i) !rst_n_i || !past_valid_q || repair_write_q ||
    repair_update_q || mem_req.red == red_q);

  repair_quiet_unless_owned :
  assert property (@(posedge clk_i) !rst_n_i || (named && own_gnt) || tbus_rsp.repair == '0);

  repair_read_back :
  assert property (@(posedge clk_i) !rst_n_i || !repair_write_q || repair_update_q ||
    !(named && own_gnt) || tbus_rsp.repair == repair_written_q);

  // ROM collars, whatever the test bus and the functional client send
  rom_macro_read_only :
  assert property (@(posedge clk_i) !rst_n_i || !IS_ROM ||
    (!mem_req.a.we && mem_req.a.wdata == '0 && mem_req.a.bwe == '0 && mem_req.b == '0 &&
     mem_req.red == '0));

  rom_functional_write_refused :
  assert property (@(posedge clk_i) !rst_n_i || !IS_ROM ||
    (!fn_rsp.gnt_b && !(fn_rsp.gnt_a && fn_req_i.a.we)));

  rom_chain_passes_by :
  assert property (@(posedge clk_i) !IS_ROM || (chain_out == chain_i && tbus_rsp.repair == '0));

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always @(posedge clk_i) begin
    if (rst_n_i) begin
      cover_drain_wait : cover (wait_q == AGE_W'(LATENCY));
      cover_grant_after_read : cover (own_gnt && read_age_q == AGE_W'(LATENCY + 1));
      cover_test_read : cover (test_read_q && past_valid_q);
      cover_masked_write : cover (test_write_q && past_valid_q && test_write_mask_q != MASK &&
                                  test_write_mask_q != '0);
      cover_read_back : cover (tbus_rsp.rvalid && tbus_rsp.rdata != '0);
      cover_repair_write : cover (repair_write_q && named && own_gnt && tbus_rsp.repair != '0);
      cover_functional : cover ((fn_rsp.gnt_a || fn_rsp.gnt_b) && !own_gnt && past_valid_q);
      cover_read_run : cover (own_gnt && bus_quiet_q && test_read_q && tbus_req_i.op.en &&
                              !tbus_req_i.op.we && fn_req_i.a.req && fn_req_i.a.we);
      cover_origin_write : cover (test_write_q && test_write_origin_q && past_valid_q &&
                                  origin_known_q && origin_model_q != '0);
      cover_sweep_step : cover (accepted_origin_write && tbus_req_i.op.desc.transp &&
                                tbus_req_i.op.addr == origin_addr_q &&
                                since_origin_q == AGE_W'(LATENCY + 1) && fn_req_i.a.req);
      cover_paused_write : cover (accepted_origin_write && tbus_req_i.op.addr == origin_addr_q &&
                                  quiet_since_origin_q && since_origin_q > AGE_W'(LATENCY + 1));
      cover_release_after_transparent : cover (transparent_owned_q && !named && !own_gnt &&
                                               fn_rsp.gnt_a);
    end
  end

  // Only a dual-port collar writes the pair beside the main operation.
  if (IS_DP) begin : g_dp_cover
    always @(posedge clk_i) begin
      if (rst_n_i) begin
        cover_pair_beside_origin : cover (pair_write_q && past_valid_q && test_write_q &&
                                          test_write_origin_q && origin_model_q != '0 &&
                                          pair_write_data_q != '0);
      end
    end
  end

endmodule
