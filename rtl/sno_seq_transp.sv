// ============================================================================
// sno_seq_transp.sv : transparent pass and restore sweep control
// ============================================================================

module sno_seq_transp #(
    parameter type op_t = sno_pkg::sno_seq_op_t
) (
    input  logic                                                       clk_i,
    input  logic                                                       rst_n_i,
    // Session and collar
    input  logic                                                       transparent_i,
    input  logic                                                       collar_start_i,
    input  logic                     [     sno_pkg::WIDTH_W-1:0]       collar_width_i,
    input  logic                     [       sno_pkg::LAT_W-1:0]       collar_latency_i,
    input  sno_pkg::sno_pair_word_t  [   sno_pkg::MAX_PAIRS-1:0]       pairs_i,
    input  logic                     [sno_pkg::MAX_ELEMENTS-1:0][31:0] prog_i,
    input  logic                                                       prog_p0_i,
    input  logic                     [      sno_pkg::ELEM_W-1:0]       prog_last_i,
    output logic                                                       active_o,
    output logic                     [   sno_pkg::MAX_PAIRS-1:0]       flat_o,
    // Pass order
    input  sno_pkg::sno_alg_e                                          alg_i,
    input  sno_pkg::sno_alg_e                                          next_alg_i,
    input  logic                     [      sno_pkg::ELEM_W-1:0]       element_i,
    input  logic                                                       enter_pair_i,
    input  logic                                                       enter_element_i,
    output logic                                                       same_pair_o,
    output logic                                                       first_ready_o,
    output logic                     [      sno_pkg::ELEM_W-1:0]       first_index_o,
    output logic                     [      sno_pkg::ELEM_W-1:0]       following_index_o,
    // Element words, reduced to their reads in a prediction pass
    output sno_pkg::sno_march_word_t                                   first_word_o,
    output sno_pkg::sno_wmask_e      [     sno_pkg::MAX_OPS-1:0]       first_masks_o,
    output logic                     [      sno_pkg::ELEM_W-1:0]       first_last_o,
    output sno_pkg::sno_march_word_t                                   following_word_o,
    output sno_pkg::sno_wmask_e      [     sno_pkg::MAX_OPS-1:0]       following_masks_o,
    // Position of the sequencer
    input  logic                                                       running_i,
    input  sno_pkg::sno_dir_e                                          dir_i,
    input  logic                     [     sno_pkg::OPIDX_W-1:0]       ops_m1_i,
    input  sno_pkg::sno_op_e         [     sno_pkg::MAX_OPS-1:0]       ops_i,
    input  logic                                                       address_start_i,
    input  logic                                                       address_end_i,
    input  logic                                                       element_end_i,
    input  logic                                                       pass_end_i,
    input  logic                                                       issue_i,
    input  logic                                                       hold_i,
    input  logic                                                       abort_i,
    // Issue control
    output logic                                                       abort_o,
    output logic                                                       stall_o,
    output logic                                                       park_o,
    // Issued operation
    input  op_t                                                        op_i,
    output op_t                                                        op_o,
    output logic                     [     sno_pkg::OPIDX_W-1:0]       op_index_o,
    // Restore sweep
    input  logic                     [      sno_pkg::ADDR_W-1:0]       sweep_i,
    input  logic                                                       addr_last_i,
    output logic                                                       sweeping_o,
    output logic                                                       sweep_down_o,
    output logic                                                       sweep_step_o,
    output logic                                                       sweep_issue_o,
    output logic                                                       restore_o
);

  import sno_pkg::*;

  typedef logic [MAX_OPS-1:0][OPIDX_W-1:0] op_map_t;

  // ==========================================================================
  // Session and applicable pairs
  // ==========================================================================

  logic             active_q;
  logic [LAT_W-1:0] latency_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      active_q  <= 1'b0;
      latency_q <= '0;
    end else if (collar_start_i) begin
      active_q  <= transparent_i;
      latency_q <= collar_latency_i;
    end
  end

  // Pairs with a zero flip mask
  always_comb begin
    for (int unsigned p = 0; p < MAX_PAIRS; p++) begin
      flat_o[p] = !(pairs_i[p].bg == BG_SOLID || (pairs_i[p].bg == BG_INTRA &&
          pairs_i[p].intra_k != '0 && pairs_i[p].intra_k <= 4'(INTRA_MAX) &&
          ((WIDTH_W + 1)'(1) << (pairs_i[p].intra_k - 4'd1)) < {1'b0, collar_width_i}));
    end
  end

  assign active_o = active_q;

  // ==========================================================================
  // Pass order
  // ==========================================================================

  sno_pass_e                    pass_q;
  sno_pass_e                    next_pass;
  logic                         pass_open_q;
  logic                         test_open_q;
  logic      [      ELEM_W-1:0] skip_q;
  logic      [MAX_ELEMENTS-1:0] prog_march;
  logic      [MAX_ELEMENTS-1:0] march;
  logic      [MAX_ELEMENTS-1:0] next_march;

  // Lowest March element above the given one
  function automatic logic [ELEM_W-1:0] march_after(logic [MAX_ELEMENTS-1:0] candidates,
                                                    logic [ELEM_W-1:0] index);
    for (int unsigned e = 0; e < MAX_ELEMENTS; e++) begin
      if (candidates[e] && ELEM_W'(e) > index) return ELEM_W'(e);
    end
    return index + ELEM_W'(1);
  endfunction

  always_comb begin
    for (int unsigned e = 0; e < MAX_ELEMENTS; e++) begin
      prog_march[e] = prog_i[e][31:30] == ELEM_MARCH;
    end
  end

  assign march = alg_i == ALG_USER ? prog_march : '1;
  assign next_march = next_alg_i == ALG_USER ? prog_march : '1;

  // A signature pair is one pass in every session
  always_comb begin
    if (!active_q || next_alg_i == ALG_SIGNATURE) next_pass = PASS_NORMAL;
    else if (pass_q == PASS_PREDICT) next_pass = PASS_TEST;
    else next_pass = PASS_PREDICT;
  end

  // The prediction pass skips pauses. The skip target lags the element by a
  // cycle, which is in time because a prediction element lasts at least
  // MIN_DEPTH cycles.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      pass_q      <= PASS_NORMAL;
      pass_open_q <= 1'b0;
      skip_q      <= '0;
    end else if (collar_start_i) begin
      pass_q      <= PASS_NORMAL;
      pass_open_q <= 1'b0;
    end else begin
      skip_q <= march_after(march, element_i);
      if (enter_pair_i && !park_o) begin
        pass_q      <= next_pass;
        pass_open_q <= 1'b1;
      end else if (issue_i) begin
        pass_open_q <= 1'b0;
      end
    end
  end

  // Element 0 is dropped from both passes
  logic [ELEM_W-1:0] first_index;

  always_comb begin
    case (next_pass)
      PASS_PREDICT: first_index = march_after(next_march, '0);
      PASS_TEST:    first_index = ELEM_W'(1);
      default:      first_index = '0;
    endcase
  end

  assign following_index_o = pass_q == PASS_PREDICT ? skip_q : element_i + ELEM_W'(1);
  assign same_pair_o = active_q && pass_q == PASS_PREDICT;

  // ==========================================================================
  // Element lookup
  // ==========================================================================

  sno_march_word_t               following_builtin;
  sno_march_word_t               following_stored;
  logic            [ ELEM_W-1:0] unused_following_last;
  sno_march_word_t               first_builtin;
  sno_march_word_t               first_stored;
  sno_wmask_e      [MAX_OPS-1:0] first_masks;
  logic            [ ELEM_W-1:0] first_builtin_last;
  logic            [ ELEM_W-1:0] first_last;

  sno_seq_builtin u_following (
      .alg_i        (alg_i),
      .transparent_i(active_q),
      .element_i    (following_index_o),
      .word_o       (following_builtin),
      .wmask_o      (following_masks_o),
      .last_o       (unused_following_last)
  );

  sno_seq_builtin u_first (
      .alg_i        (next_alg_i),
      .transparent_i(active_q),
      .element_i    (first_index),
      .word_o       (first_builtin),
      .wmask_o      (first_masks),
      .last_o       (first_builtin_last)
  );

  assign following_stored = alg_i == ALG_USER ? sno_march_word_t'(prog_i[following_index_o]) :
      following_builtin;
  assign first_stored = next_alg_i == ALG_USER ? sno_march_word_t'(prog_i[first_index]) :
      first_builtin;
  assign first_last = next_alg_i == ALG_USER ? prog_last_i : first_builtin_last;

  // ==========================================================================
  // Prediction reads
  // ==========================================================================

  function automatic op_map_t identity_map();
    op_map_t map;
    for (int unsigned i = 0; i < MAX_OPS; i++) map[i] = OPIDX_W'(i);
    return map;
  endfunction

  // Operation index of each read, in list order
  function automatic op_map_t read_map(logic [OPIDX_W-1:0] ops_m1, sno_op_e [MAX_OPS-1:0] ops);
    op_map_t             map;
    logic    [OPIDX_W:0] slot;
    map  = identity_map();
    slot = '0;
    for (int unsigned i = 0; i < MAX_OPS; i++) begin
      if (OPIDX_W'(i) <= ops_m1 && !ops[i][1]) begin
        map[slot[OPIDX_W-1:0]] = OPIDX_W'(i);
        slot                   = slot + 1'b1;
      end
    end
    return map;
  endfunction

  function automatic sno_march_word_t read_only(sno_march_word_t word);
    sno_march_word_t             result;
    logic            [OPIDX_W:0] count;
    result = word;
    count  = '0;
    for (int unsigned i = 0; i < MAX_OPS; i++) begin
      if (OPIDX_W'(i) <= word.ops_m1 && !word.ops[i][1]) count = count + 1'b1;
    end
    if (word.kind == ELEM_MARCH) begin
      result.ops    = '{default: OP_R0};
      result.ops_m1 = OPIDX_W'(count - 1'b1);
    end
    return result;
  endfunction

  logic                          first_reads;
  logic                          following_reads;
  sno_march_word_t               first_read_word;
  op_map_t                       first_read_map;
  logic                          first_ready_q;
  logic            [ ELEM_W-1:0] first_index_q;
  sno_march_word_t               first_word_q;
  sno_wmask_e      [MAX_OPS-1:0] first_masks_q;
  logic            [ ELEM_W-1:0] first_last_q;
  op_map_t                       first_map_q;
  sno_march_word_t               following_read_q;
  op_map_t                       following_map_q;
  op_map_t                       map_q;

  assign first_reads = next_pass == PASS_PREDICT;
  assign following_reads = pass_q == PASS_PREDICT;
  assign first_read_word = first_reads ? read_only(first_stored) : first_stored;
  assign first_read_map = first_reads ? read_map(
      first_stored.ops_m1, first_stored.ops
  ) : identity_map();

  // A transparent session takes the first element of a pass and the reads of
  // the following element from registers. Left combinational, synthesis
  // shared one reduction between the two and placed it after the late choice
  // of element. Passes and prediction elements last at least MIN_DEPTH
  // cycles, so the registers are in time, except for the first pass of a
  // collar, which starts one cycle later for it.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      first_ready_q    <= 1'b0;
      first_index_q    <= '0;
      first_word_q     <= '0;
      first_masks_q    <= '{default: WMASK_ALL};
      first_last_q     <= '0;
      first_map_q      <= identity_map();
      following_read_q <= '0;
      following_map_q  <= identity_map();
    end else begin
      first_ready_q    <= !collar_start_i;
      first_index_q    <= first_index;
      first_word_q     <= first_read_word;
      first_masks_q    <= first_masks;
      first_last_q     <= first_last;
      first_map_q      <= first_read_map;
      following_read_q <= read_only(following_stored);
      following_map_q  <= read_map(following_stored.ops_m1, following_stored.ops);
    end
  end

  assign first_ready_o = !active_q || first_ready_q;
  assign first_index_o = active_q ? first_index_q : first_index;
  assign first_word_o = active_q ? first_word_q : first_stored;
  assign first_masks_o = active_q ? first_masks_q : first_masks;
  assign first_last_o = active_q ? first_last_q : first_last;
  assign following_word_o = following_reads ? following_read_q : following_stored;

  // Operation index of prediction reads
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      map_q <= identity_map();
    end else if (enter_pair_i) begin
      map_q <= first_map_q;
    end else if (enter_element_i) begin
      map_q <= following_reads ? following_map_q : identity_map();
    end
  end

  assign op_index_o = map_q[op_i.op];

  // ==========================================================================
  // Spacing counter
  // ==========================================================================

  // Counted in cycles from the origin read, so a hold between the read and
  // its write counts towards the spacing.
  logic             sweep_read;
  logic             sweep_write;
  logic             origin_issue;
  logic             spacing_wait;
  logic [LAT_W-1:0] wait_q;

  assign origin_issue = (issue_i && pass_q == PASS_TEST && address_start_i) || sweep_read;
  assign spacing_wait = pass_q == PASS_TEST && op_i.we && wait_q != '0;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      wait_q <= '0;
    end else if (collar_start_i) begin
      wait_q <= '0;
    end else if (origin_issue) begin
      wait_q <= latency_q;
    end else if (wait_q != '0) begin
      wait_q <= wait_q - LAT_W'(1);
    end
  end

  // ==========================================================================
  // Cell value flips
  // ==========================================================================

  // Flips against p0
  logic p0;
  logic left_flip_q;
  logic leave_flip;

  function automatic logic value_left(logic [OPIDX_W-1:0] ops_m1, sno_op_e [MAX_OPS-1:0] ops,
                                      logic value_in);
    logic value;
    value = value_in;
    for (int unsigned i = 0; i < MAX_OPS; i++) begin
      if (OPIDX_W'(i) <= ops_m1 && ops[i][1]) value = ops[i][0];
    end
    return value;
  endfunction

  assign p0 = alg_i == ALG_USER && prog_p0_i;
  assign leave_flip = value_left(ops_m1_i, ops_i, left_flip_q ^ p0) ^ p0;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      left_flip_q <= 1'b0;
    end else if (enter_pair_i) begin
      left_flip_q <= 1'b0;
    end else if (issue_i && element_end_i && pass_q == PASS_TEST) begin
      left_flip_q <= leave_flip;
    end
  end

  // ==========================================================================
  // Abort and restore sweep
  // ==========================================================================

  typedef enum logic [1:0] {
    RESTORE_OFF,
    RESTORE_FINISH,
    RESTORE_SWEEP,
    RESTORE_CLOSE
  } restore_e;

  restore_e              restore_q;
  logic                  finishing;
  logic                  taking;
  logic                  wind;
  logic                  fresh;
  logic                  closing;
  logic                  stall_quiet;
  logic                  stall_taken;
  logic                  sweep_down_q;
  logic                  sweep_write_q;
  logic                  sweep_first_q;
  logic                  before_stop_q;
  logic                  stop_fresh_q;
  logic     [ADDR_W-1:0] stop_sweep_q;
  logic                  find_flip_q;
  logic                  leave_flip_q;
  logic                  sweep_flip;

  // Aborts kept from the sequencer
  assign finishing = restore_q == RESTORE_FINISH;
  assign taking = abort_i && test_open_q;
  assign wind = taking || finishing;
  assign abort_o = abort_i && !(test_open_q || restore_q != RESTORE_OFF);

  // Winding down ignores holds, so the last operation of the address goes
  // out as soon as no spacing idle holds it.
  assign fresh = !running_i || address_start_i;
  assign closing = fresh || (address_end_i && !spacing_wait);

  // The abort input only selects between two settled values, to keep it one
  // gate from the issue decode.
  assign stall_quiet = (hold_i && !finishing) || spacing_wait || (finishing && fresh);
  assign stall_taken = test_open_q ? spacing_wait || fresh : stall_quiet;
  assign stall_o = abort_i ? stall_taken : stall_quiet;
  assign park_o = abort_i ? (test_open_q || finishing) && closing : finishing && closing;

  assign sweeping_o = restore_q == RESTORE_SWEEP;
  assign sweep_read = sweeping_o && !sweep_write_q;
  assign sweep_write = sweeping_o && sweep_write_q && wait_q == '0;
  assign sweep_issue_o = sweep_read || sweep_write;
  assign sweep_step_o = sweep_write && !addr_last_i;
  assign sweep_down_o = taking ? running_i && dir_i == DIR_DOWN : sweep_down_q;

  // Flip left or found by the interrupted element
  assign sweep_flip = before_stop_q && !(sweep_i == stop_sweep_q && stop_fresh_q) ?
      leave_flip_q : find_flip_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      restore_q     <= RESTORE_OFF;
      test_open_q   <= 1'b0;
      sweep_down_q  <= 1'b0;
      sweep_write_q <= 1'b0;
      sweep_first_q <= 1'b0;
      before_stop_q <= 1'b0;
      stop_fresh_q  <= 1'b0;
      stop_sweep_q  <= '0;
      find_flip_q   <= 1'b0;
      leave_flip_q  <= 1'b0;
    end else if (collar_start_i) begin
      restore_q   <= RESTORE_OFF;
      test_open_q <= 1'b0;
    end else begin
      // Test pass open
      if (issue_i && pass_q == PASS_TEST && restore_q == RESTORE_OFF) test_open_q <= !pass_end_i;

      if (taking) begin
        restore_q    <= RESTORE_FINISH;
        test_open_q  <= 1'b0;
        sweep_down_q <= sweep_down_o;
        stop_fresh_q <= fresh;
        stop_sweep_q <= sweep_i;
        find_flip_q  <= left_flip_q;
        leave_flip_q <= running_i ? leave_flip : left_flip_q;
      end

      if (park_o) begin
        restore_q     <= RESTORE_SWEEP;
        sweep_write_q <= 1'b0;
        sweep_first_q <= 1'b1;
        before_stop_q <= 1'b1;
      end

      if (sweep_read) begin
        sweep_write_q <= 1'b1;
        sweep_first_q <= 1'b0;
      end

      if (sweep_write) begin
        sweep_write_q <= 1'b0;
        if (sweep_i == stop_sweep_q) before_stop_q <= 1'b0;
        if (addr_last_i) restore_q <= RESTORE_CLOSE;
      end

      if (restore_q == RESTORE_CLOSE) restore_q <= RESTORE_OFF;
    end
  end

  assign restore_o = restore_q != RESTORE_OFF || taking;

  // ==========================================================================
  // Issued operation
  // ==========================================================================

  logic marked;

  assign marked = active_q || op_i.signature;

  always_comb begin
    op_o             = op_i;
    op_o.desc.transp = active_q && !op_i.signature;
    op_o.last        = op_i.last && !wind && !sweeping_o;
    if (sweeping_o) begin
      op_o.we          = sweep_write_q;
      op_o.desc.invert = sweep_read && sweep_flip;
      op_o.desc.origin = 1'b1;
      op_o.op          = '0;
      op_o.pass        = PASS_RESTORE;
      op_o.pass_first  = sweep_first_q;
      op_o.pass_last   = sweep_write && addr_last_i;
    end else begin
      op_o.desc.invert = op_i.desc.invert ^ (pass_q == PASS_TEST && p0);
      op_o.desc.origin = pass_q == PASS_TEST && (op_i.we || address_start_i);
      op_o.op          = op_index_o;
      op_o.pass        = pass_q;
      op_o.pass_first  = marked && pass_open_q;
      op_o.pass_last   = marked && pass_end_i && !wind;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [2:0] since_origin_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) since_origin_q <= '1;
    else if (origin_issue) since_origin_q <= 3'd1;
    else if (since_origin_q != '1) since_origin_q <= since_origin_q + 3'd1;
  end

  a_spacing_rule :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      issue_i && pass_q == PASS_TEST && op_i.we |-> wait_q == '0);
  a_write_after_origin :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      (issue_i && pass_q == PASS_TEST && op_i.we) || sweep_write |->
      since_origin_q >= 3'(latency_q) + 3'd1);
  a_origin_read_first :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      issue_i && pass_q == PASS_TEST && address_start_i |-> !op_i.we);
  a_no_pass_outside_session :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      !active_q |-> pass_q == PASS_NORMAL && restore_q == RESTORE_OFF && !test_open_q);
  a_open_without_restore :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      test_open_q |-> restore_q == RESTORE_OFF);
  a_park_after_last :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) park_o && !fresh |-> issue_i);
  a_sweep_alone :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) sweeping_o |-> !issue_i && !running_i);
  a_restore_ends_with_write :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) restore_q == RESTORE_CLOSE |-> $past(
      sweep_write && addr_last_i
  ));
  a_signature_normal_pass :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      issue_i && op_i.signature |-> pass_q == PASS_NORMAL && !sweeping_o && !spacing_wait);
  a_test_pass_ends_on_read :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      issue_i && pass_q == PASS_TEST && pass_end_i |-> !op_i.we);

  for (genvar p = 0; p < MAX_PAIRS; p++) begin : g_flat
    a_flat_is_flip_zero :
    assert property (@(posedge clk_i) disable iff (!rst_n_i)
        collar_start_i |-> flat_o[p] == (flip_mask(
        sno_bg_e'(pairs_i[p].bg), pairs_i[p].intra_k, collar_width_i
    ) == '0));
  end
`endif

endmodule
