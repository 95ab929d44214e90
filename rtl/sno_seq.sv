// ============================================================================
// sno_seq.sv : microcoded March sequencer
// ============================================================================

module sno_seq #(
    parameter sno_pkg::sno_cfg_t CFG  = sno_pkg::SNO_CFG_DEFAULT,
    parameter int unsigned       IDX  = 0,
    parameter type               op_t = sno_pkg::sno_seq_op_t
) (
    input  logic                                             clk_i,
    input  logic                                             rst_n_i,
    // Program words
    input  logic                                             prog_we_i,
    input  logic                     [                  3:0] prog_index_i,
    input  logic                     [                 31:0] prog_wdata_i,
    output logic                                             prog_word_ok_o,
    output logic                     [                 31:0] prog_rdata_o,
    // Pair entries
    input  logic                                             pair_we_i,
    input  logic                     [                  3:0] pair_index_i,
    input  logic                     [                 31:0] pair_wdata_i,
    output logic                                             pair_word_ok_o,
    output logic                     [                 31:0] pair_rdata_o,
    // Length, count and commit
    input  logic                     [                  4:0] prog_len_i,
    input  logic                                             prog_len_we_i,
    input  logic                     [                  4:0] pair_count_i,
    input  logic                                             commit_i,
    output logic                                             commit_busy_o,
    output sno_pkg::sno_prog_state_e                         prog_state_o,
    output sno_pkg::sno_reject_e                             reject_o,
    output logic                                             needs_program_o,
    output logic                                             transp_ok_o,
    output sno_pkg::sno_trule_e                              transp_rule_o,
    output sno_pkg::sno_refusal_e                            transp_refusal_o,
    output logic                                             sig_named_o,
    // Run control
    input  logic                                             collar_start_i,
    input  logic                     [sno_pkg::COLLAR_W-1:0] collar_i,
    input  logic                                             scramble_en_i,
    input  logic                                             hold_i,
    input  logic                                             abort_i,
    input  logic                                             transparent_i,
    input  logic                                             sig_valid_i,
    output logic                                             restore_o,
    // Diagnosis
    input  logic                     [                  1:0] read_copies_m1_i,
    input  logic                                             restart_i,
    input  logic                     [  sno_pkg::ELEM_W-1:0] restart_element_i,
    input  logic                     [  sno_pkg::ADDR_W-1:0] restart_sweep_i,
    // Issued operation, stage S1
    output op_t                                              op_o,
    output logic                     [  sno_pkg::ADDR_W-1:0] op_sweep_o,
    output logic                                             op_check_o,
    output logic                                             op_bira_o,
    output logic                                             op_first_o,
    output logic                                             op_last_o,
    output logic                                             done_o,
    output logic                                             busy_o,
    output logic                                             pair_na_o,
    output logic                                             interact_na_o,
    // Resume point, the first operation not issued
    output logic                     [  sno_pkg::PAIR_W-1:0] resume_pair_o,
    output logic                     [  sno_pkg::ELEM_W-1:0] resume_element_o,
    output logic                     [sno_pkg::REPEAT_W-1:0] resume_repeat_o,
    output logic                     [ sno_pkg::OPIDX_W-1:0] resume_op_o,
    output logic                     [  sno_pkg::ADDR_W-1:0] resume_sweep_o
);

  import sno_pkg::*;

  // ==========================================================================
  // Program store and pair list
  // ==========================================================================

  logic           [MAX_ELEMENTS-1:0][31:0] prog;
  sno_pair_word_t [   MAX_PAIRS-1:0]       pairs;
  logic           [MAX_ELEMENTS-1:0]       prog_left;
  logic           [      ELEM_W-1:0]       prog_last;

  sno_seq_prog u_prog (
      .clk_i           (clk_i),
      .rst_n_i         (rst_n_i),
      .prog_we_i       (prog_we_i),
      .prog_index_i    (prog_index_i),
      .prog_wdata_i    (prog_wdata_i),
      .prog_word_ok_o  (prog_word_ok_o),
      .prog_rdata_o    (prog_rdata_o),
      .pair_we_i       (pair_we_i),
      .pair_index_i    (pair_index_i),
      .pair_wdata_i    (pair_wdata_i),
      .pair_word_ok_o  (pair_word_ok_o),
      .pair_rdata_o    (pair_rdata_o),
      .prog_len_i      (prog_len_i),
      .prog_len_we_i   (prog_len_we_i),
      .pair_count_i    (pair_count_i),
      .commit_i        (commit_i),
      .commit_busy_o   (commit_busy_o),
      .prog_state_o    (prog_state_o),
      .reject_o        (reject_o),
      .needs_program_o (needs_program_o),
      .transp_ok_o     (transp_ok_o),
      .transp_rule_o   (transp_rule_o),
      .transp_refusal_o(transp_refusal_o),
      .sig_named_o     (sig_named_o),
      .prog_o          (prog),
      .pairs_o         (pairs),
      .prog_left_o     (prog_left),
      .prog_last_o     (prog_last)
  );

  // ==========================================================================
  // Sequencer state
  // ==========================================================================

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_LOAD,
    SEQ_RUN,
    SEQ_PAUSE,
    SEQ_DONE
  } state_e;

  typedef struct packed {
    sno_dir_e                 dir;
    logic                     port_interact;
    logic [REPEAT_W-1:0]      repeat_m1;
    logic [OPIDX_W-1:0]       ops_m1;
    sno_op_e [MAX_OPS-1:0]    ops;
    sno_wmask_e [MAX_OPS-1:0] wmask;
  } element_t;

  typedef struct packed {
    sno_alg_e   alg;
    sno_bg_e    bg;
    logic [3:0] intra_k;
    logic       col_fast;
    logic       main_b;
  } entry_t;

  state_e                         state_q;
  logic           [   PAIR_W-1:0] pair_q;
  logic           [   ELEM_W-1:0] element_q;
  logic           [ REPEAT_W-1:0] repeat_q;
  logic           [  OPIDX_W-1:0] op_index_q;
  element_t                       word_q;
  entry_t                         entry_q;
  logic           [   ELEM_W-1:0] last_element_q;
  logic           [  PAUSE_W-1:0] pause_q;
  logic           [MAX_PAIRS-1:0] applicable_q;
  logic           [   PAIR_W-1:0] next_pair_q;
  logic                           next_valid_q;
  entry_t                         next_entry_q;
  sno_port_type_e                 port_type_q;
  logic                           rom_q;
  logic                           cam_q;
  logic                           cam_run_q;
  logic                           scramble_q;
  logic                           pair_na_q;
  logic                           interact_na_q;
  logic                           done_q;
  op_t                            op_q;
  logic           [   ADDR_W-1:0] op_sweep_q;
  logic                           op_check_q;
  logic                           op_bira_q;
  logic                           op_first_q;
  logic                           op_last_q;
  logic           [          1:0] copy_q;
  logic                           abort_wait_q;
  logic                           quiet_q;
  logic                           mark_wait_q;
  logic                           mark_end_q;
  logic           [   ELEM_W-1:0] mark_element_q;
  logic           [   ADDR_W-1:0] mark_sweep_q;
  logic           [ REPEAT_W-1:0] mark_repeat_q;
  logic           [  OPIDX_W-1:0] mark_op_q;

  // ==========================================================================
  // Applicable pairs
  // ==========================================================================

  sno_port_type_e                 collar_port_type;
  logic           [  WIDTH_W-1:0] collar_width;
  logic           [    LAT_W-1:0] collar_latency;
  logic           [MAX_PAIRS-1:0] flat;
  logic           [MAX_PAIRS-1:0] start_applicable;
  logic                           start_pair_na;
  logic                           start_rom;
  logic                           start_cam;
  logic                           sig_usable;

  // Collar kinds by local index, laid out as the address generator's table
  localparam int unsigned COLLARS = MAX_COLLARS_PER_CTRL;

  function automatic int unsigned global_of(int unsigned local_index);
    int unsigned global_index;
    global_index = IDX * int'(CFG.collars_per_ctrl);
    if (local_index < int'(CFG.collars_per_ctrl)) global_index += local_index;
    if (global_index >= MAX_COLLARS) global_index = 0;
    return global_index;
  endfunction

  function automatic logic [COLLARS-1:0] local_mask(logic [MAX_COLLARS-1:0] mask);
    logic [COLLARS-1:0] result;
    for (int unsigned k = 0; k < COLLARS; k++) result[k] = mask[global_of(k)];
    return result;
  endfunction

  typedef struct packed {
    logic [CAM_ADDR_W-1:0] entries_m1;
    logic [WIDTH_W-1:0]    width_m1;
  } cam_size_t;

  function automatic cam_size_t [COLLARS-1:0] cam_size_table();
    cam_size_t [COLLARS-1:0] table_value;
    logic      [COLLARS-1:0] cams;
    cams = local_mask(cam_collars(CFG));
    for (int unsigned k = 0; k < COLLARS; k++) begin
      table_value[k] = '0;
      if (cams[k]) begin
        table_value[k].entries_m1 = CAM_ADDR_W'(int'(CFG.collar[global_of(k)].depth) - 1);
        table_value[k].width_m1   = WIDTH_W'(int'(CFG.collar[global_of(k)].width) - 1);
      end
    end
    return table_value;
  endfunction

  localparam logic [COLLARS-1:0] ROM_LOCAL = local_mask(rom_collars(CFG));
  localparam logic [COLLARS-1:0] CAM_LOCAL = local_mask(cam_collars(CFG));
  localparam cam_size_t [COLLARS-1:0] CAM_SIZE = cam_size_table();

  // A ROM runs its own signature pass and a CAM runs CAM-ML, so neither looks
  // at the pair list. A CAM in a transparent session is not applicable. A
  // signature pair elsewhere needs a transparent session and a valid
  // expected signature.
  assign start_rom  = ROM_LOCAL[collar_i];
  assign start_cam  = CAM_LOCAL[collar_i];
  assign sig_usable = transparent_i && sig_valid_i;

  always_comb begin
    start_pair_na = start_cam && transparent_i;
    for (int unsigned p = 0; p < MAX_PAIRS; p++) begin
      start_applicable[p] = (PAIR_W + 1)'(p) < pair_count_i && !start_rom && !start_cam;
      if (start_applicable[p] && ((pairs[p].main_b && collar_port_type == PORT_SP) ||
                                  (pairs[p].alg == ALG_SIGNATURE ? !sig_usable :
                                   transparent_i && flat[p]))) begin
        start_applicable[p] = 1'b0;
        start_pair_na       = 1'b1;
      end
    end
  end

  // Lowest applicable pair after a given one, or the first one at start
  function automatic logic [PAIR_W:0] lowest_pair(logic [MAX_PAIRS-1:0] candidates);
    for (int unsigned p = 0; p < MAX_PAIRS; p++) begin
      if (candidates[p]) return {1'b1, PAIR_W'(p)};
    end
    return '0;
  endfunction

  logic [MAX_PAIRS-1:0] later_applicable;
  logic [   PAIR_W:0] start_pick;
  logic [   PAIR_W:0] later_pick;

  always_comb begin
    for (int unsigned p = 0; p < MAX_PAIRS; p++) begin
      later_applicable[p] = applicable_q[p] && PAIR_W'(p) > pair_q;
    end
  end

  assign start_pick = lowest_pair(start_applicable);
  assign later_pick = lowest_pair(later_applicable);

  function automatic entry_t entry_of(logic [2:0] alg, logic [2:0] bg, logic [3:0] intra_k,
                                      logic col_fast, logic main_b);
    entry_t entry;
    entry.alg      = sno_alg_e'(alg);
    entry.bg       = sno_bg_e'(bg);
    entry.intra_k  = intra_k;
    entry.col_fast = col_fast || alg == ALG_SIGNATURE;
    entry.main_b   = main_b;
    return entry;
  endfunction

  // Column-fast with scrambling off visits the logical addresses in order.
  localparam entry_t ROM_ENTRY = '{
      alg: ALG_SIGNATURE,
      bg: BG_SOLID,
      intra_k: '0,
      col_fast: 1'b1,
      main_b: 1'b0
  };

  // Reserved bits of a stored pair are zero, because illegal writes are refused.
  sno_pair_word_t start_word;
  sno_pair_word_t later_word;
  entry_t         start_entry;
  entry_t         later_entry;
  logic           unused_reserved;

  assign start_word = pairs[start_pick[PAIR_W-1:0]];
  assign later_word = pairs[later_pick[PAIR_W-1:0]];
  assign start_entry = entry_of(
      start_word.alg, start_word.bg, start_word.intra_k, start_word.col_fast, start_word.main_b
  );
  assign later_entry = entry_of(
      later_word.alg, later_word.bg, later_word.intra_k, later_word.col_fast, later_word.main_b
  );
  assign unused_reserved = ^{
          start_word.reserved_high,
          start_word.reserved_bg,
          start_word.reserved_alg,
          later_word.reserved_high,
          later_word.reserved_bg,
          later_word.reserved_alg
      };

  // ==========================================================================
  // Element lookahead
  // ==========================================================================

  // Looked up by the pass control
  logic                          active;
  logic                          first_ready;
  logic            [ ELEM_W-1:0] following_index;
  sno_march_word_t               following_word;
  sno_wmask_e      [MAX_OPS-1:0] following_masks;
  logic            [ ELEM_W-1:0] first_index;
  sno_march_word_t               first_word;
  sno_wmask_e      [MAX_OPS-1:0] first_masks;
  logic            [ ELEM_W-1:0] first_last;

  // ==========================================================================
  // Address generator
  // ==========================================================================

  logic                          addr_start;
  logic                          addr_start_down;
  logic                          addr_step;
  logic                          addr_last;
  logic                          running_down;
  logic            [ ADDR_W-1:0] addr;
  logic            [  ROW_W-1:0] row;
  logic            [  COL_W-1:0] col;
  logic            [ ADDR_W-1:0] sweep;
  logic                          prev_valid;
  logic            [ ADDR_W-1:0] prev_addr;
  logic                          prev_row_parity;
  logic                          prev_col_parity;
  logic                          sweeping;
  logic                          sweep_down;
  logic                          sweep_step;

  assign running_down = sweeping ? sweep_down : word_q.dir == DIR_DOWN;

  sno_addr #(
      .CFG(CFG),
      .IDX(IDX)
  ) u_addr (
      .clk_i             (clk_i),
      .rst_n_i           (rst_n_i),
      .load_i            (collar_start_i),
      .collar_i          (collar_i),
      .scramble_en_i     (scramble_en_i),
      .collar_port_type_o(collar_port_type),
      .collar_width_o    (collar_width),
      .collar_latency_o  (collar_latency),
      .start_i           (addr_start),
      .start_down_i      (addr_start_down),
      .step_i            (addr_step),
      .down_i            (running_down),
      .col_fast_i        (entry_q.col_fast),
      .last_o            (addr_last),
      .addr_o            (addr),
      .row_o             (row),
      .col_o             (col),
      .sweep_o           (sweep),
      .prev_valid_o      (prev_valid),
      .prev_addr_o       (prev_addr),
      .prev_row_parity_o (prev_row_parity),
      .prev_col_parity_o (prev_col_parity)
  );

  // ==========================================================================
  // Operation position
  // ==========================================================================

  sno_op_e current_op;
  logic    signature;
  logic    restart;
  logic    abort;
  logic    stall;
  logic    park;
  logic    group_start;
  logic    again;
  logic    abort_now;
  logic    at_restart;
  logic    at_mark;
  logic    issue;
  logic    advance;
  logic    last_op;
  logic    last_repeat;
  logic    element_end;
  logic    pair_end;
  logic    final_op;
  logic    pause_end;

  // Repeat reads of one group go out back to back. Hold and abort wait for
  // the group to finish, so a group is never split across a stop.
  // A signature pass reads each word once and is never replayed.
  assign current_op  = word_q.ops[op_index_q];
  assign signature   = entry_q.alg == ALG_SIGNATURE;
  assign restart     = restart_i && !signature && !rom_q && !cam_q;
  assign group_start = copy_q == '0;
  assign again       = !current_op[1] && copy_q != read_copies_m1_i && !signature;
  assign abort_now   = (abort || abort_wait_q) && group_start;
  assign issue       = state_q == SEQ_RUN && !(stall && group_start) && !abort_now && !restart;
  assign advance     = issue && !again;
  assign last_op     = op_index_q == word_q.ops_m1;
  assign last_repeat = repeat_q == word_q.repeat_m1;
  assign element_end = last_op && last_repeat && addr_last;
  assign pair_end    = element_end && element_q == last_element_q;
  assign final_op    = pair_end && !next_valid_q;
  assign pause_end   = state_q == SEQ_PAUSE && !hold_i && pause_q == '0;

  // Element to enter: the first of the next pair, or the following one
  logic            enter_pair;
  logic            enter_element;
  sno_march_word_t enter_word;

  assign enter_pair = (state_q == SEQ_LOAD && next_valid_q && first_ready) ||
      (advance && pair_end && next_valid_q);
  assign enter_element = (advance && element_end && !pair_end) || pause_end;
  assign enter_word = enter_pair ? first_word : following_word;

  element_t enter_element_fields;

  assign enter_element_fields = '{
          dir: sno_dir_e'(enter_word.dir),
          port_interact: enter_word.port_interact,
          repeat_m1: enter_word.repeat_m1,
          ops_m1: enter_word.ops_m1,
          ops: enter_word.ops,
          wmask: enter_pair ? first_masks : following_masks
      };

  // Restore sweep from the park
  assign addr_start = park || ((enter_pair || enter_element) && enter_word.kind == ELEM_MARCH);
  assign addr_start_down = park ? sweep_down : enter_word.dir == DIR_DOWN;
  assign addr_step = sweeping ? sweep_step : advance && last_op && last_repeat && !addr_last;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q        <= SEQ_IDLE;
      pair_q         <= '0;
      element_q      <= '0;
      repeat_q       <= '0;
      op_index_q     <= '0;
      word_q         <= '0;
      entry_q        <= '0;
      last_element_q <= '0;
      pause_q        <= '0;
    end else if (abort_now || park) begin
      state_q <= SEQ_IDLE;
    end else if (collar_start_i || restart) begin
      state_q <= SEQ_LOAD;
    end else begin
      if (state_q == SEQ_LOAD && !next_valid_q) state_q <= SEQ_DONE;

      if (advance && !element_end) begin
        op_index_q <= last_op ? '0 : op_index_q + OPIDX_W'(1);
        if (last_op) repeat_q <= last_repeat ? '0 : repeat_q + REPEAT_W'(1);
      end

      if (state_q == SEQ_PAUSE && !hold_i && pause_q != '0) pause_q <= pause_q - PAUSE_W'(1);

      if (advance && final_op) state_q <= SEQ_DONE;

      if (enter_pair) begin
        pair_q         <= next_pair_q;
        entry_q        <= next_entry_q;
        last_element_q <= first_last;
      end

      if (enter_pair || enter_element) begin
        element_q  <= enter_pair ? first_index : following_index;
        repeat_q   <= '0;
        op_index_q <= '0;
        if (enter_word.kind == ELEM_MARCH) begin
          state_q <= SEQ_RUN;
          word_q  <= enter_element_fields;
        end else begin
          state_q <= SEQ_PAUSE;
          pause_q <= PAUSE_W'(enter_word);
        end
      end
    end
  end

  // ==========================================================================
  // Transparent passes
  // ==========================================================================

  logic               same_pair;
  logic               sweep_issue;
  logic               transp_restore;
  logic [OPIDX_W-1:0] op_index;
  op_t                issue_op;
  op_t                transp_op;

  sno_seq_transp #(
      .op_t(op_t)
  ) u_transp (
      .clk_i            (clk_i),
      .rst_n_i          (rst_n_i),
      .transparent_i    (transparent_i),
      .collar_start_i   (collar_start_i),
      .collar_width_i   (collar_width),
      .collar_latency_i (collar_latency),
      .pairs_i          (pairs),
      .prog_i           (prog),
      .prog_p0_i        (prog_left[0]),
      .active_o         (active),
      .flat_o           (flat),
      .alg_i            (entry_q.alg),
      .next_alg_i       (next_entry_q.alg),
      .element_i        (element_q),
      .enter_pair_i     (enter_pair),
      .enter_element_i  (enter_element),
      .same_pair_o      (same_pair),
      .first_ready_o    (first_ready),
      .first_index_o    (first_index),
      .following_index_o(following_index),
      .prog_last_i      (prog_last),
      .first_word_o     (first_word),
      .first_masks_o    (first_masks),
      .first_last_o     (first_last),
      .following_word_o (following_word),
      .following_masks_o(following_masks),
      .running_i        (state_q == SEQ_RUN),
      .dir_i            (word_q.dir),
      .ops_m1_i         (word_q.ops_m1),
      .ops_i            (word_q.ops),
      .address_start_i  (op_index_q == '0 && repeat_q == '0),
      .address_end_i    (last_op && last_repeat),
      .element_end_i    (element_end),
      .pass_end_i       (pair_end),
      .issue_i          (issue),
      .hold_i           (hold_i),
      .abort_i          (abort_i),
      .abort_o          (abort),
      .stall_o          (stall),
      .park_o           (park),
      .op_i             (issue_op),
      .op_o             (transp_op),
      .op_index_o       (op_index),
      .sweep_i          (sweep),
      .addr_last_i      (addr_last),
      .sweeping_o       (sweeping),
      .sweep_down_o     (sweep_down),
      .sweep_step_o     (sweep_step),
      .sweep_issue_o    (sweep_issue),
      .restore_o        (transp_restore)
  );

  // ==========================================================================
  // Pair lookahead and flags
  // ==========================================================================

  // The next pair is looked up one cycle after the pair changes, which is in
  // time because every pair starts with a March element of at least MIN_DEPTH
  // operations.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      applicable_q  <= '0;
      next_pair_q   <= '0;
      next_valid_q  <= 1'b0;
      next_entry_q  <= '0;
      port_type_q   <= PORT_SP;
      rom_q         <= 1'b0;
      cam_q         <= 1'b0;
      cam_run_q     <= 1'b0;
      scramble_q    <= 1'b0;
      pair_na_q     <= 1'b0;
      interact_na_q <= 1'b0;
    end else if (restart && !abort_now) begin
      next_pair_q  <= pair_q;
      next_valid_q <= 1'b1;
      next_entry_q <= entry_q;
    end else if (collar_start_i && !abort) begin
      applicable_q  <= start_applicable;
      next_pair_q   <= start_rom ? '0 : start_pick[PAIR_W-1:0];
      next_valid_q  <= start_rom || start_pick[PAIR_W];
      next_entry_q  <= start_rom ? ROM_ENTRY : start_entry;
      port_type_q   <= collar_port_type;
      rom_q         <= start_rom;
      cam_q         <= start_cam;
      cam_run_q     <= start_cam && !transparent_i;
      scramble_q    <= scramble_en_i;
      pair_na_q     <= start_pair_na;
      interact_na_q <= 1'b0;
    end else begin
      if (state_q == SEQ_RUN || state_q == SEQ_PAUSE) begin
        next_pair_q  <= same_pair ? pair_q : later_pick[PAIR_W-1:0];
        next_valid_q <= same_pair || later_pick[PAIR_W];
        next_entry_q <= same_pair ? entry_q : later_entry;
      end
      if (issue && word_q.port_interact && port_type_q == PORT_SP) interact_na_q <= 1'b1;
    end
  end

  // ==========================================================================
  // CAM match-line test
  // ==========================================================================

  logic               cam_issue;
  op_t                cam_op;
  logic               cam_check;
  logic               cam_busy;
  logic               cam_done;
  logic               cam_sweeping;
  logic               cam_restore;
  logic [ PAIR_W-1:0] cam_resume_pair;
  logic [ ELEM_W-1:0] cam_resume_element;
  logic [OPIDX_W-1:0] cam_resume_op;
  logic [ ADDR_W-1:0] cam_resume_sweep;

  // A controller without CAM collars keeps no CAM-ML state, so its proofs
  // and netlist are those of a RAM and ROM sequencer.
  if (CAM_LOCAL != '0) begin : g_cam
    sno_seq_cam #(
        .op_t(op_t)
    ) u_cam (
        .clk_i           (clk_i),
        .rst_n_i         (rst_n_i),
        .start_i         (collar_start_i),
        .run_i           (start_cam && !transparent_i),
        .entries_m1_i    (CAM_SIZE[collar_i].entries_m1),
        .width_m1_i      (CAM_SIZE[collar_i].width_m1),
        .hold_i          (hold_i),
        .abort_i         (abort_i),
        .issue_o         (cam_issue),
        .op_o            (cam_op),
        .check_o         (cam_check),
        .busy_o          (cam_busy),
        .done_o          (cam_done),
        .sweeping_o      (cam_sweeping),
        .restore_o       (cam_restore),
        .resume_pair_o   (cam_resume_pair),
        .resume_element_o(cam_resume_element),
        .resume_op_o     (cam_resume_op),
        .resume_sweep_o  (cam_resume_sweep)
    );
  end else begin : g_no_cam
    assign cam_issue          = 1'b0;
    assign cam_op             = '0;
    assign cam_check          = 1'b0;
    assign cam_busy           = 1'b0;
    assign cam_done           = 1'b0;
    assign cam_sweeping       = 1'b0;
    assign cam_restore        = 1'b0;
    assign cam_resume_pair    = '0;
    assign cam_resume_element = '0;
    assign cam_resume_op      = '0;
    assign cam_resume_sweep   = '0;
  end

  // ==========================================================================
  // Issued operation
  // ==========================================================================

  always_comb begin
    issue_op = '0;
    issue_op.valid = 1'b1;
    issue_op.we = current_op[1];
    issue_op.addr = addr;
    issue_op.row = row;
    issue_op.col = col;
    issue_op.desc.bg = entry_q.bg;
    issue_op.desc.intra_k = entry_q.intra_k;
    issue_op.desc.row_parity = row[0];
    issue_op.desc.col_parity = col[0];
    issue_op.desc.invert = current_op[0];
    issue_op.desc.wmask = word_q.wmask[op_index_q];
    issue_op.desc.mirror_en = scramble_q;
    issue_op.pair_en             = word_q.port_interact && !current_op[1] && prev_valid &&
        port_type_q != PORT_SP;
    issue_op.pair_addr = prev_addr;
    issue_op.pair_desc = issue_op.desc;
    issue_op.pair_desc.row_parity = prev_row_parity;
    issue_op.pair_desc.col_parity = prev_col_parity;
    issue_op.pair_desc.invert = prog_left[element_q];
    issue_op.pair_desc.wmask = WMASK_ALL;
    // Only a dual-port collar has a second read port
    issue_op.main_b = entry_q.main_b && (port_type_q == PORT_DP);
    issue_op.element = element_q;
    issue_op.op = op_index_q;
    issue_op.pair = pair_q;
    issue_op.bg = entry_q.bg;
    issue_op.last = final_op && !again;
    // Signature reads expect zero, so the comparator takes the data as read.
    // With scrambling off and the column-fast order, the address is the sweep
    // index.
    if (signature) begin
      issue_op.addr      = sweep;
      issue_op.desc      = '0;
      issue_op.pair_addr = '0;
      issue_op.pair_desc = '0;
      issue_op.signature = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      op_q       <= '0;
      op_sweep_q <= '0;
      op_check_q <= 1'b0;
      op_bira_q  <= 1'b0;
      op_first_q <= 1'b0;
      op_last_q  <= 1'b0;
      done_q     <= 1'b0;
    end else begin
      if (cam_run_q) begin
        op_q       <= cam_issue && !collar_start_i ? cam_op : '0;
        op_sweep_q <= cam_issue ? cam_op.addr : '0;
        op_check_q <= cam_check;
        op_bira_q  <= 1'b0;
        op_first_q <= 1'b1;
        op_last_q  <= 1'b1;
        done_q     <= cam_done && !abort_i && !collar_start_i;
      end else begin
        op_q <= (issue || sweep_issue) && !collar_start_i ? transp_op : '0;
        op_sweep_q <= issue || sweep_issue ? sweep : '0;
        op_check_q <= (!quiet_q || at_restart) && !active && !signature;
        op_bira_q <= (!quiet_q || at_restart) && (!mark_wait_q || at_mark) && !active && !signature;
        op_first_q <= group_start;
        op_last_q <= !again;
        done_q <= state_q == SEQ_DONE && !abort_now && !collar_start_i && !restart;
      end
    end
  end

  // ==========================================================================
  // Repeat reads, abort and restart
  // ==========================================================================

  // A restart replays the pair from its first element. Reads stay quiet until
  // the first operation at the restart element and sweep index, and a pair
  // that never reaches that point ends the quiet replay at its end.
  assign at_restart = element_q == restart_element_i && sweep == restart_sweep_i &&
      repeat_q == '0 && op_index_q == '0 && group_start;

  // BIRA has already seen every fail before the mark, the resume point of the
  // stop ahead of the restart. A later element is past the mark, which covers
  // a mark inside a pause. A stop after the last operation marks the pair end.
  assign at_mark = group_start && !mark_end_q && (element_q > mark_element_q ||
      (element_q == mark_element_q && sweep == mark_sweep_q && repeat_q == mark_repeat_q &&
       op_index_q == mark_op_q));

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      copy_q       <= '0;
      abort_wait_q <= 1'b0;
      quiet_q      <= 1'b0;
      mark_wait_q  <= 1'b0;
    end else if (abort_now || collar_start_i) begin
      copy_q       <= '0;
      abort_wait_q <= 1'b0;
      quiet_q      <= 1'b0;
      mark_wait_q  <= 1'b0;
    end else begin
      if (abort) abort_wait_q <= 1'b1;
      if (issue) copy_q <= again ? copy_q + 2'd1 : '0;
      if (restart) quiet_q <= 1'b1;
      else if (issue && (at_restart || (pair_end && !again))) quiet_q <= 1'b0;
      if (restart) mark_wait_q <= 1'b1;
      else if (issue && (at_mark || (pair_end && !again))) mark_wait_q <= 1'b0;
    end
  end

  // A restart during a replay that has not reached its mark keeps that mark,
  // because BIRA has seen nothing past it.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      mark_end_q     <= 1'b0;
      mark_element_q <= '0;
      mark_sweep_q   <= '0;
      mark_repeat_q  <= '0;
      mark_op_q      <= '0;
    end else if (restart && !mark_wait_q) begin
      mark_end_q     <= state_q == SEQ_DONE;
      mark_element_q <= element_q;
      mark_sweep_q   <= sweep;
      mark_repeat_q  <= repeat_q;
      mark_op_q      <= op_index_q;
    end
  end

  assign op_o             = op_q;
  assign op_sweep_o       = op_sweep_q;
  assign op_check_o       = op_check_q;
  assign op_bira_o        = op_bira_q;
  assign op_first_o       = op_first_q;
  assign op_last_o        = op_last_q;
  assign done_o           = done_q;
  assign busy_o           = (cam_run_q ? cam_busy : state_q != SEQ_IDLE && !done_q) || restore_o;
  assign restore_o        = transp_restore || cam_restore;
  assign pair_na_o        = pair_na_q;
  assign interact_na_o    = interact_na_q;
  assign resume_pair_o    = cam_run_q ? cam_resume_pair : pair_q;
  assign resume_element_o = cam_run_q ? cam_resume_element : element_q;
  assign resume_repeat_o  = cam_run_q ? '0 : repeat_q;
  assign resume_op_o      = cam_run_q ? cam_resume_op : op_index;
  assign resume_sweep_o   = cam_run_q ? cam_resume_sweep : sweep;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_issue_every_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      state_q == SEQ_RUN && !stall && !abort_now && !collar_start_i && !restart |=> op_o.valid);
  a_done_after_last :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      op_o.valid && op_o.last && !abort && !collar_start_i |=> done_o);
  a_no_op_when_done :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) done_o |-> !op_o.valid);
  a_first_op_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      collar_start_i && !abort ##1 (!abort && !collar_start_i && !hold_i) [* 2] |=>
      op_o.valid || done_o || state_q == SEQ_DONE || (active && state_q == SEQ_RUN));
  a_group_not_split :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      op_o.valid && !op_last_o && !op_o.we |=> op_o.valid && !op_first_o);
  a_restart_when_parked :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      restart |-> group_start && !op_o.valid && state_q != SEQ_IDLE);
  a_bira_only_checked :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) op_bira_o |-> op_check_o);
  a_mark_set_by_restart :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) $rose(mark_wait_q) |-> $past(restart));
  a_bira_quiet_in_replay :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) restart && !abort_now |=> mark_wait_q);
  a_mask_only_bwe :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      op_o.valid && op_o.desc.wmask != WMASK_ALL |-> $past(
      entry_q.alg
  ) == ALG_BWE);
  a_pair_write_mask_all :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      op_o.valid |-> op_o.pair_desc.wmask == WMASK_ALL);
  a_pair_write_is_read :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) op_o.pair_en |-> !op_o.we);
  a_pair_never_origin :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) !op_o.pair_desc.origin);
  a_transp_only_in_session :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) op_o.valid && !$past(
      active
  ) |-> !op_o.desc.transp && !op_o.desc.origin && op_o.pass == PASS_NORMAL &&
      (op_o.signature || (!op_o.pass_first && !op_o.pass_last)));
  a_transp_not_checked :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      op_o.valid && op_o.desc.transp |-> !op_check_o && !op_bira_o && !op_o.pair_en &&
      op_o.desc.wmask == WMASK_ALL);
  a_restore_ends_with_write :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) $fell(
      transp_restore
  ) |-> $past(
      op_o.valid && op_o.we && op_o.pass == PASS_RESTORE && op_o.pass_last
  ));
  a_sweep_under_restore :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      op_o.valid && op_o.pass == PASS_RESTORE |-> transp_restore && !done_o);
  a_cut_pass_no_compare :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      op_o.valid && op_o.pass == PASS_TEST && op_o.pass_last |-> !transp_restore);

  // Signature passes
  logic sig_open_q;
  logic sig_cut_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) sig_open_q <= 1'b0;
    else if (collar_start_i) sig_open_q <= 1'b0;
    else if (op_o.valid && op_o.signature) sig_open_q <= !op_o.pass_last;
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) sig_cut_q <= 1'b0;
    else if (collar_start_i) sig_cut_q <= 1'b0;
    else if (abort_i && (sig_open_q || (op_o.valid && op_o.signature && !op_o.pass_last)))
      sig_cut_q <= 1'b1;
  end

  a_signature_read_only :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      op_o.valid && op_o.signature |-> !op_o.we && !op_o.pair_en && op_o.desc == '0 &&
      op_o.pass == PASS_NORMAL && op_o.op == '0 && !op_check_o && !op_bira_o);
  a_rom_never_written :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      op_o.valid && rom_q |-> op_o.signature && !op_o.we && !op_o.pair_en);
  a_signature_first_opens :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      op_o.valid && op_o.signature && op_o.pass_first |-> !sig_open_q && !op_o.pass_last);
  a_signature_one_last :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      op_o.valid && op_o.signature |-> sig_open_q || op_o.pass_first);
  a_signature_pass_read_only :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      sig_open_q && op_o.valid |-> op_o.signature && !op_o.we && !op_o.pair_en);
  a_signature_cut_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) sig_cut_q |-> !op_o.valid);
  a_cam_write_or_search :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      op_o.valid && cam_q |-> !op_o.pair_en && !op_o.signature && !op_o.main_b &&
      !op_o.desc.origin && !op_o.desc.transp && op_o.desc.wmask == WMASK_ALL && !op_bira_o &&
      op_check_o == !op_o.we);
  a_cam_only_on_cam :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      op_o.valid && !cam_q |-> !op_o.desc.cam_valid && !op_o.desc.cam_flip &&
      op_o.desc.cam_mode == CAM_ALL);
  a_cam_sweep_ignores_hold :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      cam_sweeping && !collar_start_i |=> op_o.valid && op_o.we && !op_o.desc.cam_valid);
  a_signature_no_gap :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      op_o.valid && op_o.signature && !op_o.pass_last && !hold_i && !abort_i && !collar_start_i
      |=> op_o.valid && op_o.signature && !op_o.pass_first);
`endif

endmodule
