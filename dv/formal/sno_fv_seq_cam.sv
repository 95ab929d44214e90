// ============================================================================
// sno_fv_seq_cam.sv : CAM-ML operations and invalidate sweep proof
// ============================================================================

module sno_fv_seq_cam (
    input logic                         clk_i,
    input logic                         rst_n_i,
    input logic                         pair_we_i,
    input logic [                  3:0] pair_index_i,
    input logic [                 31:0] pair_wdata_i,
    input logic [                  4:0] pair_count_i,
    input logic                         collar_start_i,
    input logic [sno_pkg::COLLAR_W-1:0] collar_i,
    input logic                         hold_i,
    input logic                         abort_i,
    input logic                         transparent_i,
    input logic [                  1:0] read_copies_m1_i,
    input logic                         restart_i
);

  import sno_pkg::*;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  // One controller with a CAM of 16 entries of 8 bits at SL 1 and a RAM
  // collar of 4 words beside it
  localparam int unsigned COLLARS = 2;
  localparam int unsigned ENTRIES = 16;

  function automatic sno_cfg_t cam_proof_cfg();
    sno_cfg_t cfg;
    cfg                  = '0;
    cfg.num_ctrl         = 4'd1;
    cfg.collars_per_ctrl = 5'(COLLARS);
    cfg.spare_rows       = 3'd2;
    cfg.spare_cols       = 2'd1;
    cfg.fail_list        = 5'd4;
    cfg.collar[0]        = cam_entry(ENTRIES, 8, 1, 1);
    cfg.collar[1]        = collar_entry(PORT_SP, 4, 8, 1, 4, perm_identity(), 1'b0, 1);
    return cfg;
  endfunction

  localparam sno_cfg_t CFG = cam_proof_cfg();
  localparam logic [MAX_COLLARS-1:0] CAMS = cam_collars(CFG);

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  sno_seq_op_t              op;
  logic        [ADDR_W-1:0] op_sweep;
  logic                     check;
  logic                     bira;
  logic                     busy;
  logic                     done;
  logic                     restore;
  logic                     pair_na;
  logic                     interact_na;
  logic                     unused;

  sno_seq #(
      .CFG(CFG),
      .IDX(0)
  ) u_seq (
      .clk_i            (clk_i),
      .rst_n_i          (rst_n_i),
      .prog_we_i        (1'b0),
      .prog_index_i     ('0),
      .prog_wdata_i     ('0),
      .prog_word_ok_o   (),
      .prog_rdata_o     (),
      .pair_we_i        (pair_we_i),
      .pair_index_i     (pair_index_i),
      .pair_wdata_i     (pair_wdata_i),
      .pair_word_ok_o   (),
      .pair_rdata_o     (),
      .prog_len_i       ('0),
      .prog_len_we_i    (1'b0),
      .pair_count_i     (pair_count_i),
      .commit_i         (1'b0),
      .commit_busy_o    (),
      .prog_state_o     (),
      .reject_o         (),
      .needs_program_o  (),
      .transp_ok_o      (),
      .transp_rule_o    (),
      .transp_refusal_o (),
      .sig_named_o      (),
      .collar_start_i   (collar_start_i),
      .collar_i         (collar_i),
      .scramble_en_i    (1'b0),
      .hold_i           (hold_i),
      .abort_i          (abort_i),
      .transparent_i    (transparent_i),
      .sig_valid_i      (1'b0),
      .restore_o        (restore),
      .read_copies_m1_i (read_copies_m1_i),
      .restart_i        (restart_i),
      .restart_element_i('0),
      .restart_sweep_i  ('0),
      .op_o             (op),
      .op_sweep_o       (op_sweep),
      .op_check_o       (check),
      .op_bira_o        (bira),
      .op_first_o       (),
      .op_last_o        (),
      .done_o           (done),
      .busy_o           (busy),
      .pair_na_o        (pair_na),
      .interact_na_o    (interact_na),
      .resume_pair_o    (),
      .resume_element_o (),
      .resume_repeat_o  (),
      .resume_op_o      (),
      .resume_sweep_o   ()
  );

  assign unused = ^{op_sweep, interact_na};

  // ==========================================================================
  // Environment
  // ==========================================================================

  // Pair entries and the count change only while the sequencer is idle. A
  // collar starts only when the sequencer is idle, never together with an
  // abort or a restart, and a RAM collar runs MATS+ without transparency, so
  // the proof stays on the CAM side.
  sno_pair_word_t       written;
  logic                 started = 1'b0;
  logic           [4:0] count_q;
  logic                 busy_q;

  assign written = sno_pair_word_t'(pair_wdata_i);

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
    count_q <= pair_count_i;
    busy_q  <= busy || collar_start_i;
  end

  always_comb begin
    if (!started) assume (!rst_n_i);
    assume (collar_i < COLLAR_W'(COLLARS));
    assume (pair_count_i <= 5'd2);
    assume (pair_index_i < 4'd2);
    assume (written.alg == ALG_MATS_PLUS && written.bg == BG_SOLID);
    if (busy || busy_q || collar_start_i) assume (!pair_we_i);
    if (started && rst_n_i && (busy || busy_q)) assume (pair_count_i == count_q);
    if (collar_start_i) assume (!busy && !abort_i && !restart_i);
    if (!CAMS[collar_i]) assume (!transparent_i);
  end

  // ==========================================================================
  // Observers
  // ==========================================================================

  // Kind of the collar last started, the last CAM-ML operation seen, and the
  // abort that opens the sweep with the writes it has made
  logic                     cam_q;
  logic                     cam_transp_q;
  logic                     last_seen_q;
  logic                     aborted_q;
  logic [$clog2(ENTRIES):0] swept_q;
  logic                     past_valid_q;
  logic                     abort_taken;

  assign abort_taken = abort_i && cam_q && !aborted_q && !last_seen_q &&
      !(op.valid && op.last) && (busy || done);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      cam_q        <= 1'b0;
      cam_transp_q <= 1'b0;
      last_seen_q  <= 1'b0;
      aborted_q    <= 1'b0;
      swept_q      <= '0;
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
      if (collar_start_i) begin
        cam_q        <= CAMS[collar_i] && !transparent_i;
        cam_transp_q <= CAMS[collar_i] && transparent_i;
        last_seen_q  <= 1'b0;
        aborted_q    <= 1'b0;
        swept_q      <= '0;
      end else begin
        if (op.valid && op.last) last_seen_q <= 1'b1;
        if (abort_taken) aborted_q <= 1'b1;
        if (aborted_q && op.valid) swept_q <= swept_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // A CAM collar gets only writes and searches of its own entries, never a
  // paired, origin, signature or port B operation, and BIRA sees none.
  cam_write_or_search :
  assert property (@(posedge clk_i) !rst_n_i || !(op.valid && cam_q) ||
    (!op.pair_en && !op.signature && !op.main_b && !op.desc.origin && !op.desc.transp &&
     op.pass == PASS_NORMAL && !bira && check == !op.we &&
     (op.we ? op.addr < ADDR_W'(ENTRIES) && !op.desc.cam_flip && op.desc.cam_mode == CAM_ALL :
              !op.desc.cam_valid)));

  // A CAM in a transparent session receives no operation and is not
  // applicable; in a normal session it never is.
  cam_transparent_quiet :
  assert property (@(posedge clk_i) !rst_n_i || !cam_transp_q || !op.valid);

  cam_transparent_na :
  assert property (@(posedge clk_i) !rst_n_i || !(cam_transp_q && done) || pair_na);

  cam_normal_applicable :
  assert property (@(posedge clk_i) !rst_n_i || !cam_q || !pair_na);

  // After an abort every operation is the next invalidating write in entry
  // order, and done comes only after all of them, so each entry is written
  // invalid exactly once.
  sweep_in_order :
  assert property (@(posedge clk_i) !rst_n_i || !(aborted_q && op.valid) ||
    (op.we && !op.desc.cam_valid && op.addr == ADDR_W'(swept_q) && swept_q < ENTRIES));

  sweep_whole_before_done :
  assert property (@(posedge clk_i) !rst_n_i || !(aborted_q && done) || swept_q == ENTRIES);

  sweep_flagged :
  assert property (@(posedge clk_i) !rst_n_i || !(aborted_q && swept_q < ENTRIES) ||
    (restore && busy && !done));

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always @(posedge clk_i) begin
    if (rst_n_i && past_valid_q) begin
      cover_sweep_done : cover (aborted_q && done);
      cover_sweep_held : cover (aborted_q && hold_i && op.valid);
      cover_flip_search : cover (cam_q && op.valid && op.desc.cam_flip && op.addr == 5);
      cover_transparent_done : cover (cam_transp_q && done && pair_na);
    end
  end

endmodule
