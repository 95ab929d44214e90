// ============================================================================
// sno_fv_cmp.sv : comparator fail accounting and CAM record proofs
// ============================================================================

module sno_fv_cmp #(
    parameter bit SIG = 1'b0,
    parameter bit CAM = 1'b0
) (
    input logic                                             clk_i,
    input logic                                             rst_n_i,
    input logic                                             clear_i,
    input logic                                             collar_start_i,
    input logic                   [  sno_pkg::COLLAR_W-1:0] collar_i,
    input sno_pkg::sno_seq_op_t                             issue_i,
    input logic                                             issue_check_i,
    input logic                                             issue_first_i,
    input logic                                             issue_last_i,
    input sno_pkg::sno_tbus_rsp_t                           tbus_rsp_i,
    input logic                                             pop_i,
    input logic                   [sno_pkg::MISR_MAX_W-1:0] sig_expect_i
);

  import sno_pkg::*;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  // One controller with three 8-bit collars at read latency 1, 2 and 3, or
  // three CAM collars of 16, 17 and 20 entries at search latency 1, 2 and 3
  localparam int unsigned COLLARS = 3;
  localparam int unsigned FULL = FIFO_DEPTH;

  function automatic sno_cfg_t small_cfg();
    sno_cfg_t cfg;
    cfg                  = '0;
    cfg.num_ctrl         = 4'd1;
    cfg.collars_per_ctrl = 5'(COLLARS);
    cfg.spare_rows       = 3'd2;
    cfg.spare_cols       = 2'd1;
    cfg.fail_list        = 5'd4;
    for (int i = 0; i < COLLARS; i++) begin
      cfg.collar[i] = collar_entry(PORT_SP, 64, 8, i + 1, 4, perm_identity(), 1'b0, 1);
    end
    if (CAM) begin
      cfg.collar[0] = cam_entry(16, 8, 1, 1);
      cfg.collar[1] = cam_entry(17, 8, 2, 1);
      cfg.collar[2] = cam_entry(20, 9, 3, 1);
    end
    return cfg;
  endfunction

  localparam sno_cfg_t CFG = small_cfg();

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  logic                        pop_valid;
  sno_fail_rec_t               pop_rec;
  logic                        pop_hit;
  logic          [        5:0] fifo_count;
  logic          [COUNT_W-1:0] fail_count;
  logic          [COUNT_W-1:0] overflow_count;
  logic          [COUNT_W-1:0] pop_count;
  logic                        fail_valid;
  sno_fail_rec_t               fail_rec;
  logic          [ DATA_W-1:0] fail_syndrome;
  logic                        busy;
  logic                        fail_seen;

  sno_cmp #(
      .CFG(CFG),
      .IDX(0)
  ) u_cmp (
      .clk_i           (clk_i),
      .rst_n_i         (rst_n_i),
      .clear_i         (clear_i),
      .collar_start_i  (collar_start_i),
      .collar_i        (collar_i),
      .issue_i         (issue_i),
      .issue_check_i   (issue_check_i),
      .issue_first_i   (issue_first_i),
      .issue_last_i    (issue_last_i),
      .tbus_rsp_i      (tbus_rsp_i),
      .pop_i           (pop_i),
      .pop_valid_o     (pop_valid),
      .pop_rec_o       (pop_rec),
      .pop_hit_o       (pop_hit),
      .fifo_count_o    (fifo_count),
      .fail_count_o    (fail_count),
      .overflow_count_o(overflow_count),
      .pop_count_o     (pop_count),
      .fail_valid_o    (fail_valid),
      .fail_rec_o      (fail_rec),
      .fail_syndrome_o (fail_syndrome),
      .busy_o          (busy),
      .fail_seen_o     (fail_seen),
      .sig_expect_i    (sig_expect_i)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic started = 1'b0;

  always_ff @(posedge clk_i) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n_i);
    assume (collar_i < COLLARS);
  end

  // The signature task holds the collar while reads are in flight, as the
  // controller does for a whole grant, and leaves signature reads unchecked,
  // as the sequencer does.
  logic [COLLAR_W-1:0] collar_q;

  always_ff @(posedge clk_i) collar_q <= collar_i;

  if (SIG || CAM) begin : g_hold_env
    always_comb begin
      if (started && rst_n_i && busy) assume (collar_i == collar_q);
    end
  end

  if (SIG) begin : g_sig_env
    always_comb begin
      if (issue_i.valid && issue_i.signature) assume (!issue_check_i);
    end
  end

  // ==========================================================================
  // Reference counts
  // ==========================================================================

  // Built from the fail pulses and the pop requests alone. A full FIFO that is
  // popped in the same cycle still stores the fail.
  logic [        5:0] model_count_q;
  logic [COUNT_W-1:0] model_fail_q;
  logic [COUNT_W-1:0] model_overflow_q;
  logic [COUNT_W-1:0] model_pop_q;
  logic               pop_empty_q;
  logic               past_valid_q;
  logic               model_pop;
  logic               model_store;

  assign model_pop   = pop_i && (model_count_q != '0);
  assign model_store = fail_valid && ((model_count_q != 6'(FULL)) || model_pop);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      model_count_q    <= '0;
      model_fail_q     <= '0;
      model_overflow_q <= '0;
      model_pop_q      <= '0;
      pop_empty_q      <= 1'b0;
      past_valid_q     <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
      pop_empty_q  <= pop_i && (fifo_count == '0);
      if (clear_i) begin
        model_count_q    <= '0;
        model_fail_q     <= '0;
        model_overflow_q <= '0;
        model_pop_q      <= '0;
      end else begin
        model_count_q    <= model_count_q + 6'(model_store) - 6'(model_pop);
        model_fail_q     <= model_fail_q + COUNT_W'(fail_valid);
        model_overflow_q <= model_overflow_q + COUNT_W'(fail_valid && !model_store);
        model_pop_q      <= model_pop_q + COUNT_W'(model_pop);
      end
    end
  end

  // ==========================================================================
  // Record stage
  // ==========================================================================

  // Entry k holds the read issued k + 1 cycles ago, so a read of a collar at
  // RL reaches the record stage (S7+RL) at entry RL + 4.
  localparam int unsigned STAGES = 8;

  logic              issued;
  logic              issued_signature;
  logic              issued_end;
  logic [STAGES-1:0] read_line_q;
  logic [STAGES-1:0] signature_line_q;
  logic [STAGES-1:0] end_line_q;
  logic [ LAT_W-1:0] latency;
  logic              stage_read;
  logic              stage_signature;
  logic              stage_end;

  // The last read of a signature pass or of a transparent test pass ends a
  // compared pass.
  assign issued = issue_i.valid && !issue_i.we;
  assign issued_signature = issued && issue_i.signature;
  assign issued_end = issued && issue_i.pass_last &&
      (issue_i.signature || issue_i.pass == PASS_TEST);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      read_line_q      <= '0;
      signature_line_q <= '0;
      end_line_q       <= '0;
    end else begin
      read_line_q      <= {read_line_q[STAGES-2:0], issued};
      signature_line_q <= {signature_line_q[STAGES-2:0], issued_signature};
      end_line_q       <= {end_line_q[STAGES-2:0], issued_end};
    end
  end

  // A signature pass is cut when the next one starts before its last read.
  logic open_q;
  logic cut_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      open_q <= 1'b0;
      cut_q  <= 1'b0;
    end else if (issued_signature) begin
      open_q <= !issue_i.pass_last;
      if (issue_i.pass_first && open_q) cut_q <= 1'b1;
    end
  end

  assign latency         = CFG.collar[collar_i].latency;
  assign stage_read      = read_line_q[latency+3'd4];
  assign stage_signature = signature_line_q[latency+3'd4];
  assign stage_end       = end_line_q[latency+3'd4];

  // ==========================================================================
  // Properties
  // ==========================================================================

  // A record belongs to the read in its record stage. A signature read
  // records nothing unless it ends its pass, and then only the compare, so a
  // completed pass makes at most one record and a pass cut before its last
  // read makes none.
  if (SIG) begin : g_sig
    record_at_read_stage :
    assert property (@(posedge clk_i) !rst_n_i || !fail_valid || stage_read);

    compare_record_at_pass_end :
    assert property (@(posedge clk_i) !rst_n_i || !(fail_valid && fail_rec.signature) ||
      stage_end);

    signature_read_records_once :
    assert property (@(posedge clk_i) !rst_n_i || !(fail_valid && stage_signature) ||
      (stage_end && fail_rec.signature));

    always @(posedge clk_i) begin
      if (rst_n_i) begin
        cover_signature_record : cover (fail_valid && stage_signature);
        cover_record_after_cut : cover (fail_valid && stage_signature && cut_q);
      end
    end
  end

  if (!SIG) begin : g_accounting
    counts_balance :
    assert property (@(posedge clk_i)
      !rst_n_i || COUNT_W'(fifo_count) + pop_count + overflow_count == fail_count);

    fifo_count_in_range :
    assert property (@(posedge clk_i) !rst_n_i || fifo_count <= 6'(FULL));

    fail_count_exact :
    assert property (@(posedge clk_i) !rst_n_i || fail_count == model_fail_q);

    fifo_count_exact :
    assert property (@(posedge clk_i) !rst_n_i || fifo_count == model_count_q);

    overflow_count_exact :
    assert property (@(posedge clk_i) !rst_n_i || overflow_count == model_overflow_q);

    pop_count_exact :
    assert property (@(posedge clk_i) !rst_n_i || pop_count == model_pop_q);

    empty_pop_removes_nothing :
    assert property (@(posedge clk_i)
      !rst_n_i || !past_valid_q || !pop_empty_q || (pop_valid && !pop_hit && pop_rec == '0));
  end

  // ==========================================================================
  // CAM searches
  // ==========================================================================

  // A search answered at S4+SL is wrong when its response differs from the
  // good CAM's word below cmp_width. Its record is due three cycles later.
  if (CAM) begin : g_cam
    typedef struct packed {
      logic              search;
      logic              check;
      sno_cam_mode_e     mode;
      logic [ROW_W-1:0]  index;
    } search_t;

    search_t [STAGES-1:0] search_line_q;
    search_t              answered;
    logic    [DATA_W-1:0] good;
    logic    [DATA_W-1:0] width;
    logic                 wrong;
    logic    [       2:0] wrong_line_q;
    logic    [ROW_W-1:0]  index_line_q [3];

    always_ff @(posedge clk_i or negedge rst_n_i) begin
      if (!rst_n_i) begin
        search_line_q <= '0;
        wrong_line_q  <= '0;
        index_line_q  <= '{default: '0};
      end else begin
        search_line_q <= {
          search_line_q[STAGES-2:0],
          search_t'{
            search: issued,
            check: issue_check_i,
            mode: issue_i.desc.cam_mode,
            index: ROW_W'(issue_i.addr)
          }
        };
        wrong_line_q    <= {wrong_line_q[1:0], wrong};
        index_line_q[0] <= answered.index;
        index_line_q[1] <= index_line_q[0];
        index_line_q[2] <= index_line_q[1];
      end
    end

    logic [COLLARS-1:0][DATA_W-1:0] good_of;
    logic [COLLARS-1:0][DATA_W-1:0] width_of;

    for (genvar index = 0; index < COLLARS; index++) begin : g_collar
      localparam sno_collar_cfg_t ENTRY = CFG.collar[index];
      localparam int unsigned WIDTH = cmp_width(ENTRY);

      assign good_of[index]  = cam_expect(answered.mode, ADDR_W'(answered.index), ENTRY.depth);
      assign width_of[index] = DATA_W'((DATA_W + 1)'(1) << WIDTH) - DATA_W'(1);
    end

    assign answered = search_line_q[latency+3'd1];
    assign good     = good_of[collar_i];
    assign width    = width_of[collar_i];
    assign wrong = answered.search && answered.check && tbus_rsp_i.rvalid &&
        (((tbus_rsp_i.rdata ^ good) & width) != '0);

    // The collar answers every search at SL, searches run one at a time
    // and never carry a signature or a transparent pass
    always_comb begin
      if (started && rst_n_i) assume (tbus_rsp_i.rvalid == answered.search);
      if (issue_i.valid) begin
        assume (issue_first_i && issue_last_i && !issue_i.signature);
        assume (issue_i.pass == PASS_NORMAL);
      end
    end

    search_records_once :
    assert property (@(posedge clk_i) !rst_n_i || !past_valid_q || fail_valid == wrong_line_q[2]);

    search_record_fields :
    assert property (@(posedge clk_i)
      !rst_n_i || !fail_valid || (fail_rec.cam && fail_rec.row == index_line_q[2] &&
                                  fail_rec.col == '0 && !fail_rec.signature));

    always @(posedge clk_i) begin
      if (rst_n_i) begin
        cover_cam_record_sl1 : cover (fail_valid && collar_i == 0);
        cover_cam_record_sl3 : cover (fail_valid && collar_i == 2 && fail_rec.bit_count == 1);
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  if (!SIG && !CAM) begin : g_accounting_cover
    always @(posedge clk_i) begin
      if (rst_n_i) begin
        cover_fail : cover (fail_valid && !clear_i);
        cover_full_pop_fail : cover (fail_valid && pop_i && fifo_count == 6'(FULL));
        cover_overflow : cover (fail_valid && !pop_i && fifo_count == 6'(FULL));
        cover_empty_pop : cover (past_valid_q && pop_empty_q);
        cover_signature_fail : cover (fail_valid && fail_rec.signature && !clear_i);
      end
    end
  end

endmodule
