// ============================================================================
// sno_fv_seq.sv : transparent spacing, origin order and signature proof
// ============================================================================

module sno_fv_seq #(
    parameter int unsigned RL = 0
) (
    input logic                         clk_i,
    input logic                         rst_n_i,
    input logic                         pair_we_i,
    input logic [                  3:0] pair_index_i,
    input logic [                 31:0] pair_wdata_i,
    input logic [                  4:0] pair_count_i,
    input logic                         collar_start_i,
    input logic [sno_pkg::COLLAR_W-1:0] collar_i,
    input logic                         scramble_en_i,
    input logic                         hold_i,
    input logic                         abort_i,
    input logic                         transparent_i,
    input logic                         sig_valid_i
);

  import sno_pkg::*;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  // One controller with three 8-bit collars of 4 words, at RL 1, 2 and 3,
  // and a ROM of the same size at RL 2. The depth is below MIN_DEPTH to keep the
  // passes short, and is still longer than the one-cycle lag of the element
  // and pair lookahead.
  localparam int unsigned COLLARS = 4;

  function automatic sno_cfg_t small_cfg();
    sno_cfg_t cfg;
    cfg                  = '0;
    cfg.num_ctrl         = 4'd1;
    cfg.collars_per_ctrl = 5'(COLLARS);
    cfg.spare_rows       = 3'd2;
    cfg.spare_cols       = 2'd1;
    cfg.fail_list        = 5'd4;
    cfg.collar[0]        = collar_entry(PORT_SP, 4, 8, 1, 4, perm_identity(), 1'b0, 1);
    cfg.collar[1]        = collar_entry(PORT_2P, 4, 8, 2, 4, perm_identity(), 1'b0, 1);
    cfg.collar[2]        = collar_entry(PORT_DP, 4, 8, 3, 4, perm_identity(), 1'b1, 1);
    cfg.collar[3]        = collar_entry(PORT_ROM, 4, 8, 2, 4, perm_swap(0, 1), 1'b1, 1);
    return cfg;
  endfunction

  localparam sno_cfg_t CFG = small_cfg();
  localparam int unsigned SINCE_W = 3;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  sno_seq_op_t              op;
  logic        [ADDR_W-1:0] op_sweep;
  logic                     check;
  logic                     busy;
  logic                     done;
  logic                     restore;
  logic                     pair_word_ok;
  logic                     sig_named;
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
      .pair_word_ok_o   (pair_word_ok),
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
      .sig_named_o      (sig_named),
      .collar_start_i   (collar_start_i),
      .collar_i         (collar_i),
      .scramble_en_i    (scramble_en_i),
      .hold_i           (hold_i),
      .abort_i          (abort_i),
      .transparent_i    (transparent_i),
      .sig_valid_i      (sig_valid_i),
      .restore_o        (restore),
      .read_copies_m1_i (2'd0),
      .restart_i        (1'b0),
      .restart_element_i('0),
      .restart_sweep_i  ('0),
      .op_o             (op),
      .op_sweep_o       (op_sweep),
      .op_check_o       (check),
      .op_bira_o        (),
      .op_first_o       (),
      .op_last_o        (),
      .done_o           (done),
      .busy_o           (busy),
      .pair_na_o        (),
      .interact_na_o    (),
      .resume_pair_o    (),
      .resume_element_o (),
      .resume_repeat_o  (),
      .resume_op_o      (),
      .resume_sweep_o   ()
  );

  assign unused = ^{op_sweep, done, restore, pair_word_ok, sig_named};

  // ==========================================================================
  // Environment
  // ==========================================================================

  // Pair entries and the pair count change only while the sequencer is idle,
  // as the controller's register rules give. Pairs run MATS+ with a solid or
  // intra-word background, as a transparent session admits, or SIGNATURE,
  // with no user program, no scrambling, no restart and one read of each
  // group. The valid bit of the expected signature holds for the collar.
  sno_pair_word_t       written;
  logic                 started = 1'b0;
  logic           [4:0] count_q;
  logic                 valid_q;
  logic                 busy_q;

  assign written = sno_pair_word_t'(pair_wdata_i);

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
    count_q <= pair_count_i;
    valid_q <= sig_valid_i;
    busy_q  <= busy || collar_start_i;
  end

  always_comb begin
    if (!started) assume (!rst_n_i);
    assume (collar_i < COLLAR_W'(COLLARS));
    if (RL != 0) assume (CFG.collar[collar_i].latency == LAT_W'(RL));
    assume (pair_count_i >= 5'd1 && pair_count_i <= 5'd2);
    assume (!scramble_en_i);
    assume (pair_index_i < 4'd2);
    assume (written.alg == ALG_MATS_PLUS || written.alg == ALG_SIGNATURE);
    if (written.alg == ALG_MATS_PLUS)
      assume (written.bg == BG_SOLID || (written.bg == BG_INTRA && written.intra_k >= 4'd1 &&
                                         written.intra_k <= 4'd8));
    if (busy || busy_q || collar_start_i) assume (!pair_we_i);
    if (started && rst_n_i && (busy || busy_q)) assume (pair_count_i == count_q);
    if (started && rst_n_i && (busy || busy_q)) assume (sig_valid_i == valid_q);
  end

  // ==========================================================================
  // Observers
  // ==========================================================================

  // Read latency and type of the collar last started
  logic [LAT_W-1:0] latency_q;
  logic             rom_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      latency_q <= '0;
      rom_q     <= 1'b0;
    end else if (collar_start_i) begin
      latency_q <= CFG.collar[collar_i].latency;
      rom_q     <= CFG.collar[collar_i].port_type == PORT_ROM;
    end
  end

  // Last origin read of the run: its address and the cycles since it was
  // issued, saturating
  logic               origin_read;
  logic               origin_write;
  logic               origin_valid_q;
  logic [ ADDR_W-1:0] origin_addr_q;
  logic [SINCE_W-1:0] since_q;
  logic               past_valid_q;

  assign origin_read  = op.valid && !op.we && op.desc.origin;
  assign origin_write = op.valid && op.we && op.desc.origin;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      origin_valid_q <= 1'b0;
      origin_addr_q  <= '0;
      since_q        <= '1;
      past_valid_q   <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
      if (collar_start_i) begin
        origin_valid_q <= 1'b0;
        since_q        <= '1;
      end else if (origin_read) begin
        origin_valid_q <= 1'b1;
        origin_addr_q  <= op.addr;
        since_q        <= SINCE_W'(1);
      end else if (since_q != '1) begin
        since_q <= since_q + 1'b1;
      end
    end
  end

  // Signature pass at the output, open from its first read to its last, and
  // cut once an abort comes while it is open
  logic sig_opens;
  logic sig_open_q;
  logic sig_cut_q;

  assign sig_opens = op.valid && op.signature && !op.pass_last;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      sig_open_q <= 1'b0;
      sig_cut_q  <= 1'b0;
    end else if (collar_start_i) begin
      sig_open_q <= 1'b0;
      sig_cut_q  <= 1'b0;
    end else begin
      if (op.valid && op.signature) sig_open_q <= !op.pass_last;
      if (abort_i && (sig_open_q || sig_opens)) sig_cut_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // An origin-relative write follows the origin read of its own address by
  // RL + 1 cycles or more, with no other origin read between them.
  origin_write_spaced :
  assert property (@(posedge clk_i) !rst_n_i || !origin_write ||
    (origin_valid_q && origin_addr_q == op.addr && since_q >= SINCE_W'(latency_q) + 1'b1));

  pair_never_origin :
  assert property (@(posedge clk_i) !rst_n_i || !op.pair_desc.origin);

  // A signature read never writes, and a ROM sees signature reads only.
  signature_read_only :
  assert property (@(posedge clk_i) !rst_n_i || !(op.valid && op.signature) ||
    (!op.we && !op.pair_en && op.desc == '0 && op.pass == PASS_NORMAL && !check));

  rom_never_written :
  assert property (@(posedge clk_i) !rst_n_i || !(op.valid && rom_q) ||
    (op.signature && !op.we && !op.pair_en));

  // Only signature reads while a pass is open, and nothing once an abort has
  // cut it, so a cut pass never issues its last read.
  signature_pass_read_only :
  assert property (@(posedge clk_i) !rst_n_i || !(sig_open_q && op.valid) ||
    (op.signature && !op.we && !op.pair_en));

  cut_pass_issues_nothing :
  assert property (@(posedge clk_i) !rst_n_i || !(sig_cut_q && op.valid));

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always @(posedge clk_i) begin
    if (rst_n_i && past_valid_q) begin
      cover_origin_write :
      cover (origin_write && op.pass == PASS_TEST && since_q == SINCE_W'(latency_q) + 1'b1);
      cover_held_write :
      cover (origin_write && op.pass == PASS_TEST && since_q > SINCE_W'(latency_q) + 1'b1);
      cover_sweep_write : cover (origin_write && op.pass == PASS_RESTORE && latency_q == 2'd3);
      cover_rom_last : cover (op.valid && op.signature && op.pass_last && rom_q);
      cover_pair_signature : cover (op.valid && op.signature && op.pair != '0 && op.element == 1);
      cover_paused_signature : cover (sig_open_q && hold_i && op.valid && op.signature);
      cover_cut_signature : cover (sig_open_q && abort_i && op.valid && op.signature &&
                                   !op.pass_last);
    end
  end

endmodule
