// ============================================================================
// sva_collar.sv : collar ownership and read timing checks
// ============================================================================

module sno_sva_collar #(
    parameter sno_pkg::sno_cfg_t CFG        = sno_pkg::SNO_CFG_DEFAULT,
    parameter int unsigned       GIDX       = 0,
    parameter type               fn_req_t   = sno_pkg::sno_fn_req_t,
    parameter type               fn_rsp_t   = sno_pkg::sno_fn_rsp_t,
    parameter type               mem_req_t  = sno_pkg::sno_mem_req_t,
    parameter type               mem_rsp_t  = sno_pkg::sno_mem_rsp_t,
    parameter type               tbus_req_t = sno_pkg::sno_tbus_req_t,
    parameter type               tbus_rsp_t = sno_pkg::sno_tbus_rsp_t
) (
    input logic      clk_i,
    input logic      rst_n_i,
    input fn_req_t   fn_req_i,
    input fn_rsp_t   fn_rsp_o,
    input mem_req_t  mem_req_o,
    input mem_rsp_t  mem_rsp_i,
    input tbus_req_t tbus_req_i,
    input tbus_rsp_t tbus_rsp_o,
    input logic      chain_update_i,
    input logic [sno_pkg::DATA_W-1:0] origin_q
);

  import sno_pkg::*;

  localparam sno_collar_cfg_t GEOM = CFG.collar[GIDX];
  localparam int unsigned LOCAL = GIDX % int'(CFG.collars_per_ctrl);
  localparam int unsigned LATENCY = int'(GEOM.latency);
  localparam logic IS_SP = GEOM.port_type == PORT_SP;
  localparam logic IS_2P = GEOM.port_type == PORT_2P;
  localparam logic IS_DP = GEOM.port_type == PORT_DP;
  localparam logic IS_ROM = GEOM.port_type == PORT_ROM;
  localparam logic [DATA_W-1:0] MASK = {DATA_W{1'b1}} >> (DATA_W - int'(GEOM.width));
  // A ROM read carries no write data or enables to the macro
  localparam logic [DATA_W-1:0] FN_MASK = IS_ROM ? '0 : MASK;
  localparam int unsigned AGE_W = 3;

  // ==========================================================================
  // Observers
  // ==========================================================================

  logic               named;
  logic               own_gnt;
  logic               fn_read;
  logic               accepted_read;
  logic [  AGE_W-1:0] read_age_q;
  logic [  AGE_W-1:0] wait_q;
  logic [LATENCY+1:0] read_line_q;
  logic [LATENCY+1:0] read_b_line_q;
  logic [ DATA_W-1:0] return_data_q;
  logic               write_q;
  logic               write_b_q;
  logic [ DATA_W-1:0] write_mask_q;
  logic               repair_write_q;
  logic               repair_update_q;
  logic [CHAIN_W-1:0] repair_written_q;
  sno_red_t           red_q;
  // Write data and the origin register model
  logic               write_origin_q;
  logic [ DATA_W-1:0] write_data_q;
  logic               pair_write_q;
  logic               pair_write_b_q;
  logic [ DATA_W-1:0] pair_data_q;
  logic               accepted_origin_read;
  logic [LATENCY+1:0] origin_line_q;
  sno_desc_t [LATENCY+1:0] origin_desc_line_q;
  logic [ DATA_W-1:0] origin_model_q;
  logic               origin_known_q;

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

  assign named         = tbus_req_i.own && (tbus_req_i.collar == COLLAR_W'(LOCAL));
  assign own_gnt       = tbus_rsp_o.own_gnt;
  assign fn_read       = (fn_rsp_o.gnt_a && !fn_req_i.a.we) || (fn_rsp_o.gnt_b && !fn_req_i.b.we);
  assign accepted_read = named && own_gnt && tbus_req_i.op.en && !tbus_req_i.op.we;

  assign accepted_origin_read = accepted_read && tbus_req_i.op.desc.origin;

  // The model loads on the edge that ends cycle t + 1 + RL for an origin read
  // accepted in t, and is known while the last origin read carried desc.transp.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      write_origin_q     <= 1'b0;
      write_data_q       <= '0;
      pair_write_q       <= 1'b0;
      pair_write_b_q     <= 1'b0;
      pair_data_q        <= '0;
      origin_line_q      <= '0;
      origin_desc_line_q <= '0;
      origin_model_q     <= '0;
      origin_known_q     <= 1'b1;
    end else begin
      write_origin_q     <= tbus_req_i.op.desc.origin;
      write_data_q       <= data_pattern(tbus_req_i.op.desc);
      pair_write_q       <= named && own_gnt && tbus_req_i.pair.en && tbus_req_i.pair.we && !IS_SP &&
                            !(IS_2P && tbus_req_i.op.en && tbus_req_i.op.we);
      pair_write_b_q     <= IS_2P || (IS_DP && !tbus_req_i.main_b);
      pair_data_q        <= data_pattern(tbus_req_i.pair.desc);
      origin_line_q      <= {origin_line_q[LATENCY:0], accepted_origin_read};
      origin_desc_line_q <= {origin_desc_line_q[LATENCY:0], tbus_req_i.op.desc};
      if (origin_line_q[LATENCY]) begin
        origin_model_q <= ((read_b_line_q[LATENCY] ? mem_rsp_i.rdata_b : mem_rsp_i.rdata_a) ^
                           data_pattern(origin_desc_line_q[LATENCY])) & MASK;
        origin_known_q <= origin_desc_line_q[LATENCY].transp;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      read_age_q    <= '1;
      wait_q        <= '0;
      read_line_q   <= '0;
      read_b_line_q <= '0;
      return_data_q <= '0;
      write_q       <= 1'b0;
      write_b_q     <= 1'b0;
      write_mask_q  <= '0;
      repair_write_q   <= 1'b0;
      repair_update_q  <= 1'b0;
      repair_written_q <= '0;
      red_q            <= '0;
    end else begin
      read_age_q    <= fn_read ? AGE_W'(1) : (read_age_q == '1) ? read_age_q : read_age_q + 1'b1;
      wait_q        <= (named && !own_gnt) ? wait_q + 1'b1 : '0;
      read_line_q   <= {read_line_q[LATENCY:0], accepted_read};
      read_b_line_q <= {read_b_line_q[LATENCY:0], IS_DP && tbus_req_i.main_b};
      return_data_q <= (read_b_line_q[LATENCY] ? mem_rsp_i.rdata_b : mem_rsp_i.rdata_a) & MASK;
      write_q       <= named && own_gnt && tbus_req_i.op.en && tbus_req_i.op.we;
      write_b_q     <= IS_2P || (IS_DP && tbus_req_i.main_b);
      write_mask_q  <= (tbus_req_i.op.desc.transp || tbus_req_i.op.desc.origin) ? MASK :
                       mask_pattern(tbus_req_i.op.desc.wmask);
      repair_write_q   <= named && own_gnt && tbus_req_i.repair_we;
      repair_update_q  <= chain_update_i;
      repair_written_q <= tbus_req_i.repair[CHAIN_W-1:0];
      red_q            <= mem_req_o.red;
    end
  end

  // ==========================================================================
  // Exclusive ownership
  // ==========================================================================

  test_op_needs_grant_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    (mem_req_o.a.en && !fn_rsp_o.gnt_a) || (mem_req_o.b.en && !fn_rsp_o.gnt_b) |-> own_gnt);

  owned_op_was_accepted_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    !(named && own_gnt && (tbus_req_i.op.en || tbus_req_i.pair.en)) |=>
      !own_gnt || !(mem_req_o.a.en || mem_req_o.b.en));

  no_functional_while_owned_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    named || own_gnt |-> !fn_rsp_o.gnt_a && !fn_rsp_o.gnt_b);

  functional_passes_through_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    !own_gnt |-> mem_req_o.a.en == fn_rsp_o.gnt_a && mem_req_o.b.en == fn_rsp_o.gnt_b &&
      (!fn_rsp_o.gnt_a || (mem_req_o.a.we == fn_req_i.a.we && mem_req_o.a.addr == fn_req_i.a.addr &&
                           mem_req_o.a.wdata == (fn_req_i.a.wdata & FN_MASK) &&
                           mem_req_o.a.bwe == (fn_req_i.a.bwe & FN_MASK))) &&
      (!fn_rsp_o.gnt_b || (mem_req_o.b.we == fn_req_i.b.we && mem_req_o.b.addr == fn_req_i.b.addr &&
                           mem_req_o.b.wdata == (fn_req_i.b.wdata & MASK) &&
                           mem_req_o.b.bwe == (fn_req_i.b.bwe & MASK))));

  functional_granted_when_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    !named && !own_gnt |->
      fn_rsp_o.gnt_a == (fn_req_i.a.req && (IS_SP || IS_DP || !fn_req_i.a.we)) &&
      fn_rsp_o.gnt_b == (fn_req_i.b.req && (IS_DP || (IS_2P && fn_req_i.b.we))));

  grant_after_drain_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) own_gnt |-> read_age_q > AGE_W'(LATENCY));

  grant_only_when_named_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) !named |=> !own_gnt);

  // ==========================================================================
  // Progress and read timing
  // ==========================================================================

  grant_within_latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) wait_q <= AGE_W'(LATENCY));

  test_read_at_macro_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) accepted_read |=> (IS_DP && $past(
      tbus_req_i.main_b
  )) ? (mem_req_o.b.en && !mem_req_o.b.we && mem_req_o.b.addr == $past(
      tbus_req_i.op.addr
  )) : (mem_req_o.a.en && !mem_req_o.a.we && mem_req_o.a.addr == $past(
      tbus_req_i.op.addr
  )));

  read_returns_on_time_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    tbus_rsp_o.rvalid == read_line_q[LATENCY+1]);

  read_data_returned_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    tbus_rsp_o.rdata == (tbus_rsp_o.rvalid ? return_data_q : '0));

  // ==========================================================================
  // Write enables
  // ==========================================================================

  test_write_enables_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    write_q |-> (write_b_q ? (mem_req_o.b.en && mem_req_o.b.we && mem_req_o.b.bwe == write_mask_q)
                           : (mem_req_o.a.en && mem_req_o.a.we && mem_req_o.a.bwe == write_mask_q)));

  // ==========================================================================
  // Write data and origin register
  // ==========================================================================

  test_write_data_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    write_q && !(write_origin_q && !origin_known_q) |->
    (write_b_q ? mem_req_o.b.wdata : mem_req_o.a.wdata) ==
    (((write_origin_q ? origin_model_q : '0) ^ write_data_q) & MASK));

  pair_write_data_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    pair_write_q |-> (pair_write_b_q ? mem_req_o.b.wdata : mem_req_o.a.wdata) == pair_data_q);

  origin_register_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    origin_known_q |-> origin_q == origin_model_q);

  // ==========================================================================
  // Repair writes
  // ==========================================================================

  repair_pins_need_grant_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    !(named && own_gnt && tbus_req_i.repair_we) && !chain_update_i |=> mem_req_o.red == red_q);

  repair_quiet_unless_owned_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    !(named && own_gnt) |-> tbus_rsp_o.repair == '0);

  repair_read_back_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    repair_write_q && !repair_update_q && named && own_gnt |-> tbus_rsp_o.repair == repair_written_q);

  // ==========================================================================
  // ROM collars
  // ==========================================================================

  if (IS_ROM) begin : g_rom
    rom_test_bus_reads_only_a :
    assert property (@(posedge clk_i) disable iff (!rst_n_i)
      named |-> !(tbus_req_i.op.en && tbus_req_i.op.we) && !tbus_req_i.pair.en &&
                !tbus_req_i.repair_we);

    rom_functional_write_refused_a :
    assert property (@(posedge clk_i) disable iff (!rst_n_i)
      !fn_rsp_o.gnt_b && !(fn_rsp_o.gnt_a && fn_req_i.a.we));

    rom_macro_read_only_a :
    assert property (@(posedge clk_i) disable iff (!rst_n_i)
      !mem_req_o.a.we && mem_req_o.a.wdata == '0 && mem_req_o.a.bwe == '0 &&
      mem_req_o.b == '0 && mem_req_o.red == '0);

    rom_no_repair_register_a :
    assert property (@(posedge clk_i) disable iff (!rst_n_i) tbus_rsp_o.repair == '0);
  end

endmodule

bind sno_collar sno_sva_collar #(
    .CFG       (CFG),
    .GIDX      (GIDX),
    .fn_req_t  (fn_req_t),
    .fn_rsp_t  (fn_rsp_t),
    .mem_req_t (mem_req_t),
    .mem_rsp_t (mem_rsp_t),
    .tbus_req_t(tbus_req_t),
    .tbus_rsp_t(tbus_rsp_t)
) u_sva_collar (
    .clk_i     (clk_i),
    .rst_n_i   (rst_n_i),
    .fn_req_i  (fn_req_i),
    .fn_rsp_o  (fn_rsp_o),
    .mem_req_o (mem_req_o),
    .mem_rsp_i (mem_rsp_i),
    .tbus_req_i(tbus_req_i),
    .tbus_rsp_o    (tbus_rsp_o),
    .chain_update_i(chain_update_i),
    .origin_q      (origin_q)
);
