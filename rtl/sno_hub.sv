// ============================================================================
// sno_hub.sv : hub with access, router, scheduler, fuses and repair table
// ============================================================================

module sno_hub #(
    parameter sno_pkg::sno_cfg_t CFG = sno_pkg::SNO_CFG_DEFAULT,
    parameter type apb_req_t = sno_pkg::sno_apb_req_t,
    parameter type apb_rsp_t = sno_pkg::sno_apb_rsp_t,
    parameter type otp_req_t = sno_pkg::sno_otp_req_t,
    parameter type otp_rsp_t = sno_pkg::sno_otp_rsp_t,
    parameter type flit_t = sno_pkg::sno_flit_t,
    parameter type sb_down_t = sno_pkg::sno_sb_down_t,
    parameter type sb_up_t = sno_pkg::sno_sb_up_t,
    localparam int unsigned NUM_CTRL = int'(CFG.num_ctrl),
    localparam int unsigned NUM_COLLARS = int'(CFG.num_ctrl) * int'(CFG.collars_per_ctrl)
) (
    input  logic                       clk_i,
    input  logic                       rst_n_i,
    input  logic                       tck_i,
    input  logic                       trst_n_i,
    input  logic                       tms_i,
    input  logic                       tdi_i,
    output logic                       tdo_o,
    output logic                       tdo_en_o,
    input  apb_req_t                   apb_req_i,
    output apb_rsp_t                   apb_rsp_o,
    output otp_req_t                   otp_req_o,
    input  otp_rsp_t                   otp_rsp_i,
    input  logic                       por_run_i,
    output logic                       irq_o,
    output logic                       busy_o,
    output logic                       error_o,
    output logic                       repair_ready_o,
    output flit_t                      ring_o,
    input  flit_t                      ring_i,
    output sb_down_t [   NUM_CTRL-1:0] sb_down_o,
    input  logic     [   NUM_CTRL-1:0] sb_down_ready_i,
    input  sb_up_t   [   NUM_CTRL-1:0] sb_up_i,
    output logic     [   NUM_CTRL-1:0] sb_up_ready_o,
    output logic     [NUM_COLLARS-1:0] quiesce_req_o,
    input  logic     [NUM_COLLARS-1:0] quiesce_ack_i,
    output logic                       chain_o,
    input  logic                       chain_i,
    output logic                       chain_shift_o,
    output logic                       chain_update_o,
    output logic                       chain_capture_o
);

  import sno_pkg::*;

  localparam int unsigned TABLE_AW = (NUM_COLLARS > 1) ? clog2(NUM_COLLARS) : 1;
  localparam int unsigned CPC = int'(CFG.collars_per_ctrl);
  localparam int unsigned PAGE_W = REG_ADDR_W - 12;

  typedef enum logic [1:0] {
    ROUTE_IDLE = 2'd0,
    ROUTE_REGS = 2'd1,
    ROUTE_NET  = 2'd2,
    ROUTE_NONE = 2'd3
  } route_e;

  // ==========================================================================
  // Register access
  // ==========================================================================

  logic                        core_req_valid;
  sno_acc_req_t                core_req;
  logic                        core_req_ready;
  logic                        core_rsp_valid;
  sno_acc_rsp_t                core_rsp;
  sno_owner_e   [MAX_CTRL-1:0] lock_owner;
  logic         [MAX_CTRL-1:0] lock_forced;

  sno_access #(
      .CFG      (CFG),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .acc_req_t(sno_acc_req_t),
      .acc_rsp_t(sno_acc_rsp_t)
  ) u_access (
      .tck_i           (tck_i),
      .trst_n_i        (trst_n_i),
      .tms_i           (tms_i),
      .tdi_i           (tdi_i),
      .tdo_o           (tdo_o),
      .tdo_en_o        (tdo_en_o),
      .clk_i           (clk_i),
      .rst_n_i         (rst_n_i),
      .apb_req_i       (apb_req_i),
      .apb_rsp_o       (apb_rsp_o),
      .core_req_valid_o(core_req_valid),
      .core_req_o      (core_req),
      .core_req_ready_i(core_req_ready),
      .core_rsp_valid_i(core_rsp_valid),
      .core_rsp_i      (core_rsp),
      .owner_o         (lock_owner),
      .lock_forced_o   (lock_forced)
  );

  // Register accesses are checked against the locks inside the access unit.
  // The period timer reads them here, as an APB write of RUN_START would.
  logic [NUM_CTRL-1:0] lock_apb;

  always_comb begin
    for (int c = 0; c < int'(NUM_CTRL); c++) lock_apb[c] = lock_owner[c] == OWNER_APB;
  end

  // ==========================================================================
  // Request router
  // ==========================================================================

  route_e                    route_q;
  logic                      regs_valid;
  logic                      regs_rsp_valid;
  sno_acc_rsp_t              regs_rsp;
  logic                      net_valid_q;
  sno_net_req_t              net_req_q;
  logic                      net_ready;
  logic                      net_rsp_valid;
  sno_acc_rsp_t              net_rsp;
  logic                      none_rsp_q;
  logic         [PAGE_W-1:0] page;
  logic                      accept;

  assign page           = core_req.addr[REG_ADDR_W-1:12];
  assign core_req_ready = (route_q == ROUTE_IDLE);
  assign accept         = core_req_valid && core_req_ready;
  assign regs_valid     = accept && (page == '0);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      route_q     <= ROUTE_IDLE;
      net_valid_q <= 1'b0;
      net_req_q   <= '0;
      none_rsp_q  <= 1'b0;
    end else begin
      none_rsp_q <= 1'b0;
      if (net_valid_q && net_ready) net_valid_q <= 1'b0;

      unique case (route_q)
        ROUTE_IDLE: begin
          if (accept) begin
            if (page == '0) begin
              route_q <= ROUTE_REGS;
            end else if (int'(page) <= NUM_CTRL) begin
              route_q          <= ROUTE_NET;
              net_valid_q      <= 1'b1;
              net_req_q.node   <= CTRL_W'(page - 1'b1);
              net_req_q.offset <= {core_req.addr[11:2], 2'b00};
              net_req_q.write  <= core_req.write;
              net_req_q.wdata  <= core_req.wdata;
            end else begin
              route_q    <= ROUTE_NONE;
              none_rsp_q <= 1'b1;
            end
          end
        end

        ROUTE_REGS: if (regs_rsp_valid) route_q <= ROUTE_IDLE;

        ROUTE_NET: if (net_rsp_valid) route_q <= ROUTE_IDLE;

        default: route_q <= ROUTE_IDLE;
      endcase
    end
  end

  always_comb begin
    core_rsp_valid = 1'b0;
    core_rsp       = '0;
    unique case (route_q)
      ROUTE_REGS: begin
        core_rsp_valid = regs_rsp_valid;
        core_rsp       = regs_rsp;
      end
      ROUTE_NET: begin
        core_rsp_valid = net_rsp_valid;
        core_rsp       = net_rsp;
      end
      ROUTE_NONE: begin
        core_rsp_valid = none_rsp_q;
        core_rsp       = '{status: ST_DECODE, rdata: '0};
      end
      default: ;
    endcase
  end

  // ==========================================================================
  // Test network master
  // ==========================================================================

  logic [COUNT_W-1:0] net_retry_count;
  logic [COUNT_W-1:0] net_link_count;
  logic [COUNT_W-1:0] net_drop_count;
  logic               net_link_error;

  sno_net_master #(
      .CFG      (CFG),
      .flit_t   (flit_t),
      .net_req_t(sno_net_req_t),
      .net_rsp_t(sno_acc_rsp_t)
  ) u_net_master (
      .clk_i        (clk_i),
      .rst_n_i      (rst_n_i),
      .req_valid_i  (net_valid_q),
      .req_i        (net_req_q),
      .req_ready_o  (net_ready),
      .rsp_valid_o  (net_rsp_valid),
      .rsp_o        (net_rsp),
      .ring_o       (ring_o),
      .ring_i       (ring_i),
      .retry_count_o(net_retry_count),
      .link_count_o (net_link_count),
      .drop_count_o (net_drop_count),
      .link_error_o (net_link_error)
  );

  // ==========================================================================
  // Hub registers
  // ==========================================================================

  logic                          run_start;
  logic        [   NUM_CTRL-1:0] run_start_mask;
  logic                          run_start_infield;
  logic                          run_abort;
  logic        [   NUM_CTRL-1:0] run_abort_mask;
  logic        [   BUDGET_W-1:0] budget;
  logic        [           15:0] quiesce_timeout;
  logic        [           31:0] watchdog;
  logic        [   NUM_CTRL-1:0] running;
  logic        [   NUM_CTRL-1:0] run_done;
  logic        [   NUM_CTRL-1:0] run_error;
  logic        [   BUDGET_W-1:0] weight_sum;
  logic                          watchdog_event;
  logic                          run_done_event;
  logic                          run_error_event;
  logic                          regs_table_req;
  logic        [   TABLE_AW-1:0] regs_table_raddr;
  logic                          regs_table_gnt;
  logic                          regs_table_rvalid;
  sno_repair_t                   regs_table_rdata;
  logic                          fuse_program;
  logic                          fuse_readback;
  logic                          fuse_reload;
  sno_err_e                      fuse_error;
  logic                          fuse_busy;
  logic                          fuse_chain_busy;
  logic                          fuse_loaded;
  logic        [  GCOLLAR_W-1:0] chain_first;
  logic                          chain_mismatch;
  logic                          chain_broken;
  logic        [NUM_COLLARS-1:0] repair_held;
  logic        [    COUNT_W-1:0] fuse_warn;
  logic                          fuse_event;
  logic                          chain_event;
  logic        [   NUM_CTRL-1:0] period_mask;
  logic        [   PERIOD_W-1:0] period;
  logic                          period_restart;
  logic                          period_hold;
  logic        [   NUM_CTRL-1:0] period_start;
  logic        [    COUNT_W-1:0] period_started;
  logic        [    COUNT_W-1:0] period_skipped;
  logic                          period_skip_event;
  logic                          transp_fail_event;

  sno_hub_regs #(
      .CFG      (CFG),
      .acc_req_t(sno_acc_req_t),
      .acc_rsp_t(sno_acc_rsp_t),
      .HAS_FUSE (1'b1)
  ) u_regs (
      .clk_i              (clk_i),
      .rst_n_i            (rst_n_i),
      .req_valid_i        (regs_valid),
      .req_i              (core_req),
      .rsp_valid_o        (regs_rsp_valid),
      .rsp_o              (regs_rsp),
      .run_start_o        (run_start),
      .run_start_mask_o   (run_start_mask),
      .run_start_infield_o(run_start_infield),
      .run_abort_o        (run_abort),
      .run_abort_mask_o   (run_abort_mask),
      .budget_o           (budget),
      .quiesce_timeout_o  (quiesce_timeout),
      .watchdog_o         (watchdog),
      .running_i          (running),
      .done_i             (run_done),
      .error_i            (run_error),
      .weight_sum_i       (weight_sum),
      .watchdog_event_i   (watchdog_event),
      .run_done_event_i   (run_done_event),
      .run_error_event_i  (run_error_event),
      .retry_count_i      (net_retry_count),
      .link_count_i       (net_link_count),
      .drop_count_i       (net_drop_count),
      .link_error_i       (net_link_error),
      .lock_forced_i      (lock_forced),
      .table_req_o        (regs_table_req),
      .table_raddr_o      (regs_table_raddr),
      .table_gnt_i        (regs_table_gnt),
      .table_rvalid_i     (regs_table_rvalid),
      .table_rdata_i      (regs_table_rdata),
      .fuse_program_o     (fuse_program),
      .fuse_readback_o    (fuse_readback),
      .fuse_reload_o      (fuse_reload),
      .fuse_error_i       (fuse_error),
      .fuse_busy_i        (fuse_busy),
      .fuse_chain_busy_i  (fuse_chain_busy),
      .fuse_loaded_i      (fuse_loaded),
      .fuse_warn_i        (fuse_warn),
      .fuse_event_i       (fuse_event),
      .chain_event_i      (chain_event),
      .chain_first_i      (chain_first),
      .chain_mismatch_i   (chain_mismatch),
      .chain_broken_i     (chain_broken),
      .repair_held_i      (repair_held),
      .period_mask_o      (period_mask),
      .period_o           (period),
      .period_restart_o   (period_restart),
      .period_hold_o      (period_hold),
      .period_start_i     (period_start),
      .period_started_i   (period_started),
      .period_skipped_i   (period_skipped),
      .period_skip_event_i(period_skip_event),
      .transp_fail_event_i(transp_fail_event),
      .irq_o              (irq_o),
      .error_o            (error_o),
      .repair_ready_o     (repair_ready_o)
  );

  // ==========================================================================
  // Scheduler
  // ==========================================================================

  // The power-on run waits for the end of the power-up load, whatever its
  // outcome, not for every collar to hold its repair.
  logic                       sched_table_re;
  logic        [TABLE_AW-1:0] sched_table_raddr;
  sno_repair_t                sched_table_rdata;
  logic                       table_we;
  logic        [TABLE_AW-1:0] table_waddr;
  sno_repair_t                table_wdata;

  sno_sched #(
      .CFG      (CFG),
      .sb_down_t(sb_down_t),
      .sb_up_t  (sb_up_t)
  ) u_sched (
      .clk_i              (clk_i),
      .rst_n_i            (rst_n_i),
      .run_start_i        (run_start),
      .run_start_mask_i   (run_start_mask),
      .run_start_infield_i(run_start_infield),
      .run_abort_i        (run_abort),
      .run_abort_mask_i   (run_abort_mask),
      .budget_i           (budget),
      .quiesce_timeout_i  (quiesce_timeout),
      .watchdog_i         (watchdog),
      .por_run_i          (por_run_i),
      .repair_ready_i     (fuse_loaded),
      .period_i           (period),
      .period_restart_i   (period_restart),
      .period_mask_i      (period_mask),
      .period_hold_i      (period_hold),
      .lock_apb_i         (lock_apb),
      .period_start_o     (period_start),
      .period_started_o   (period_started),
      .period_skipped_o   (period_skipped),
      .period_skip_event_o(period_skip_event),
      .running_o          (running),
      .done_o             (run_done),
      .error_o            (run_error),
      .weight_sum_o       (weight_sum),
      .watchdog_event_o   (watchdog_event),
      .run_done_event_o   (run_done_event),
      .run_error_event_o  (run_error_event),
      .transp_fail_event_o(transp_fail_event),
      .sb_down_o          (sb_down_o),
      .sb_down_ready_i    (sb_down_ready_i),
      .sb_up_i            (sb_up_i),
      .sb_up_ready_o      (sb_up_ready_o),
      .quiesce_req_o      (quiesce_req_o),
      .quiesce_ack_i      (quiesce_ack_i),
      .table_re_o         (sched_table_re),
      .table_raddr_o      (sched_table_raddr),
      .table_rdata_i      (sched_table_rdata),
      .table_we_o         (table_we),
      .table_waddr_o      (table_waddr),
      .table_wdata_o      (table_wdata)
  );

  assign busy_o = (running != '0);

  // ==========================================================================
  // Held results
  // ==========================================================================

  // A ROM or CAM collar has no update stage, so its RESULT moves neither its
  // held bit nor its applied flag, whatever it carries.
  localparam logic [NUM_COLLARS-1:0] NO_REPAIR_COLLARS = NUM_COLLARS'(norepair_collars(CFG));

  // Only a RESULT with readback set, whose controller compared the update
  // stage with its entry, sets or clears the REPAIR_HELD bit of its collar. A
  // collar that was never read, such as one aborted before own_gnt, keeps the
  // bit it had. The events are registered before they reach the held bits and
  // the table flags, because the sideband arrives late in the cycle.
  logic [NUM_COLLARS-1:0] unread_result;
  logic [NUM_COLLARS-1:0] held_event;
  logic [NUM_COLLARS-1:0] held_lost;
  logic [NUM_COLLARS-1:0] applied_event;
  logic [NUM_COLLARS-1:0] held_event_q;
  logic [NUM_COLLARS-1:0] held_lost_q;
  logic [NUM_COLLARS-1:0] applied_event_q;

  always_comb begin
    unread_result = '0;
    held_event    = '0;
    held_lost     = '0;
    applied_event = '0;
    for (int c = 0; c < int'(NUM_CTRL); c++) begin
      for (int k = 0; k < CPC; k++) begin
        if (sb_up_i[c].valid && sb_up_ready_o[c] && (sb_up_i[c].kind == SB_RESULT)
            && (sb_up_i[c].collar == COLLAR_W'(k))) begin
          if (!sb_up_i[c].result.readback) begin
            unread_result[c*CPC+k] = 1'b1;
          end else if (sb_up_i[c].result.held) begin
            held_event[c*CPC+k] = 1'b1;
            applied_event[c*CPC+k] = !sb_up_i[c].result.transparent
                                     && ((sb_up_i[c].result.verdict == VERDICT_ABORTED)
                                         || sb_up_i[c].result.diagnostic);
          end else begin
            held_lost[c*CPC+k] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      held_event_q    <= '0;
      held_lost_q     <= '0;
      applied_event_q <= '0;
    end else begin
      held_event_q    <= held_event & ~NO_REPAIR_COLLARS;
      held_lost_q     <= held_lost & ~NO_REPAIR_COLLARS;
      applied_event_q <= applied_event & ~NO_REPAIR_COLLARS;
    end
  end

  // ==========================================================================
  // Repair table
  // ==========================================================================

  logic                          fuse_table_req;
  logic        [   TABLE_AW-1:0] fuse_table_raddr;
  logic                          fuse_table_gnt;
  logic                          fuse_table_rvalid;
  sno_repair_t                   fuse_table_rdata;
  logic                          fuse_table_we;
  logic        [   TABLE_AW-1:0] fuse_table_waddr;
  sno_repair_t                   fuse_table_wdata;
  logic        [NUM_COLLARS-1:0] fuse_applied_set;

  sno_repair_table #(
      .CFG(CFG)
  ) u_table (
      .clk_i        (clk_i),
      .rst_n_i      (rst_n_i),
      .sched_re_i   (sched_table_re),
      .sched_raddr_i(sched_table_raddr),
      .sched_rdata_o(sched_table_rdata),
      .regs_req_i   (regs_table_req),
      .regs_raddr_i (regs_table_raddr),
      .regs_gnt_o   (regs_table_gnt),
      .regs_rvalid_o(regs_table_rvalid),
      .regs_rdata_o (regs_table_rdata),
      .fuse_req_i   (fuse_table_req),
      .fuse_raddr_i (fuse_table_raddr),
      .fuse_gnt_o   (fuse_table_gnt),
      .fuse_rvalid_o(fuse_table_rvalid),
      .fuse_rdata_o (fuse_table_rdata),
      .we_i         (table_we),
      .waddr_i      (table_waddr),
      .wdata_i      (table_wdata),
      .fuse_we_i    (fuse_table_we),
      .fuse_waddr_i (fuse_table_waddr),
      .fuse_wdata_i (fuse_table_wdata),
      .applied_set_i(applied_event_q | fuse_applied_set)
  );

  // ==========================================================================
  // Fuse controller
  // ==========================================================================

  sno_fuse #(
      .CFG      (CFG),
      .otp_req_t(otp_req_t),
      .otp_rsp_t(otp_rsp_t)
  ) u_fuse (
      .clk_i           (clk_i),
      .rst_n_i         (rst_n_i),
      .otp_req_o       (otp_req_o),
      .otp_rsp_i       (otp_rsp_i),
      .chain_o         (chain_o),
      .chain_i         (chain_i),
      .chain_shift_o   (chain_shift_o),
      .chain_update_o  (chain_update_o),
      .chain_capture_o (chain_capture_o),
      .table_req_o     (fuse_table_req),
      .table_raddr_o   (fuse_table_raddr),
      .table_gnt_i     (fuse_table_gnt),
      .table_rvalid_i  (fuse_table_rvalid),
      .table_rdata_i   (fuse_table_rdata),
      .table_we_o      (fuse_table_we),
      .table_waddr_o   (fuse_table_waddr),
      .table_wdata_o   (fuse_table_wdata),
      .applied_set_o   (fuse_applied_set),
      .program_i       (fuse_program),
      .readback_i      (fuse_readback),
      .reload_i        (fuse_reload),
      .error_o         (fuse_error),
      .busy_o          (fuse_busy),
      .chain_busy_o    (fuse_chain_busy),
      .loaded_o        (fuse_loaded),
      .warn_count_o    (fuse_warn),
      .fuse_event_o    (fuse_event),
      .chain_event_o   (chain_event),
      .chain_first_o   (chain_first),
      .chain_mismatch_o(chain_mismatch),
      .chain_broken_o  (chain_broken),
      .held_set_i      (held_event_q),
      .held_clear_i    (held_lost_q),
      .held_o          (repair_held)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_one_response :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      core_rsp_valid |=> (route_q == ROUTE_IDLE))
  else $error("router still busy after its response");

  a_regs_response_owed :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      regs_rsp_valid |-> (route_q == ROUTE_REGS))
  else $error("register response without a routed request");

  a_net_response_owed :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) net_rsp_valid |-> (route_q == ROUTE_NET))
  else $error("network response without a routed request");

  a_net_hold :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      net_valid_q && !net_ready |=> net_valid_q && $stable(
      net_req_q
  ))
  else $error("network request changed before it was taken");

  a_ready_is_all_held :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) repair_ready_o == (&repair_held))
  else $error("repair_ready_o differs from the AND of the held bits");

  a_chain_still_while_running :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      (running != '0) |-> !chain_shift_o && !chain_update_o && !chain_capture_o)
  else $error("repair chain moved while a controller runs");

  a_unread_result_keeps_held :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      unread_result != '0 |=> ##1 ((repair_held ^ $past(
      repair_held
  )) & $past(
      unread_result, 2
  )) == '0)
  else $error("RESULT without a read-back changed a REPAIR_HELD bit");

  a_held_events_read_back :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      ((held_event | held_lost | applied_event) & unread_result) == '0)
  else $error("held or applied event from a RESULT without a read-back");

  // No readback runs while a controller sends results, so the REPAIR_HELD
  // bit of a ROM or CAM collar holds across its RESULT.
  logic [NUM_COLLARS-1:0] norepair_result;

  always_comb begin
    norepair_result = '0;
    for (int c = 0; c < int'(NUM_CTRL); c++) begin
      for (int k = 0; k < CPC; k++) begin
        norepair_result[c*CPC+k] = NO_REPAIR_COLLARS[c*CPC+k] && sb_up_i[c].valid && sb_up_ready_o[c] &&
            (sb_up_i[c].kind == SB_RESULT) && (sb_up_i[c].collar == COLLAR_W'(k));
      end
    end
  end

  a_norepair_result_keeps_held :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      norepair_result != '0 |=> ##1 ((repair_held ^ $past(
      repair_held
  )) & $past(
      norepair_result, 2
  )) == '0)
  else $error("RESULT of a collar without repair changed its REPAIR_HELD bit");

  a_period_start_locked :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) (period_start & ~lock_apb) == '0)
  else $error("period run started on a controller APB does not own");

  a_held_result_applied :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      held_event_q != '0 |=> (repair_held & $past(
      held_event_q
  )) == $past(
      held_event_q
  ))
  else $error("held result did not set its REPAIR_HELD bit");
`endif

endmodule
