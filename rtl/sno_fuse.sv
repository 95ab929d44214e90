// ============================================================================
// sno_fuse.sv : fuse controller and repair chain load
// ============================================================================

module sno_fuse #(
    parameter sno_pkg::sno_cfg_t CFG = sno_pkg::SNO_CFG_DEFAULT,
    parameter type otp_req_t = sno_pkg::sno_otp_req_t,
    parameter type otp_rsp_t = sno_pkg::sno_otp_rsp_t,
    localparam int unsigned NUM_COLLARS = int'(CFG.num_ctrl) * int'(CFG.collars_per_ctrl),
    localparam int unsigned TABLE_AW = (NUM_COLLARS > 1) ? sno_pkg::clog2(NUM_COLLARS) : 1
) (
    input logic clk_i,
    input logic rst_n_i,

    // OTP and repair chain
    output otp_req_t otp_req_o,
    input  otp_rsp_t otp_rsp_i,
    output logic     chain_o,
    input  logic     chain_i,
    output logic     chain_shift_o,
    output logic     chain_update_o,
    output logic     chain_capture_o,

    // Repair table
    output logic                                   table_req_o,
    output logic                 [   TABLE_AW-1:0] table_raddr_o,
    input  logic                                   table_gnt_i,
    input  logic                                   table_rvalid_i,
    input  sno_pkg::sno_repair_t                   table_rdata_i,
    output logic                                   table_we_o,
    output logic                 [   TABLE_AW-1:0] table_waddr_o,
    output sno_pkg::sno_repair_t                   table_wdata_o,
    output logic                 [NUM_COLLARS-1:0] applied_set_o,

    // Commands and status
    input  logic                                       program_i,
    input  logic                                       readback_i,
    input  logic                                       reload_i,
    output sno_pkg::sno_err_e                          error_o,
    output logic                                       busy_o,
    output logic                                       chain_busy_o,
    output logic                                       loaded_o,
    output logic              [  sno_pkg::COUNT_W-1:0] warn_count_o,
    output logic                                       fuse_event_o,
    output logic                                       chain_event_o,
    output logic              [sno_pkg::GCOLLAR_W-1:0] chain_first_o,
    output logic                                       chain_mismatch_o,
    output logic                                       chain_broken_o,

    // Collars holding their table entry
    input  logic [NUM_COLLARS-1:0] held_set_i,
    input  logic [NUM_COLLARS-1:0] held_clear_i,
    output logic [NUM_COLLARS-1:0] held_o
);

  import sno_pkg::*;

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int unsigned SLOT_W = OTP_ADDR_W - 3;
  localparam int unsigned SLOTS = 1 << SLOT_W;
  localparam int unsigned SPARES_W = CHAIN_W - 1;
  localparam int unsigned SPARE_ROWS = int'(CFG.spare_rows);
  localparam int unsigned SPARE_COLS = int'(CFG.spare_cols);

  typedef enum logic [3:0] {
    FUSE_START    = 4'd0,
    FUSE_LOAD     = 4'd1,
    FUSE_CHAIN    = 4'd2,
    FUSE_TABLE    = 4'd3,
    FUSE_IDLE     = 4'd4,
    FUSE_SCAN     = 4'd5,
    FUSE_COMPARE  = 4'd6,
    FUSE_PROGRAM  = 4'd7,
    FUSE_RELOAD   = 4'd8,
    FUSE_READBACK = 4'd9
  } fuse_state_e;

  // ROM and CAM collars have no spares and no chain stage
  localparam logic [(1 << TABLE_AW)-1:0] NO_REPAIR_MASK = (1 << TABLE_AW)'(norepair_collars(CFG));
  localparam logic [NUM_COLLARS-1:0] NO_REPAIR_COLLARS = NO_REPAIR_MASK[NUM_COLLARS-1:0];

  function automatic logic allocated(sno_spare_row_t [MAX_SPARE_ROWS-1:0] rows,
                                     sno_spare_col_t [MAX_SPARE_COLS-1:0] cols);
    logic any;
    any = 1'b0;
    for (int spare = 0; spare < int'(SPARE_ROWS); spare++) begin
      if (rows[spare].state != SPARE_FREE) any = 1'b1;
    end
    for (int spare = 0; spare < int'(SPARE_COLS); spare++) begin
      if (cols[spare].state != SPARE_FREE) any = 1'b1;
    end
    return any;
  endfunction

  // ==========================================================================
  // Sequencing
  // ==========================================================================

  fuse_state_e                       state_q;
  logic        [           SLOT_W:0] next_slot_q;
  logic        [       TABLE_AW-1:0] index_q;
  logic                              pass_read_q;
  logic        [       TABLE_AW-1:0] pass_index_q;
  logic                              chain_ok_q;
  logic                              loaded_q;
  sno_err_e                          error_q;
  logic        [        COUNT_W-1:0] warn_q;
  logic        [       SPARES_W-1:0] spares_q;
  logic                              launch_q;
  logic                              launch_readback_q;
  logic                              reloading_q;

  logic                              record_valid;
  logic        [       TABLE_AW-1:0] record_collar;
  logic        [       SPARES_W-1:0] record_spares;
  logic        [                1:0] bad_copies;
  logic                              load_fuse_error;
  logic                              load_done;
  logic        [           SLOT_W:0] load_next_slot;
  otp_req_t                          load_otp_req;

  logic                              chain_fetch;
  logic        [       TABLE_AW-1:0] chain_index;
  logic                              chain_gnt;
  logic                              chain_valid;
  logic        [        CHAIN_W-1:0] chain_entry;
  logic                              chain_word_valid;
  logic        [       TABLE_AW-1:0] chain_word_collar;
  logic                              chain_word_match;
  logic                              chain_done;
  logic                              chain_error;
  logic                              from_table;

  logic                              prog_start;
  logic                              prog_done;
  logic                              prog_verified;
  logic                              prog_used;
  otp_req_t                          prog_otp_req;

  logic                              shadow_we;
  logic        [       TABLE_AW-1:0] shadow_waddr;
  logic        [       SPARES_W-1:0] shadow_wdata;
  logic                              shadow_write;
  logic                              shadow_re;
  logic        [       TABLE_AW-1:0] shadow_raddr;
  logic        [       TABLE_AW-1:0] shadow_read_index;
  logic        [       SPARES_W-1:0] shadow_rdata;
  logic        [(1 << TABLE_AW)-1:0] fused_q;
  logic                              fused_read_q;
  logic                              shadow_valid_q;

  logic        [    NUM_COLLARS-1:0] mismatch_q;
  logic        [       TABLE_AW-1:0] mismatch_first_q;
  logic                              mismatch_any_q;
  logic        [    NUM_COLLARS-1:0] held_q;
  logic        [      GCOLLAR_W-1:0] first_q;
  logic                              mismatch_flag_q;
  logic                              broken_q;
  logic                              check_failed;
  logic                              readback_done;
  logic        [    NUM_COLLARS-1:0] held_set;
  logic        [    NUM_COLLARS-1:0] held_clear;

  logic                              needs_record;
  logic                              otp_full;

  assign otp_full = (next_slot_q == (SLOT_W + 1)'(SLOTS));

  // A record is owed when the entry is repairable with spares in use and
  // differs from the last record in the OTP for that collar
  assign needs_record = !NO_REPAIR_MASK[index_q] && (table_rdata_i.status == BIRA_REPAIRABLE) && allocated(
      table_rdata_i.rows, table_rdata_i.cols
  ) && (!fused_read_q || (shadow_rdata != {table_rdata_i.cols, table_rdata_i.rows}));
  assign prog_start = (state_q == FUSE_COMPARE) && table_rvalid_i && needs_record && !otp_full;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q           <= FUSE_START;
      next_slot_q       <= '0;
      index_q           <= '0;
      pass_read_q       <= 1'b0;
      pass_index_q      <= '0;
      chain_ok_q        <= 1'b0;
      loaded_q          <= 1'b0;
      error_q           <= ERR_NONE;
      warn_q            <= '0;
      spares_q          <= '0;
      fused_q           <= '0;
      launch_q          <= 1'b0;
      launch_readback_q <= 1'b0;
      reloading_q       <= 1'b0;
    end else begin
      pass_read_q <= 1'b0;
      launch_q    <= 1'b0;

      // Load results
      if (record_valid) fused_q[record_collar] <= 1'b1;
      if (warn_q + COUNT_W'(bad_copies) >= warn_q) warn_q <= warn_q + COUNT_W'(bad_copies);
      else warn_q <= '1;
      if (load_fuse_error) error_q <= ERR_FUSE;

      unique case (state_q)
        FUSE_START: state_q <= FUSE_LOAD;

        FUSE_LOAD: begin
          if (load_done) begin
            state_q           <= FUSE_CHAIN;
            next_slot_q       <= load_next_slot;
            launch_q          <= 1'b1;
            launch_readback_q <= 1'b0;
          end
        end

        FUSE_CHAIN: begin
          if (chain_done) begin
            state_q      <= FUSE_TABLE;
            chain_ok_q   <= !chain_error;
            pass_index_q <= '0;
            if (chain_error) error_q <= ERR_CHAIN;
          end
        end

        // Fill the table, with applied set only when the chain has updated.
        // The readback that follows meets the last write in the table's
        // bypass.
        FUSE_TABLE: begin
          pass_read_q  <= 1'b1;
          pass_index_q <= pass_index_q + 1'b1;
          if (int'(pass_index_q) == NUM_COLLARS - 1) begin
            state_q           <= chain_ok_q ? FUSE_READBACK : FUSE_IDLE;
            launch_q          <= chain_ok_q;
            launch_readback_q <= 1'b1;
          end
        end

        FUSE_IDLE: begin
          loaded_q <= 1'b1;
          if (program_i) begin
            state_q <= FUSE_SCAN;
            index_q <= '0;
            error_q <= ERR_NONE;
          end else if (readback_i) begin
            state_q           <= FUSE_READBACK;
            launch_q          <= 1'b1;
            launch_readback_q <= 1'b1;
          end else if (reload_i) begin
            state_q           <= FUSE_RELOAD;
            launch_q          <= 1'b1;
            launch_readback_q <= 1'b0;
            reloading_q       <= 1'b1;
          end
        end

        FUSE_SCAN: begin
          if (table_gnt_i) state_q <= FUSE_COMPARE;
        end

        FUSE_COMPARE: begin
          if (table_rvalid_i) begin
            spares_q <= {table_rdata_i.cols, table_rdata_i.rows};
            if (needs_record && otp_full) begin
              state_q <= FUSE_IDLE;
              error_q <= ERR_OTP_FULL;
            end else if (needs_record) begin
              state_q <= FUSE_PROGRAM;
            end else if (int'(index_q) == NUM_COLLARS - 1) begin
              state_q <= FUSE_IDLE;
            end else begin
              state_q <= FUSE_SCAN;
              index_q <= index_q + 1'b1;
            end
          end
        end

        // A failed slot that still reads blank is used again next time, so
        // that the loader never meets a blank slot ahead of a record.
        FUSE_PROGRAM: begin
          if (prog_done) begin
            if (prog_used) next_slot_q <= next_slot_q + 1'b1;
            if (prog_verified) begin
              fused_q[index_q] <= 1'b1;
              if (int'(index_q) == NUM_COLLARS - 1) begin
                state_q <= FUSE_IDLE;
              end else begin
                state_q <= FUSE_SCAN;
                index_q <= index_q + 1'b1;
              end
            end else begin
              state_q <= FUSE_IDLE;
              error_q <= ERR_PROGRAM_VERIFY;
            end
          end
        end

        FUSE_RELOAD: begin
          if (chain_done) begin
            if (chain_error) begin
              state_q     <= FUSE_IDLE;
              error_q     <= ERR_CHAIN;
              reloading_q <= 1'b0;
            end else begin
              state_q           <= FUSE_READBACK;
              launch_q          <= 1'b1;
              launch_readback_q <= 1'b1;
            end
          end
        end

        // Only a reload that passes clears a CHAIN error
        FUSE_READBACK: begin
          if (chain_done) begin
            state_q     <= FUSE_IDLE;
            reloading_q <= 1'b0;
            if (chain_error || mismatch_any_q) error_q <= ERR_CHAIN;
            else if (reloading_q && error_q == ERR_CHAIN) error_q <= ERR_NONE;
          end
        end

        default: state_q <= FUSE_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Readback results and held collars
  // ==========================================================================

  assign check_failed  = chain_done && chain_error &&
      ((state_q == FUSE_CHAIN) || (state_q == FUSE_RELOAD));
  assign readback_done = chain_done && (state_q == FUSE_READBACK);

  // Words come back from collar N-1 down, so the last mismatch is the
  // lowest collar.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      mismatch_q       <= '0;
      mismatch_first_q <= '0;
      mismatch_any_q   <= 1'b0;
    end else if (launch_q && launch_readback_q) begin
      mismatch_q     <= '0;
      mismatch_any_q <= 1'b0;
    end else if (chain_word_valid && !chain_word_match) begin
      mismatch_q[chain_word_collar] <= 1'b1;
      mismatch_first_q              <= chain_word_collar;
      mismatch_any_q                <= 1'b1;
    end
  end

  // A ROM or CAM collar is never read back by a session, so only the
  // readbacks of this unit move its held bit. Its word always matches.
  assign held_set   = held_set_i & ~NO_REPAIR_COLLARS;
  assign held_clear = held_clear_i & ~NO_REPAIR_COLLARS;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      held_q          <= '0;
      first_q         <= '0;
      mismatch_flag_q <= 1'b0;
      broken_q        <= 1'b0;
    end else begin
      // A failed load or reload check updated no stage, so the held bits
      // stay. Only a readback that finds the chain broken clears them.
      if (check_failed) begin
        held_q          <= (held_q | held_set) & ~held_clear;
        first_q         <= '0;
        mismatch_flag_q <= 1'b0;
        broken_q        <= 1'b1;
      end else if (readback_done && chain_error) begin
        held_q          <= held_set;
        first_q         <= '0;
        mismatch_flag_q <= 1'b0;
        broken_q        <= 1'b1;
      end else if (readback_done) begin
        held_q          <= ~mismatch_q | held_set;
        first_q         <= mismatch_any_q ? GCOLLAR_W'(mismatch_first_q) : '0;
        mismatch_flag_q <= mismatch_any_q;
        broken_q        <= 1'b0;
      end else begin
        held_q <= (held_q | held_set) & ~held_clear;
      end
    end
  end

  // ==========================================================================
  // Record reader, writer and chain
  // ==========================================================================

  sno_fuse_load #(
      .CFG      (CFG),
      .otp_req_t(otp_req_t),
      .otp_rsp_t(otp_rsp_t)
  ) u_load (
      .clk_i          (clk_i),
      .rst_n_i        (rst_n_i),
      .start_i        (state_q == FUSE_START),
      .otp_req_o      (load_otp_req),
      .otp_rsp_i      (otp_rsp_i),
      .record_valid_o (record_valid),
      .record_collar_o(record_collar),
      .record_spares_o(record_spares),
      .bad_copies_o   (bad_copies),
      .fuse_error_o   (load_fuse_error),
      .done_o         (load_done),
      .next_slot_o    (load_next_slot)
  );

  sno_fuse_prog #(
      .otp_req_t(otp_req_t),
      .otp_rsp_t(otp_rsp_t)
  ) u_prog (
      .clk_i     (clk_i),
      .rst_n_i   (rst_n_i),
      .start_i   (prog_start),
      .slot_i    (next_slot_q[SLOT_W-1:0]),
      .collar_i  (GCOLLAR_W'(index_q)),
      .entry_i   (table_rdata_i),
      .otp_req_o (prog_otp_req),
      .otp_rsp_i (otp_rsp_i),
      .done_o    (prog_done),
      .verified_o(prog_verified),
      .used_o    (prog_used)
  );

  sno_fuse_chain #(
      .CFG(CFG)
  ) u_chain (
      .clk_i          (clk_i),
      .rst_n_i        (rst_n_i),
      .start_i        (launch_q),
      .readback_i     (launch_readback_q),
      .entry_req_o    (chain_fetch),
      .entry_index_o  (chain_index),
      .entry_gnt_i    (chain_gnt),
      .entry_valid_i  (chain_valid),
      .entry_i        (chain_entry),
      .chain_o        (chain_o),
      .chain_i        (chain_i),
      .chain_shift_o  (chain_shift_o),
      .chain_update_o (chain_update_o),
      .chain_capture_o(chain_capture_o),
      .word_valid_o   (chain_word_valid),
      .word_collar_o  (chain_word_collar),
      .word_match_o   (chain_word_match),
      .done_o         (chain_done),
      .error_o        (chain_error)
  );

  assign otp_req_o   = (state_q == FUSE_PROGRAM) ? prog_otp_req : load_otp_req;

  // The power-up load streams the fused records, a reload and a readback
  // stream the repair table without its status field.
  assign from_table  = (state_q == FUSE_RELOAD) || (state_q == FUSE_READBACK);
  assign chain_gnt   = from_table ? table_gnt_i : 1'b1;
  assign chain_valid = from_table ? table_rvalid_i : shadow_valid_q;
  // A reload shifts every entry with applied set, and the table flags follow
  // in the cycle the update lands, so REPAIR never shows applied clear over
  // spares that drive the pins.
  always_comb begin
    chain_entry = '0;
    if (state_q == FUSE_RELOAD) begin
      chain_entry = {1'b1, table_rdata_i[CHAIN_W-2:0]};
    end else if (from_table) begin
      chain_entry = table_rdata_i[CHAIN_W-1:0];
    end else if (fused_read_q) begin
      chain_entry = {1'b1, shadow_rdata};
    end
  end

  assign applied_set_o = {NUM_COLLARS{(state_q == FUSE_RELOAD) && chain_update_o}};

  // ==========================================================================
  // Fused records
  // ==========================================================================

  // Spares of the last good record of each collar. The RAM holds no reset,
  // so fused_q qualifies every read.
  always_comb begin
    shadow_re    = 1'b0;
    shadow_raddr = '0;
    unique case (state_q)
      FUSE_CHAIN: begin
        shadow_re    = chain_fetch;
        shadow_raddr = chain_index;
      end
      FUSE_TABLE: begin
        shadow_re    = 1'b1;
        shadow_raddr = pass_index_q;
      end
      FUSE_SCAN: begin
        shadow_re    = table_gnt_i;
        shadow_raddr = index_q;
      end
      default: ;
    endcase
  end

  // Indexes past the last collar write nothing and read entry 0, which
  // fused_q then hides, so the RAM is never addressed past its depth. The
  // index registers can hold any value up to the first clock edge of reset.
  assign shadow_write      = record_valid || (prog_done && prog_verified);
  assign shadow_waddr      = record_valid ? record_collar : index_q;
  assign shadow_wdata      = record_valid ? record_spares : spares_q;
  assign shadow_we         = shadow_write && (32'(shadow_waddr) < NUM_COLLARS);
  assign shadow_read_index = (32'(shadow_raddr) < NUM_COLLARS) ? shadow_raddr : '0;

  sno_ram_1r1w #(
      .DEPTH(NUM_COLLARS),
      .WIDTH(SPARES_W)
  ) u_shadow (
      .clk_i  (clk_i),
      .we_i   (shadow_we),
      .waddr_i(shadow_waddr),
      .wdata_i(shadow_wdata),
      .re_i   (shadow_re),
      .raddr_i(shadow_read_index),
      .rdata_o(shadow_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      fused_read_q   <= 1'b0;
      shadow_valid_q <= 1'b0;
    end else begin
      shadow_valid_q <= (state_q == FUSE_CHAIN) && chain_fetch;
      if (shadow_re) fused_read_q <= fused_q[shadow_raddr];
    end
  end

  // ==========================================================================
  // Repair table
  // ==========================================================================

  always_comb begin
    table_wdata_o                            = '0;
    table_wdata_o.status                     = BIRA_REPAIRABLE;
    table_wdata_o.applied                    = chain_ok_q;
    {table_wdata_o.cols, table_wdata_o.rows} = shadow_rdata;
  end

  assign table_we_o       = pass_read_q && fused_read_q;
  assign table_waddr_o    = TABLE_AW'(pass_index_q - 1'b1);
  assign table_req_o      = (state_q == FUSE_SCAN) || (from_table && chain_fetch);
  assign table_raddr_o    = (state_q == FUSE_SCAN) ? index_q : chain_index;

  // ==========================================================================
  // Status
  // ==========================================================================

  assign error_o          = error_q;
  assign busy_o           = (state_q != FUSE_IDLE);
  assign chain_busy_o     = from_table;
  assign loaded_o         = loaded_q;
  assign warn_count_o     = warn_q;
  assign fuse_event_o     = load_fuse_error;
  assign chain_event_o    = check_failed || (readback_done && (chain_error || mismatch_any_q));
  assign chain_first_o    = first_q;
  assign chain_mismatch_o = mismatch_flag_q;
  assign chain_broken_o   = broken_q;
  assign held_o           = held_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_program_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) program_i |-> (state_q == FUSE_IDLE))
  else $error("fuse program command while busy");

  a_chain_command_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      readback_i || reload_i |-> (state_q == FUSE_IDLE) && loaded_q)
  else $error("fuse readback or reload command while busy");

  a_one_command :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) $onehot0(
      {program_i, readback_i, reload_i}
  ))
  else $error("more than one fuse command in a cycle");

  a_shadow_write_range :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      shadow_write |-> int'(shadow_waddr) < NUM_COLLARS)
  else $error("fuse shadow write of entry %0d", shadow_waddr);

  a_shadow_read_range :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      shadow_re |-> int'(shadow_raddr) < NUM_COLLARS)
  else $error("fuse shadow read of entry %0d", shadow_raddr);

  a_table_written_before_ready :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) table_we_o |-> !loaded_q)
  else $error("repair table written by the fuse unit after the load");

  a_one_otp_user :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) !(load_otp_req.req && prog_otp_req.req))
  else $error("reader and writer both request the OTP");

  a_loaded_stays :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) loaded_q |=> loaded_q)
  else $error("loaded flag fell");

  a_slot_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) prog_start |-> int'(next_slot_q) < SLOTS)
  else $error("record written past the last slot");

  // The update stages move only in a load or reload, never in a readback
  a_update_only_in_load :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      chain_update_o |-> (state_q == FUSE_CHAIN) || (state_q == FUSE_RELOAD))
  else $error("chain update outside a load or reload");

  a_held_kept_by_failed_check :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) check_failed |=> (held_q == (($past(
      held_q
  ) | $past(
      held_set
  )) & ~$past(
      held_clear
  ))) && broken_q)
  else $error("a failed chain check changed the held bits");

  a_held_falls_only_by_readback :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) !readback_done |=> ($past(
      held_q
  ) & ~held_q) == $past(
      held_clear & held_q
  ))
  else $error("held bit cleared without a readback or a result that lost it");

  a_broken_readback_clears_held :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      readback_done && chain_error && (held_set == '0) |=> (held_q == '0) && broken_q)
  else $error("held bits survive a broken chain");

  a_reload_shifts_applied :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      (state_q == FUSE_RELOAD) && chain_valid |-> chain_entry[CHAIN_W-1])
  else $error("reload shifted an entry with applied clear");

  a_reload_update_sets_applied :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      chain_update_o && (state_q == FUSE_RELOAD) |-> (&applied_set_o))
  else $error("reload updated the stages without setting the applied flags");

  a_held_only_by_readback :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      !readback_done && (held_set == '0) |=> (held_q & ~$past(
      held_q
  )) == '0)
  else $error("held bit set without a readback or a held result");

  a_mismatch_clears_held :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      readback_done && !chain_error && (held_set == '0) |=>
      ((held_q & mismatch_q) == '0))
  else $error("a mismatching collar is still marked held");

  // Collars without a repair register
  a_norepair_held_by_readback :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) !readback_done |=> ((held_q ^ $past(
      held_q
  )) & NO_REPAIR_COLLARS) == '0)
  else $error("held bit of a collar without repair changed outside a readback");

  a_norepair_held_follows_marker :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      readback_done |=> (held_q & NO_REPAIR_COLLARS) == ($past(
      chain_error
  ) ? '0 : NO_REPAIR_COLLARS))
  else $error("held bit of a collar without repair does not follow the readback marker");

  a_norepair_never_named :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      mismatch_flag_q |-> !NO_REPAIR_MASK[TABLE_AW'(first_q)])
  else $error("FUSE_CHAIN names collar %0d, which has no stage", $sampled(first_q));

  a_norepair_owes_no_record :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) prog_start |-> !NO_REPAIR_MASK[index_q])
  else $error("record programmed for collar %0d, which has no repair", $sampled(index_q));

  a_norepair_entry_not_loaded :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) table_we_o |-> !NO_REPAIR_MASK[table_waddr_o])
  else $error("power-up load wrote entry %0d, which has no repair", $sampled(table_waddr_o));
`endif

endmodule
