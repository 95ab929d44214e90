// ============================================================================
// tb_sched.sv : scheduler, hub registers and repair table testbench
// ============================================================================

module tb_sched;

  import sno_pkg::*;
  import tb_sched_pkg::*;

  localparam int unsigned TABLE_AW = clog2(TB_COLLARS);
  localparam int unsigned CYCLE_LIMIT = 3_000_000;
  localparam int unsigned NEVER = 32'hFFFF_FFFF;

  // Every failed check goes through here, so the closing line can count them
  int unsigned failures = 0;

  function automatic void fail(string text);
    failures++;
    $error("%s", text);
    if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failure");
  endfunction

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic por_run = 1'b0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "FAIL: cycle limit of %0d reached", CYCLE_LIMIT);
  end

  // ==========================================================================
  // Scheduler, hub registers and repair table
  // ==========================================================================

  tb_sched_if #(.NUM_CTRL(TB_CTRL)) sb (.clk(clk));

  logic                          reg_valid = 1'b0;
  sno_acc_req_t                  reg_req = '0;
  logic                          reg_rsp_valid;
  sno_acc_rsp_t                  reg_rsp;
  logic                          run_start;
  logic         [   TB_CTRL-1:0] run_start_mask;
  logic                          run_abort;
  logic         [   TB_CTRL-1:0] run_abort_mask;
  logic         [  BUDGET_W-1:0] budget;
  logic         [          15:0] quiesce_timeout;
  logic         [          31:0] watchdog;
  logic         [   TB_CTRL-1:0] running;
  logic         [   TB_CTRL-1:0] run_done;
  logic         [   TB_CTRL-1:0] run_error;
  logic         [  BUDGET_W-1:0] weight_sum;
  logic                          watchdog_event;
  logic                          run_done_event;
  logic                          run_error_event;
  logic                          regs_table_req;
  logic         [  TABLE_AW-1:0] regs_table_raddr;
  logic                          regs_table_gnt;
  logic                          regs_table_rvalid;
  sno_repair_t                   regs_table_rdata;
  logic                          sched_table_re;
  logic         [  TABLE_AW-1:0] sched_table_raddr;
  sno_repair_t                   sched_table_rdata;
  logic                          table_we;
  logic         [  TABLE_AW-1:0] table_waddr;
  sno_repair_t                   table_wdata;
  logic         [TB_COLLARS-1:0] quiesce_req;
  logic         [TB_COLLARS-1:0] quiesce_ack;
  logic                          irq;
  logic                          error;
  logic                          repair_ready;
  logic                          run_start_infield;
  logic         [   TB_CTRL-1:0] period_mask;
  logic         [  PERIOD_W-1:0] period;
  logic                          period_restart;
  logic                          period_hold;
  logic         [   TB_CTRL-1:0] period_start;
  logic         [   COUNT_W-1:0] period_started;
  logic         [   COUNT_W-1:0] period_skipped;
  logic                          period_skip_event;
  logic                          transp_fail_event;

  // Fuse status and lock owners, which the hub would supply
  logic                          fuse_loaded = 1'b1;
  logic                          fuse_busy = 1'b0;
  logic         [   TB_CTRL-1:0] lock_apb = '1;

  sno_hub_regs #(
      .CFG(TB_CFG)
  ) u_regs (
      .clk_i              (clk),
      .rst_n_i            (rst_n),
      .req_valid_i        (reg_valid),
      .req_i              (reg_req),
      .rsp_valid_o        (reg_rsp_valid),
      .rsp_o              (reg_rsp),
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
      .retry_count_i      ('0),
      .link_count_i       ('0),
      .drop_count_i       ('0),
      .link_error_i       (1'b0),
      .lock_forced_i      ('0),
      .table_req_o        (regs_table_req),
      .table_raddr_o      (regs_table_raddr),
      .table_gnt_i        (regs_table_gnt),
      .table_rvalid_i     (regs_table_rvalid),
      .table_rdata_i      (regs_table_rdata),
      .fuse_busy_i        (fuse_busy),
      .fuse_loaded_i      (fuse_loaded),
      .period_mask_o      (period_mask),
      .period_o           (period),
      .period_restart_o   (period_restart),
      .period_hold_o      (period_hold),
      .period_start_i     (period_start),
      .period_started_i   (period_started),
      .period_skipped_i   (period_skipped),
      .period_skip_event_i(period_skip_event),
      .transp_fail_event_i(transp_fail_event),
      .irq_o              (irq),
      .error_o            (error),
      .repair_ready_o     (repair_ready)
  );

  sno_sched #(
      .CFG(TB_CFG)
  ) u_sched (
      .clk_i              (clk),
      .rst_n_i            (rst_n),
      .run_start_i        (run_start),
      .run_start_mask_i   (run_start_mask),
      .run_start_infield_i(run_start_infield),
      .run_abort_i        (run_abort),
      .run_abort_mask_i   (run_abort_mask),
      .budget_i           (budget),
      .quiesce_timeout_i  (quiesce_timeout),
      .watchdog_i         (watchdog),
      .por_run_i          (por_run),
      .repair_ready_i     (repair_ready),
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
      .sb_down_o          (sb.sb_down),
      .sb_down_ready_i    (sb.sb_down_ready),
      .sb_up_i            (sb.sb_up),
      .sb_up_ready_o      (sb.sb_up_ready),
      .quiesce_req_o      (quiesce_req),
      .quiesce_ack_i      (quiesce_ack),
      .table_re_o         (sched_table_re),
      .table_raddr_o      (sched_table_raddr),
      .table_rdata_i      (sched_table_rdata),
      .table_we_o         (table_we),
      .table_waddr_o      (table_waddr),
      .table_wdata_o      (table_wdata)
  );

  sno_repair_table #(
      .CFG(TB_CFG)
  ) u_table (
      .clk_i        (clk),
      .rst_n_i      (rst_n),
      .sched_re_i   (sched_table_re),
      .sched_raddr_i(sched_table_raddr),
      .sched_rdata_o(sched_table_rdata),
      .regs_req_i   (regs_table_req),
      .regs_raddr_i (regs_table_raddr),
      .regs_gnt_o   (regs_table_gnt),
      .regs_rvalid_o(regs_table_rvalid),
      .regs_rdata_o (regs_table_rdata),
      .we_i         (table_we),
      .waddr_i      (table_waddr),
      .wdata_i      (table_wdata),
      .applied_set_i('0)
  );

  // ==========================================================================
  // Functional clients
  // ==========================================================================

  // Acknowledge after ack_delay cycles, or never. Once acknowledged, drop it
  // after drop_after cycles (0 keeps it) for drop_length cycles (NEVER keeps
  // it low).
  int unsigned ack_delay   [TB_COLLARS];
  bit          ack_never   [TB_COLLARS];
  int unsigned drop_after  [TB_COLLARS];
  int unsigned drop_length [TB_COLLARS];
  int unsigned client_phase[TB_COLLARS];
  int unsigned client_count[TB_COLLARS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiesce_ack <= '0;
      for (int g = 0; g < TB_COLLARS; g++) begin
        client_phase[g] = 0;
        client_count[g] = 0;
      end
    end else begin
      for (int g = 0; g < TB_COLLARS; g++) begin
        if (!quiesce_req[g]) begin
          quiesce_ack[g] <= 1'b0;
          client_phase[g] = 0;
        end else begin
          client_count[g]++;
          unique case (client_phase[g])
            0: begin
              client_count[g] = 0;
              client_phase[g] = ack_never[g] ? 9 : 1;
            end
            1: begin
              if (client_count[g] >= ack_delay[g]) begin
                quiesce_ack[g] <= 1'b1;
                client_phase[g] = 2;
                client_count[g] = 0;
              end
            end
            2: begin
              if (drop_after[g] != 0 && client_count[g] >= drop_after[g]) begin
                quiesce_ack[g] <= 1'b0;
                client_phase[g] = 3;
                client_count[g] = 0;
              end
            end
            3: begin
              if (drop_length[g] != NEVER && client_count[g] >= drop_length[g]) begin
                quiesce_ack[g] <= 1'b1;
                client_phase[g] = 4;
              end
            end
            default: ;
          endcase
        end
      end
    end
  end

  task automatic clients_default(int unsigned delay);
    for (int g = 0; g < TB_COLLARS; g++) begin
      ack_delay[g]   = delay;
      ack_never[g]   = 0;
      drop_after[g]  = 0;
      drop_length[g] = 0;
    end
  endtask

  // ==========================================================================
  // Stub controllers
  // ==========================================================================

  sched_ctrl_stub stub[TB_CTRL];
  int unsigned    sessions_done[TB_CTRL];
  int unsigned    sessions_launched[TB_CTRL];

  initial begin
    sb.sb_up         = '0;
    sb.sb_down_ready = '0;
    for (int c = 0; c < TB_CTRL; c++) begin
      stub[c] = new(sb, c);
      sessions_done[c] = 0;
      sessions_launched[c] = 0;
    end
    for (int c = 0; c < TB_CTRL; c++) begin
      automatic int unsigned index = c;
      fork
        stub[index].receive();
      join_none
    end
  end

  task automatic launch(int unsigned ctrl);
    sessions_launched[ctrl]++;
    fork
      begin
        stub[ctrl].session();
        sessions_done[ctrl]++;
      end
    join_none
  endtask

  // ==========================================================================
  // Checker
  // ==========================================================================

  typedef struct {
    int unsigned ctrl;
    int unsigned collar;
    bit          served;
  } admission_t;

  admission_t                   queue        [         $];
  bit                           admit_open   [   TB_CTRL];
  int unsigned                  admit_collar [   TB_CTRL];
  bit                           expect_budget[   TB_CTRL];
  bit                           grant_open   [   TB_CTRL];
  int unsigned                  grant_collar [   TB_CTRL];
  bit                           abort_mark   [   TB_CTRL];
  bit                           abort_sent   [   TB_CTRL];
  bit                           down_seen    [   TB_CTRL];
  sno_repair_t                  model_table  [TB_COLLARS];
  sno_repair_t                  write_owed   [int unsigned];
  logic        [TB_COLLARS-1:0] quiesce_prev;
  int unsigned                  max_quiesced;
  int unsigned cross_grant, cross_result;
  int unsigned quiesce_rise[TB_COLLARS];
  int unsigned quiesce_length[TB_COLLARS];
  int unsigned deny_count[sno_err_e];
  int unsigned ack_fall[TB_COLLARS];
  int unsigned start_count[TB_CTRL];
  int unsigned collar_abort_delay;
  logic [TB_COLLARS-1:0] ack_prev;

  function automatic void checker_clear();
    for (int c = 0; c < TB_CTRL; c++) start_count[c] = 0;
    queue.delete();
    write_owed.delete();
    deny_count.delete();
    for (int c = 0; c < TB_CTRL; c++) begin
      admit_open[c]    = 0;
      expect_budget[c] = 0;
      grant_open[c]    = 0;
      abort_mark[c]    = 0;
      abort_sent[c]    = 0;
      down_seen[c]     = 0;
    end
    for (int g = 0; g < TB_COLLARS; g++) begin
      model_table[g]    = '0;
      quiesce_rise[g]   = 0;
      quiesce_length[g] = 0;
    end
    quiesce_prev       = '0;
    ack_prev           = '0;
    max_quiesced       = 0;
    collar_abort_delay = 0;
  endfunction

  function automatic void queue_served(int unsigned ctrl, int unsigned collar);
    int position;
    position = -1;
    foreach (queue[i]) begin
      if (queue[i].ctrl == ctrl && queue[i].collar == collar && !queue[i].served) begin
        position = i;
        break;
      end
    end
    if (position < 0) begin
      fail($sformatf("quiesce of ctrl %0d collar %0d without a queued admission", ctrl, collar));
      return;
    end
    for (int i = 0; i < position; i++) begin
      if (!queue[i].served && !abort_mark[queue[i].ctrl]) begin
        fail($sformatf(
             "ctrl %0d collar %0d served ahead of older ctrl %0d collar %0d",
             ctrl,
             collar,
             queue[i].ctrl,
             queue[i].collar
             ));
      end
    end
    queue[position].served = 1;
  endfunction

  function automatic void queue_drop(int unsigned ctrl);
    for (int i = queue.size() - 1; i >= 0; i--) begin
      if (queue[i].ctrl == ctrl) queue.delete(i);
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      int unsigned  quiesced_weight;
      int unsigned  quiesced;
      sno_sb_down_t down;
      sno_sb_up_t   up;
      int unsigned  g;

      // Abort commands
      for (int c = 0; c < TB_CTRL; c++) begin
        if ((run_abort && run_abort_mask[c] && running[c]) || (watchdog_event && running[c])) begin
          abort_mark[c] = 1;
        end
      end

      // Budget and quiesce
      quiesced_weight = 0;
      quiesced        = 0;
      for (int i = 0; i < TB_COLLARS; i++) begin
        if (quiesce_req[i]) begin
          quiesced_weight += collar_weight(i / TB_CPC, i % TB_CPC);
          quiesced++;
        end
        if (quiesce_req[i] && !quiesce_prev[i]) begin
          quiesce_rise[i] = int'(cycle);
          queue_served(i / TB_CPC, i % TB_CPC);
        end
        if (!quiesce_req[i] && quiesce_prev[i]) quiesce_length[i] = int'(cycle) - quiesce_rise[i];
      end
      quiesce_prev = quiesce_req;
      for (int i = 0; i < TB_COLLARS; i++) begin
        if (quiesce_req[i] && ack_prev[i] && !quiesce_ack[i]) ack_fall[i] = int'(cycle);
      end
      ack_prev = quiesce_ack;
      if (quiesced > max_quiesced) max_quiesced = quiesced;
      if (quiesced_weight > int'(budget)) begin
        fail($sformatf("quiesced weight %0d above budget %0d", quiesced_weight, budget));
      end
      if (weight_sum > budget)
        fail($sformatf("WEIGHT_SUM %0d above budget %0d", weight_sum, budget));

      for (int c = 0; c < TB_CTRL; c++) begin
        // Hub to controller, checked when a message first shows. A message
        // seen here was loaded before any handshake of this edge.
        down = sb.sb_down[c];
        if (down.valid && !down_seen[c]) begin
          g = c * TB_CPC + int'(down.collar);
          unique case (down.kind)
            SB_START: begin
              abort_mark[c] = 0;
              abort_sent[c] = 0;
            end
            SB_ABORT: ;
            SB_GRANT, SB_DENY: begin
              if (!admit_open[c] || admit_collar[c] != int'(down.collar)) begin
                fail($sformatf(
                     "hub answered ctrl %0d collar %0d without an admission", c, down.collar));
              end
              admit_open[c] = 0;
              if (down.kind == SB_GRANT) begin
                if (expect_budget[c]) fail($sformatf("collar above the budget granted"));
                if (down.repair != model_table[g]) begin
                  fail($sformatf(
                       "GRANT of ctrl %0d collar %0d carries a stale repair entry", c, down.collar
                       ));
                end
                grant_open[c]   = 1;
                grant_collar[c] = down.collar;
              end else begin
                if (!deny_count.exists(down.reason)) deny_count[down.reason] = 0;
                deny_count[down.reason]++;
                unique case (down.reason)
                  ERR_BUDGET:
                  if (!expect_budget[c]) fail($sformatf("DENY BUDGET of a collar that fits"));
                  ERR_ABORTED: if (!abort_mark[c]) fail($sformatf("DENY ABORTED without an abort"));
                  ERR_QUIESCE_TIMEOUT:
                  if (expect_budget[c]) fail($sformatf("oversized collar quiesced"));
                  default: fail($sformatf("DENY with reason %s", down.reason.name()));
                endcase
                if (expect_budget[c] && down.reason == ERR_QUIESCE_TIMEOUT) begin
                  fail($sformatf("oversized collar denied with the wrong reason"));
                end
              end
            end
            default: begin
              if (!grant_open[c] || grant_collar[c] != int'(down.collar)) begin
                fail($sformatf(
                     "%s to ctrl %0d collar %0d, which holds no open grant",
                     down.kind.name(),
                     c,
                     down.collar
                     ));
              end
              if (down.kind == SB_ABORT_COLLAR && down.reason != ERR_QUIESCE_TIMEOUT) begin
                fail($sformatf("ABORT_COLLAR with reason %s", down.reason.name()));
              end
              if (down.kind == SB_ABORT_COLLAR) begin
                collar_abort_delay = int'(cycle) - ack_fall[g];
                if (collar_abort_delay < int'(quiesce_timeout)) begin
                  fail($sformatf(
                       "ABORT_COLLAR %0d cycles after the acknowledge fell, timeout %0d",
                       collar_abort_delay,
                       quiesce_timeout
                       ));
                end
              end
            end
          endcase
          if (grant_open[c] && !quiesce_req[c*TB_CPC+grant_collar[c]]) begin
            fail($sformatf("ctrl %0d granted without quiesce", c));
          end
        end
        if (down.valid && sb.sb_down_ready[c] && down.kind == SB_ABORT) abort_sent[c] = 1;
        if (down.valid && sb.sb_down_ready[c] && down.kind == SB_GRANT && abort_mark[c]) begin
          cross_grant++;
        end
        if (down.valid && sb.sb_down_ready[c] && down.kind == SB_START) begin
          queue_drop(c);
          start_count[c]++;
        end
        down_seen[c] = down.valid && !sb.sb_down_ready[c];

        // Controller to hub
        up = sb.sb_up[c];
        if (up.valid && sb.sb_up_ready[c]) begin
          g = c * TB_CPC + int'(up.collar);
          unique case (up.kind)
            SB_ADMIT: begin
              if (admit_open[c] || grant_open[c])
                fail($sformatf("stub %0d opened a second exchange", c));
              admit_open[c]    = 1;
              admit_collar[c]  = up.collar;
              expect_budget[c] = collar_weight(c, up.collar) > int'(budget);
              if (!expect_budget[c] && !abort_mark[c]) queue.push_back('{c, up.collar, 0});
            end
            SB_RESULT: begin
              if (!grant_open[c] || grant_collar[c] != int'(up.collar)) begin
                fail($sformatf("stub %0d sent a RESULT without a grant", c));
              end
              if (abort_mark[c] && !abort_sent[c]) cross_result++;
              grant_open[c] = 0;
              if (up.result.verdict inside {VERDICT_PASS, VERDICT_FAIL}
                  && !up.result.diagnostic && !up.result.transparent) begin
                model_table[g] = up.result.repair;
                write_owed[g]  = up.result.repair;
              end
            end
            default: ;
          endcase
        end
      end

      // Repair table writes
      if (table_we) begin
        if (!write_owed.exists(int'(table_waddr))) begin
          fail($sformatf("repair table write of entry %0d that no result asked for", table_waddr));
        end else begin
          if (table_wdata != write_owed[int'(table_waddr)]) begin
            fail($sformatf("repair table entry %0d written with wrong data", table_waddr));
          end
          write_owed.delete(int'(table_waddr));
        end
      end
    end
  end

  // ==========================================================================
  // Run model
  // ==========================================================================

  // A run is the set of controllers started in one cycle, by RUN_START, a
  // period or the power-on run. A controller started again leaves its run,
  // and the run is over at the DONE that leaves none of it running.
  // RUN_DONE must follow every such DONE by the latency of the first one.
  typedef struct {
    longint unsigned    cycle;
    logic [TB_CTRL-1:0] members;
    logic [TB_CTRL-1:0] restarted;
  } run_end_t;

  int unsigned                   run_of            [TB_CTRL];
  logic            [TB_CTRL-1:0] member_running;
  int unsigned                   run_next;
  bit                            por_owed;
  run_end_t                      run_ends          [      $];
  longint unsigned               done_events       [      $];
  int                            done_latency = -1;
  int unsigned                   restart_hits = 0;

  function automatic void run_model_clear(bit strap);
    for (int c = 0; c < TB_CTRL; c++) run_of[c] = 0;
    member_running = '0;
    run_next       = 0;
    por_owed       = strap;
    run_ends.delete();
    done_events.delete();
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      logic        [TB_CTRL-1:0] started;
      logic        [TB_CTRL-1:0] finished;
      logic        [TB_CTRL-1:0] members;
      logic        [TB_CTRL-1:0] left;
      int unsigned               old_run  [TB_CTRL];
      run_end_t                  ended;
      bit                        over;

      // Starts and DONEs of this edge
      started = period_start;
      if (run_start) started |= run_start_mask;
      // The power-on run has no command, so it is taken from running, which
      // shows it one cycle late. No DONE can come before it.
      if (por_owed && running != '0) begin
        started |= running;
        por_owed = 0;
      end
      finished = '0;
      for (int c = 0; c < TB_CTRL; c++) begin
        if (sb.sb_up[c].valid && sb.sb_up_ready[c] && sb.sb_up[c].kind == SB_DONE
            && member_running[c]) begin
          finished[c] = 1'b1;
        end
      end

      // Membership
      for (int c = 0; c < TB_CTRL; c++) old_run[c] = run_of[c];
      member_running &= ~finished;
      if (started != '0) begin
        run_next++;
        for (int c = 0; c < TB_CTRL; c++) begin
          if (started[c]) begin
            if (member_running[c]) fail($sformatf("ctrl %0d started while it runs", c));
            run_of[c]         = run_next;
            member_running[c] = 1'b1;
          end
        end
      end

      // Runs ended by this edge
      ended.cycle     = cycle;
      ended.members   = '0;
      ended.restarted = '0;
      for (int c = 0; c < TB_CTRL; c++) begin
        if (finished[c]) begin
          members = '0;
          left    = '0;
          over    = 1;
          for (int d = 0; d < TB_CTRL; d++) begin
            if (old_run[d] == old_run[c]) begin
              members[d] = 1'b1;
              if (started[d]) left[d] = 1'b1;
              else if (member_running[d]) over = 0;
            end
          end
          if (over) begin
            ended.members |= members;
            ended.restarted |= left;
          end
        end
      end
      if (ended.members != '0) begin
        run_ends.push_back(ended);
        if (ended.restarted != '0) restart_hits++;
      end

      // RUN_DONE against the ended runs
      while (run_ends.size() != 0
             && run_ends[0].cycle + longint'(done_latency < 0 ? 2 : done_latency) < cycle) begin
        fail($sformatf(
             "RUN_DONE missing: last DONE of run %b taken at cycle %0d, %b started again then",
             run_ends[0].members,
             run_ends[0].cycle,
             run_ends[0].restarted
             ));
        void'(run_ends.pop_front());
      end
      if (run_done_event) begin
        done_events.push_back(cycle);
        if (done_latency < 0 && run_ends.size() != 0) begin
          done_latency = int'(cycle - run_ends[0].cycle);
          $display("RUN_DONE follows the last DONE by %0d cycles", done_latency);
        end
        if (run_ends.size() != 0 && run_ends[0].cycle + longint'(done_latency) == cycle) begin
          void'(run_ends.pop_front());
        end else begin
          fail($sformatf(
               "RUN_DONE at cycle %0d, but no run ended %0d cycles before", cycle, done_latency));
        end
      end
    end
  end

  // ==========================================================================
  // Period timer observer
  // ==========================================================================

  // Every expiry moves PERIOD_STARTED or PERIOD_SKIPPED by exactly one. The
  // cycle it shows in and its kind are kept for the scenarios. While a
  // scenario forces a counter, the observer only follows it.
  typedef struct {
    longint unsigned cycle;
    bit              started;
  } expiry_t;

  expiry_t               expiries            [$];
  logic    [COUNT_W-1:0] started_seen;
  logic    [COUNT_W-1:0] skipped_seen;
  bit                    counters_forced = 0;

  function automatic void expiry_clear();
    expiries.delete();
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_seen <= '0;
      skipped_seen <= '0;
    end else begin
      bit started_step;
      bit skipped_step;
      started_step = period_started != started_seen;
      skipped_step = period_skipped != skipped_seen;
      if (!counters_forced && (started_step || skipped_step)) begin
        if (started_step && skipped_step) fail("PERIOD_STARTED and PERIOD_SKIPPED moved together");
        if (started_step && period_started != started_seen + 1'b1) begin
          fail($sformatf("PERIOD_STARTED went from %0d to %0d", started_seen, period_started));
        end
        if (skipped_step && period_skipped != skipped_seen + 1'b1) begin
          fail($sformatf("PERIOD_SKIPPED went from %0d to %0d", skipped_seen, period_skipped));
        end
        expiries.push_back('{cycle, started_step});
      end
      started_seen <= period_started;
      skipped_seen <= period_skipped;
    end
  end

  // ==========================================================================
  // Register access
  // ==========================================================================

  // The access is executed on the clock edge at which the observers read
  // cycle as access_cycle. A nonzero when holds it back until that edge is
  // the one at cycle == when.
  longint unsigned access_cycle = 0;

  task automatic reg_access(bit write, logic [11:0] offset, logic [31:0] wdata,
                            output sno_status_e status, output logic [31:0] rdata,
                            input longint unsigned when = 0);
    @(negedge clk);
    if (when != 0 && cycle > when) fail($sformatf("access planned for cycle %0d is late", when));
    while (cycle < when) @(negedge clk);
    access_cycle   = cycle;
    reg_valid      = 1'b1;
    reg_req.addr   = REG_ADDR_W'(offset);
    reg_req.write  = write;
    reg_req.wdata  = wdata;
    reg_req.source = SRC_APB;
    @(negedge clk);
    reg_valid = 1'b0;
    while (!reg_rsp_valid) @(negedge clk);
    status = reg_rsp.status;
    rdata  = reg_rsp.rdata;
  endtask

  task automatic reg_write(logic [11:0] offset, logic [31:0] wdata, sno_status_e expect_status);
    sno_status_e status;
    logic [31:0] rdata;
    reg_access(1'b1, offset, wdata, status, rdata);
    if (status != expect_status) begin
      fail($sformatf(
           "write 0x%03h: status %s, expected %s", offset, status.name(), expect_status.name()));
    end
  endtask

  task automatic reg_read(logic [11:0] offset, output logic [31:0] rdata);
    sno_status_e status;
    reg_access(1'b0, offset, '0, status, rdata);
    if (status != ST_OK) fail($sformatf("read 0x%03h: status %s", offset, status.name()));
  endtask

  task automatic reg_expect(logic [11:0] offset, logic [31:0] value, logic [31:0] mask);
    logic [31:0] rdata;
    reg_read(offset, rdata);
    if ((rdata & mask) != (value & mask)) begin
      fail($sformatf(
           "read 0x%03h: 0x%08h, expected 0x%08h under mask 0x%08h", offset, rdata, value, mask));
    end
  endtask

  // ==========================================================================
  // Scenario helpers
  // ==========================================================================

  task automatic reset_dut(bit strap);
    @(negedge clk);
    rst_n   = 1'b0;
    por_run = strap;
    clients_default(2);
    for (int c = 0; c < TB_CTRL; c++) begin
      stub[c].clear();
      stub[c].collars.delete();
      stub[c].ready_percent      = 70;
      stub[c].gap_max            = 3;
      stub[c].test_min           = 5;
      stub[c].test_max           = 40;
      stub[c].diagnostic_percent = 10;
      stub[c].transparent        = 0;
      stub[c].verdict            = VERDICT_NONE;
      stub[c].hold_done          = 0;
      sessions_done[c]           = 0;
      sessions_launched[c]       = 0;
    end
    fuse_loaded = 1'b1;
    fuse_busy   = 1'b0;
    lock_apb    = '1;
    expiry_clear();
    checker_clear();
    run_model_clear(strap);
    cross_grant  = 0;
    cross_result = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  task automatic plan(int unsigned ctrl, int unsigned collars[$]);
    stub[ctrl].collars = collars;
  endtask

  task automatic start_run(logic [TB_CTRL-1:0] mask);
    for (int c = 0; c < TB_CTRL; c++) if (mask[c]) launch(c);
    reg_write(HUB_RUN_START, 32'(mask), ST_OK);
  endtask

  task automatic wait_sessions(logic [TB_CTRL-1:0] mask, int unsigned limit);
    int unsigned waited;
    bit          all;
    waited = 0;
    forever begin
      all = 1;
      for (int c = 0; c < TB_CTRL; c++) if (mask[c] && sessions_done[c] == 0) all = 0;
      if (all && ((running & mask) == '0)) break;
      @(negedge clk);
      waited++;
      if (waited > limit) $fatal(1, "FAIL: run on mask %b did not end in %0d cycles", mask, limit);
    end
    repeat (20) @(negedge clk);
  endtask

  // Quiet state after a run, and every repair entry read back through REPAIR
  task automatic check_idle(logic [TB_CTRL-1:0] mask);
    logic [31:0] rdata;
    for (int c = 0; c < TB_CTRL; c++) begin
      if (mask[c] && stub[c].results != stub[c].grants) begin
        fail($sformatf("ctrl %0d: %0d grants, %0d results", c, stub[c].grants, stub[c].results));
      end
      if (admit_open[c] || grant_open[c]) fail($sformatf("ctrl %0d: exchange still open", c));
    end
    if (weight_sum != '0) fail($sformatf("WEIGHT_SUM %0d after the run", weight_sum));
    if (quiesce_req != '0) fail($sformatf("quiesce still requested after the run"));
    if (write_owed.size() != 0) fail($sformatf("%0d repair writes never made", write_owed.size()));
    reg_expect(HUB_RUN_STATUS, 32'(mask) << 8, 32'h0000_FFFF | (32'(mask) << 8));
    reg_expect(HUB_WEIGHT_SUM, 0, '1);
    for (int g = 0; g < TB_COLLARS; g++) begin
      reg_expect(HUB_REPAIR_BASE + 12'(16 * g),
                 32'(model_table[g].rows[0]) | (32'(model_table[g].rows[1]) << 16), '1);
      reg_expect(HUB_REPAIR_BASE + 12'(16 * g + 4),
                 32'(model_table[g].rows[2]) | (32'(model_table[g].rows[3]) << 16), '1);
      reg_expect(HUB_REPAIR_BASE + 12'(16 * g + 8),
                 32'(model_table[g].cols[0]) | (32'(model_table[g].cols[1]) << 16), '1);
      reg_expect(HUB_REPAIR_BASE + 12'(16 * g + 12),
                 32'(model_table[g].applied) | (32'(model_table[g].status) << 1), '1);
    end
  endtask

  function automatic int unsigned total(string field);
    int unsigned sum;
    sum = 0;
    for (int c = 0; c < TB_CTRL; c++) begin
      unique case (field)
        "grants":          sum += stub[c].grants;
        "results":         sum += stub[c].results;
        "aborted_results": sum += stub[c].aborted_results;
        "pauses":          sum += stub[c].pauses;
        "resumes":         sum += stub[c].resumes;
        "collar_aborts":   sum += stub[c].collar_aborts;
        "aborts":          sum += stub[c].aborts;
        default:           sum += stub[c].sessions;
      endcase
    end
    return sum;
  endfunction

  function automatic int unsigned denied(sno_err_e reason);
    return deny_count.exists(reason) ? deny_count[reason] : 0;
  endfunction

  function automatic void scenario_done(string name);
    $display("scenario %s: done at cycle %0d, %0d failed checks so far", name, cycle,
             failures + stub_failures);
  endfunction

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  task automatic scenario_por();
    reset_dut(1'b1);
    for (int c = 0; c < TB_CTRL; c++) begin
      plan(c, '{0, 1});
      launch(c);
    end
    wait_sessions('1, 20_000);
    if (total("sessions") != TB_CTRL || total("grants") != 2 * TB_CTRL) begin
      fail($sformatf("power-on run: %0d sessions, %0d grants", total("sessions"), total("grants")));
    end
    for (int c = 0; c < TB_CTRL; c++) begin
      if (stub[c].start_infield.size() != 1 || stub[c].start_infield[0] != 0) begin
        fail($sformatf("power-on run: START of ctrl %0d not a single ordinary START", c));
      end
    end
    check_idle('1);
    reg_expect(HUB_INT_STATUS, 32'(1 << INT_RUN_DONE), 32'(1 << INT_RUN_DONE));
    scenario_done("power-on run");
  endtask

  // One collar at a time, served in arrival order, one oversized collar
  task automatic scenario_order();
    reset_dut(1'b0);
    reg_write(HUB_BUDGET, 9, ST_OK);
    plan(0, '{0, 1});
    plan(1, '{2, 4});
    plan(2, '{3});
    plan(3, '{0, 1});
    for (int c = 0; c < TB_CTRL; c++) stub[c].test_min = 20;
    start_run('1);
    wait_sessions('1, 20_000);
    if (max_quiesced != 1) fail($sformatf("budget 9: %0d collars quiesced at once", max_quiesced));
    if (denied(ERR_BUDGET) != 1)
      fail($sformatf("oversized collar: %0d BUDGET denials", denied(ERR_BUDGET)));
    if (total("grants") != 6) fail($sformatf("order: %0d grants, expected 6", total("grants")));
    check_idle('1);
    scenario_done("order and budget");
  endtask

  // A collar that never acknowledges, then the next collar
  task automatic scenario_quiesce_timeout();
    reset_dut(1'b0);
    reg_write(HUB_QUIESCE_TIMEOUT, 40, ST_OK);
    ack_never[2] = 1;
    plan(0, '{2, 3});
    start_run(4'b0001);
    wait_sessions(4'b0001, 10_000);
    if (denied(ERR_QUIESCE_TIMEOUT) != 1 || stub[0].grants != 1) begin
      fail($sformatf(
           "quiesce timeout: %0d denials, %0d grants", denied(ERR_QUIESCE_TIMEOUT), stub[0].grants
           ));
    end
    if (quiesce_length[2] < 40 || quiesce_length[2] > 44) begin
      fail($sformatf("quiesce request held %0d cycles for a timeout of 40", quiesce_length[2]));
    end
    check_idle(4'b0001);
    scenario_done("quiesce timeout");
  endtask

  // Acknowledge falls during the test and returns, or stays low
  task automatic scenario_pause();
    int unsigned lost;
    reset_dut(1'b0);
    reg_write(HUB_QUIESCE_TIMEOUT, 60, ST_OK);
    lost              = 1 * TB_CPC + 4;
    drop_after[5]     = 10;
    drop_length[5]    = 20;
    drop_after[lost]  = 10;
    drop_length[lost] = NEVER;
    plan(0, '{5});
    plan(1, '{4});
    for (int c = 0; c < 2; c++) begin
      stub[c].test_min = 200;
      stub[c].test_max = 200;
      stub[c].diagnostic_percent = 0;
      stub[c].ready_percent = 100;
    end
    start_run(4'b0011);
    wait_sessions(4'b0011, 10_000);
    if (stub[0].pauses != 1 || stub[0].resumes != 1 || stub[0].aborted_results != 0) begin
      fail($sformatf(
           "returning acknowledge: %0d PAUSE, %0d RESUME, %0d aborted",
           stub[0].pauses,
           stub[0].resumes,
           stub[0].aborted_results
           ));
    end
    if (stub[1].pauses != 1 || stub[1].collar_aborts != 1 || stub[1].aborted_results != 1) begin
      fail($sformatf(
           "lost acknowledge: %0d PAUSE, %0d ABORT_COLLAR, %0d aborted",
           stub[1].pauses,
           stub[1].collar_aborts,
           stub[1].aborted_results
           ));
    end
    if (collar_abort_delay < 60 || collar_abort_delay > 64) begin
      fail($sformatf(
           "ABORT_COLLAR %0d cycles after the acknowledge fell, timeout 60", collar_abort_delay));
    end
    if (stub[1].session_error != ERR_QUIESCE_TIMEOUT) begin
      fail($sformatf("lost acknowledge: session error %s", stub[1].session_error.name()));
    end
    check_idle(4'b0011);
    reg_expect(HUB_RUN_STATUS, 32'h0002_0300, '1);
    scenario_done("pause, resume and lost acknowledge");
  endtask

  // Returns while a GRANT waits for its controller, or once one is taken
  task automatic wait_grant(bit taken);
    forever begin
      @(posedge clk);
      for (int c = 0; c < TB_CTRL; c++) begin
        if (sb.sb_down[c].valid && sb.sb_down[c].kind == SB_GRANT
            && (sb.sb_down_ready[c] == taken)) begin
          return;
        end
      end
    end
  endtask

  // RUN_ABORT over queued admissions, grants and results
  task automatic scenario_abort(int unsigned rounds);
    int unsigned crossed_grant, crossed_result, queued_denied;
    crossed_grant  = 0;
    crossed_result = 0;
    queued_denied  = 0;
    for (int round = 0; round < rounds; round++) begin
      reset_dut(1'b0);
      reg_write(HUB_BUDGET, 14, ST_OK);
      for (int c = 0; c < TB_CTRL; c++) begin
        plan(c, '{1, 2, 3, 5, 6, 7});
        stub[c].ready_percent = 25;
        stub[c].test_min      = 10;
        stub[c].test_max      = 60;
        stub[c].gap_max       = 6;
      end
      // Round kinds: abort at a random time, while a GRANT waits for its
      // controller, or just before a RESULT of a fixed-length test
      if (round % 3 == 2) begin
        for (int c = 0; c < TB_CTRL; c++) begin
          stub[c].test_min      = 40;
          stub[c].test_max      = 40;
          stub[c].ready_percent = 10;
        end
      end
      start_run('1);
      unique case (round % 3)
        0: repeat ($urandom_range(400, 20)) @(negedge clk);
        1: wait_grant(1'b0);
        default: begin
          wait_grant(1'b1);
          repeat (39) @(negedge clk);
        end
      endcase
      reg_write(HUB_RUN_ABORT, 32'hF, ST_OK);
      wait_sessions('1, 20_000);
      check_idle('1);
      crossed_grant += cross_grant;
      crossed_result += cross_result;
      queued_denied += denied(ERR_ABORTED);
    end
    $display("abort: %0d grants and %0d results crossed an abort, %0d admissions denied",
             crossed_grant, crossed_result, queued_denied);
    if (crossed_grant == 0 || crossed_result == 0 || queued_denied == 0) begin
      fail($sformatf("abort rounds did not cross a grant, a result and a queued admission"));
    end
    scenario_done("abort");
  endtask

  task automatic scenario_watchdog();
    logic [31:0] rdata;
    reset_dut(1'b0);
    reg_write(HUB_WATCHDOG, 300, ST_OK);
    reg_write(HUB_INT_ENABLE, 32'(1 << INT_WATCHDOG), ST_OK);
    for (int c = 0; c < TB_CTRL; c++) begin
      plan(c, '{0, 1});
      stub[c].test_min = 500;
      stub[c].test_max = 600;
    end
    start_run('1);
    wait_sessions('1, 20_000);
    for (int c = 0; c < TB_CTRL; c++) begin
      if (stub[c].aborts != 1 || stub[c].abort_reason != ERR_WATCHDOG) begin
        fail($sformatf(
             "ctrl %0d: %0d ABORT, reason %s", c, stub[c].aborts, stub[c].abort_reason.name()));
      end
      if (stub[c].session_error != ERR_WATCHDOG) begin
        fail($sformatf("ctrl %0d: session error %s", c, stub[c].session_error.name()));
      end
    end
    if (!irq || !error) fail($sformatf("watchdog: irq %b error %b", irq, error));
    check_idle('1);
    reg_expect(HUB_RUN_STATUS, 32'h000F_0F00, '1);
    reg_expect(HUB_INT_STATUS, 32'(1 << INT_WATCHDOG), 32'(1 << INT_WATCHDOG));
    reg_write(HUB_INT_STATUS, 32'(1 << INT_WATCHDOG), ST_OK);
    reg_read(HUB_INT_STATUS, rdata);
    if (rdata[INT_WATCHDOG] || irq) fail($sformatf("INT_WATCHDOG not cleared"));
    scenario_done("watchdog");
  endtask

  // Register rules during a run
  task automatic scenario_busy();
    reset_dut(1'b0);
    plan(0, '{0});
    stub[0].test_min = 300;
    stub[0].test_max = 300;
    start_run(4'b0001);
    repeat (20) @(negedge clk);
    reg_write(HUB_BUDGET, 100, ST_BUSY);
    reg_expect(HUB_BUDGET, 32'hFFFF, '1);
    reg_write(HUB_RUN_START, 1, ST_BUSY);
    reg_write(HUB_RUN_START, 32'h10, ST_ILLEGAL);
    reg_write(HUB_RUN_STATUS, 0, ST_ILLEGAL);
    reg_write(HUB_WEIGHT_SUM, 0, ST_ILLEGAL);
    reg_write(HUB_FUSE_CTRL, 1, ST_ILLEGAL);
    reg_write(12'h0FC, 0, ST_DECODE);
    reg_write(HUB_REPAIR_BASE + 12'(16 * TB_COLLARS), 0, ST_DECODE);
    reg_expect(HUB_WEIGHT_SUM, collar_weight(0, 0), '1);
    reg_expect(HUB_ID, HUB_ID_VALUE, '1);
    reg_expect(HUB_CONFIG, {
               16'h0,
               TB_CFG.ring_stages,
               TB_CFG.spare_cols,
               TB_CFG.spare_rows,
               TB_CFG.collars_per_ctrl,
               TB_CFG.num_ctrl
               }, '1);
    wait_sessions(4'b0001, 10_000);
    reg_write(HUB_BUDGET, 100, ST_OK);
    reg_expect(HUB_BUDGET, 100, '1);
    check_idle(4'b0001);
    scenario_done("register rules");
  endtask

  // Random runs with random clients, backpressure, aborts and restarts
  task automatic scenario_random(int unsigned rounds);
    int unsigned collars[$];
    int unsigned restarts, aimed, hits;
    restarts = 0;
    aimed    = 0;
    hits     = restart_hits;
    for (int round = 0; round < rounds; round++) begin
      reset_dut(1'b0);
      reg_write(HUB_BUDGET, $urandom_range(60, 8), ST_OK);
      reg_write(HUB_QUIESCE_TIMEOUT, $urandom_range(200, 20), ST_OK);
      for (int g = 0; g < TB_COLLARS; g++) begin
        ack_delay[g]   = $urandom_range(30);
        ack_never[g]   = ($urandom_range(99) < 5);
        drop_after[g]  = ($urandom_range(99) < 15) ? $urandom_range(40, 1) : 0;
        drop_length[g] = ($urandom_range(99) < 30) ? NEVER : $urandom_range(150, 1);
      end
      for (int c = 0; c < TB_CTRL; c++) begin
        collars.delete();
        for (int k = 0; k < TB_CPC; k++) if ($urandom_range(99) < 35) collars.push_back(k);
        plan(c, collars);
        stub[c].ready_percent = $urandom_range(100, 20);
        stub[c].test_min      = 5;
        stub[c].test_max      = $urandom_range(120, 10);
      end
      start_run('1);
      if ($urandom_range(99) < 30) begin
        repeat ($urandom_range(600, 10)) @(negedge clk);
        reg_write(HUB_RUN_ABORT, $urandom_range(15, 1), ST_OK);
      end else begin
        restart_random($urandom_range(3, 1), restarts, aimed);
      end
      wait_sessions('1, 100_000);
      check_idle('1);
    end
    hits = restart_hits - hits;
    $display("random: %0d restarts of finished controllers, %0d aimed at the last DONE, %0d hit it",
             restarts, aimed, hits);
    if (rounds >= 10 && hits == 0) begin
      fail("random rounds never restarted a controller at the last DONE of its run");
    end
    scenario_done($sformatf("random, %0d runs", rounds));
  endtask

  // Finished controller whose run still has a running member, or -1
  function automatic int pick_restart();
    int found[$];
    for (int j = 0; j < TB_CTRL; j++) begin
      if (sessions_done[j] != sessions_launched[j] || running[j] || member_running[j]) continue;
      for (int k = 0; k < TB_CTRL; k++) begin
        if (member_running[k] && run_of[k] == run_of[j]) begin
          found.push_back(j);
          break;
        end
      end
    end
    if (found.size() == 0) return -1;
    return found[$urandom_range(found.size()-1)];
  endfunction

  // Restarts finished members of a run that still goes on. Half of them are
  // aimed: the running members hold their DONE, and the restart is written
  // so that the last of them is taken in the cycle of the start.
  task automatic restart_random(int unsigned count, inout int unsigned restarts,
                                inout int unsigned aimed);
    int                            pick;
    logic            [TB_CTRL-1:0] held;
    logic            [TB_CTRL-1:0] first;
    logic            [TB_CTRL-1:0] restart;
    int unsigned                   last;
    longint unsigned               taken;
    int unsigned                   waited;
    bit                            settled;
    for (int n = 0; n < count; n++) begin
      waited = 0;
      do begin
        @(negedge clk);
        pick = pick_restart();
        if (running == '0 || ++waited > 20_000) return;
      end while (pick < 0);
      restart = '0;
      restart[pick] = 1'b1;

      if ($urandom_range(1) == 0) begin
        repeat ($urandom_range(40)) @(negedge clk);
        if (running[pick] || member_running[pick]) continue;
        launch(pick);
        reg_write(HUB_RUN_START, 32'(restart), ST_OK);
        restarts++;
        continue;
      end

      // Hold every running member of the run at its DONE
      held = '0;
      for (int k = 0; k < TB_CTRL; k++) begin
        if (member_running[k] && run_of[k] == run_of[pick]) begin
          held[k] = 1'b1;
          stub[k].hold_done = 1;
        end
      end
      waited = 0;
      do begin
        @(negedge clk);
        settled = 1;
        for (int k = 0; k < TB_CTRL; k++) begin
          if (held[k] && !stub[k].done_waiting && member_running[k]) settled = 0;
        end
        if (++waited > 50_000) $fatal(1, "FAIL: held controllers %b never reached DONE", held);
      end while (!settled);
      for (int k = 0; k < TB_CTRL; k++) begin
        if (held[k] && !stub[k].done_waiting) begin
          held[k] = 1'b0;
          stub[k].hold_done = 0;
        end
      end
      if (held == '0) continue;

      // All but one may end first, one at a time
      if ($countones(held) > 1 && $urandom_range(1) == 0) begin
        first = held;
        do last = $urandom_range(TB_CTRL - 1); while (!held[last]);
        first[last] = 1'b0;
        for (int k = 0; k < TB_CTRL; k++) begin
          if (first[k]) begin
            repeat ($urandom_range(5)) @(negedge clk);
            raise_done(4'(1 << k));
            take_done(4'(1 << k), '0, "random", taken);
          end
        end
        held &= ~first;
      end

      launch(pick);
      done_at_write(held, restart, "random restart", taken);
      restarts++;
      aimed++;
    end
  endtask

  // ==========================================================================
  // Period timer scenarios
  // ==========================================================================

  localparam int unsigned UNIT = PERIOD_UNIT;

  // Cycles from the edge that executes a PERIOD write to the first expiry
  // beyond PERIOD x 1,024. The specification leaves it open, so it is
  // measured once per scenario and then held to.
  localparam int unsigned LATENCY_MAX = 8;

  task automatic launch_series(int unsigned ctrl, int unsigned count);
    fork
      begin
        repeat (count) begin
          stub[ctrl].session();
          sessions_done[ctrl]++;
        end
      end
    join_none
  endtask

  // Starts a run with sessions counted from zero, so wait_sessions waits for
  // this run and not an earlier one
  task automatic start_fresh(logic [TB_CTRL-1:0] mask, logic [31:0] wdata);
    for (int c = 0; c < TB_CTRL; c++) begin
      if (mask[c]) begin
        sessions_done[c] = 0;
        launch(c);
      end
    end
    reg_write(HUB_RUN_START, wdata, ST_OK);
  endtask

  task automatic wait_expiries(int unsigned count, int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (expiries.size() < count) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        $fatal(1, "FAIL: %0d expiries after %0d cycles, expected %0d", expiries.size(), limit,
               count);
      end
    end
  endtask

  // Waits for the next expiry and checks its kind. A skip must raise
  // INT_PERIOD_SKIP, which is then cleared.
  task automatic expect_expiry(bit started, string cause);
    logic [31:0] rdata;
    int unsigned seen_before;
    seen_before = expiries.size();
    wait_expiries(seen_before + 1, 2 * UNIT * 4);
    if (expiries[seen_before].started != started) begin
      fail($sformatf(
           "%s: period %s, expected %s",
           cause,
           expiries[seen_before].started ? "started" : "skipped",
           started ? "started" : "skipped"
           ));
    end
    repeat (4) @(negedge clk);
    reg_read(HUB_INT_STATUS, rdata);
    if (rdata[INT_PERIOD_SKIP] != !started) begin
      fail($sformatf("%s: INT_STATUS PERIOD_SKIP %b", cause, rdata[INT_PERIOD_SKIP]));
    end
    if (!started) reg_write(HUB_INT_STATUS, 32'(1 << INT_PERIOD_SKIP), ST_OK);
  endtask

  function automatic void expect_starts(int unsigned ctrl, int unsigned count, bit infield,
                                        string cause);
    if (start_count[ctrl] != count) begin
      fail($sformatf(
           "%s: ctrl %0d got %0d START, expected %0d", cause, ctrl, start_count[ctrl], count));
    end
    foreach (stub[ctrl].start_infield[i]) begin
      if (stub[ctrl].start_infield[i] != infield) begin
        fail(
            $sformatf(
            "%s: START %0d of ctrl %0d has in-field %b", cause, i, ctrl, stub[ctrl].start_infield[i]
            ));
      end
    end
  endfunction

  // Periodic runs on two controllers, each START in-field, exact spacing
  task automatic scenario_period_runs();
    longint unsigned written;
    logic [31:0] rdata;
    reset_dut(1'b0);
    for (int c = 0; c < 2; c++) begin
      plan(c, '{c + 1, c + 3});
      stub[c].test_max = 20;
      launch_series(c, 4);
    end
    reg_write(HUB_PERIOD_MASK, 32'b0011, ST_OK);
    reg_write(HUB_PERIOD, 1, ST_OK);
    written = access_cycle;
    wait_expiries(4, 6 * UNIT);
    reg_write(HUB_PERIOD, 0, ST_OK);
    repeat (3 * UNIT) @(negedge clk);

    if (expiries.size() != 4) fail($sformatf("%0d expiries, expected 4", expiries.size()));
    if (expiries[0].cycle - written < UNIT || expiries[0].cycle - written > UNIT + LATENCY_MAX) begin
      fail($sformatf("first expiry %0d cycles after the PERIOD write", expiries[0].cycle - written
           ));
    end
    for (int i = 0; i < expiries.size(); i++) begin
      if (!expiries[i].started) fail($sformatf("period %0d skipped", i));
      if (i > 0 && expiries[i].cycle - expiries[i-1].cycle != UNIT) begin
        fail($sformatf(
             "periods %0d and %0d are %0d cycles apart",
             i - 1,
             i,
             expiries[i].cycle - expiries[i-1].cycle
             ));
      end
    end
    for (int c = 0; c < TB_CTRL; c++) expect_starts(c, (c < 2) ? 4 : 0, 1'b1, "periodic runs");
    if (sessions_done[0] != 4 || sessions_done[1] != 4) begin
      fail($sformatf("periodic runs: %0d and %0d sessions", sessions_done[0], sessions_done[1]));
    end
    reg_expect(HUB_PERIOD_STARTED, 4, '1);
    reg_expect(HUB_PERIOD_SKIPPED, 0, '1);
    reg_expect(HUB_PERIOD_MASK, 32'b0011, '1);
    reg_expect(HUB_PERIOD, 0, '1);
    reg_read(HUB_INT_STATUS, rdata);
    if (!rdata[INT_RUN_DONE] || rdata[INT_PERIOD_SKIP] || error) begin
      fail($sformatf("periodic runs: INT_STATUS 0x%03h, error %b", rdata, error));
    end
    check_idle(4'b0011);
    scenario_done("periodic runs");
  endtask

  // Every cause of a skip in turn, then a period that starts
  task automatic scenario_period_skips();
    logic [31:0] rdata;
    reset_dut(1'b0);
    reg_write(HUB_INT_ENABLE, 32'(1 << INT_PERIOD_SKIP), ST_OK);
    reg_write(HUB_QUIESCE_TIMEOUT, 40, ST_OK);
    reg_write(HUB_PERIOD, 1, ST_OK);

    expect_expiry(1'b0, "empty PERIOD_MASK");
    if (irq || error) fail($sformatf("skip alone: irq %b error %b after the clear", irq, error));
    reg_write(HUB_PERIOD_MASK, 32'b0011, ST_OK);

    lock_apb[1] = 1'b0;
    expect_expiry(1'b0, "controller 1 not locked by APB");
    lock_apb = '1;

    fuse_loaded = 1'b0;
    expect_expiry(1'b0, "power-up load not ended");
    fuse_loaded = 1'b1;

    fuse_busy   = 1'b1;
    expect_expiry(1'b0, "readback running");
    fuse_busy = 1'b0;

    // Controller 1 runs, and the mask may still be written meanwhile
    plan(1, '{2});
    stub[1].test_min = UNIT + 76;
    stub[1].test_max = UNIT + 76;
    stub[1].diagnostic_percent = 0;
    start_fresh(4'b0010, 32'b0010);
    reg_write(HUB_PERIOD_MASK, 32'b0011, ST_OK);
    expect_expiry(1'b0, "controller 1 running");
    wait_sessions(4'b0010, 4 * UNIT);
    stub[1].test_min = 5;
    stub[1].test_max = 40;

    // Transparent FAIL on controller 2, outside the mask
    plan(2, '{1});
    stub[2].transparent = 1;
    stub[2].verdict     = VERDICT_FAIL;
    start_fresh(4'b0100, 32'b0100);
    wait_sessions(4'b0100, 2 * UNIT);
    reg_read(HUB_INT_STATUS, rdata);
    if (!rdata[INT_TRANSP_FAIL] || !error) begin
      fail($sformatf("transparent FAIL: INT_STATUS 0x%03h, error %b", rdata, error));
    end
    expect_expiry(1'b0, "TRANSP_FAIL set");
    reg_write(HUB_INT_STATUS, 32'(1 << INT_TRANSP_FAIL), ST_OK);
    stub[2].transparent   = 0;
    stub[2].verdict       = VERDICT_NONE;

    // Denied collar, so the session ends with an error
    ack_never[2*TB_CPC+1] = 1;
    start_fresh(4'b0100, 32'b0100);
    wait_sessions(4'b0100, 2 * UNIT);
    ack_never[2*TB_CPC+1] = 0;
    reg_read(HUB_INT_STATUS, rdata);
    if (!rdata[INT_RUN_ERROR]) fail($sformatf("denied collar: INT_STATUS 0x%03h", rdata));
    expect_expiry(1'b0, "RUN_ERROR set");
    reg_write(HUB_INT_STATUS, 32'(1 << INT_RUN_ERROR), ST_OK);

    // Watchdog, with RUN_ERROR cleared again so only WATCHDOG holds
    stub[2].test_min = 400;
    stub[2].test_max = 400;
    reg_write(HUB_WATCHDOG, 100, ST_OK);
    start_fresh(4'b0100, 32'b0100);
    wait_sessions(4'b0100, 2 * UNIT);
    reg_write(HUB_WATCHDOG, 0, ST_OK);
    reg_write(HUB_INT_STATUS, 32'(1 << INT_RUN_ERROR), ST_OK);
    reg_read(HUB_INT_STATUS, rdata);
    if (!rdata[INT_WATCHDOG] || rdata[INT_RUN_ERROR]) begin
      fail($sformatf("watchdog: INT_STATUS 0x%03h", rdata));
    end
    expect_expiry(1'b0, "WATCHDOG set");
    reg_write(HUB_INT_STATUS, 32'(1 << INT_WATCHDOG), ST_OK);

    // Nothing holds the next period back
    for (int c = 0; c < 2; c++) begin
      plan(c, '{0});
      sessions_done[c] = 0;
      launch_series(c, 1);
    end
    expect_expiry(1'b1, "all conditions met");
    wait_sessions(4'b0011, 2 * UNIT);
    reg_write(HUB_PERIOD, 0, ST_OK);

    expect_starts(0, 1, 1'b1, "skips");
    if (start_count[1] != 2 || stub[1].start_infield.size() != 2 ||
        stub[1].start_infield[0] != 0 || stub[1].start_infield[1] != 1) begin
      fail($sformatf("skips: controller 1 START flags %p", stub[1].start_infield));
    end
    expect_starts(2, 3, 1'b0, "skips");
    expect_starts(3, 0, 1'b0, "skips");
    reg_expect(HUB_PERIOD_STARTED, 1, '1);
    reg_expect(HUB_PERIOD_SKIPPED, 8, '1);
    check_idle(4'b0111);
    scenario_done("period skips");
  endtask

  // A PERIOD write restarts the count, and zero stops it
  task automatic scenario_period_write();
    longint unsigned written;
    longint unsigned latency;
    int unsigned     seen;
    reset_dut(1'b0);
    reg_write(HUB_PERIOD, 2, ST_OK);
    written = access_cycle;
    wait_expiries(1, 3 * UNIT);
    latency = expiries[0].cycle - written - 2 * UNIT;
    if (latency > LATENCY_MAX) fail($sformatf("first expiry %0d cycles late", latency));

    // Shorter period written mid-count
    repeat (700) @(negedge clk);
    reg_write(HUB_PERIOD, 1, ST_OK);
    written = access_cycle;
    wait_expiries(3, 3 * UNIT);
    if (expiries[1].cycle - written != UNIT + latency) begin
      fail($sformatf(
           "PERIOD 1 written mid-count: expiry after %0d cycles", expiries[1].cycle - written));
    end
    if (expiries[2].cycle - expiries[1].cycle != UNIT) fail("PERIOD 1: spacing");

    // Longer period written mid-count
    repeat (300) @(negedge clk);
    reg_write(HUB_PERIOD, 3, ST_OK);
    written = access_cycle;
    wait_expiries(5, 7 * UNIT);
    if (expiries[3].cycle - written != 3 * UNIT + latency) begin
      fail($sformatf(
           "PERIOD 3 written mid-count: expiry after %0d cycles", expiries[3].cycle - written));
    end
    if (expiries[4].cycle - expiries[3].cycle != 3 * UNIT) fail("PERIOD 3: spacing");

    // Zero stops the timer, and a write of the same value restarts it
    repeat (1000) @(negedge clk);
    reg_write(HUB_PERIOD, 0, ST_OK);
    seen = expiries.size();
    repeat (4 * UNIT) @(negedge clk);
    if (expiries.size() != seen) fail("expiry while PERIOD is zero");
    reg_write(HUB_PERIOD, 3, ST_OK);
    repeat (UNIT) @(negedge clk);
    reg_write(HUB_PERIOD, 3, ST_OK);
    written = access_cycle;
    wait_expiries(seen + 1, 4 * UNIT);
    if (expiries[seen].cycle - written != 3 * UNIT + latency) begin
      fail($sformatf("PERIOD rewritten: expiry after %0d cycles", expiries[seen].cycle - written));
    end
    reg_write(HUB_PERIOD, 0, ST_OK);
    reg_expect(HUB_PERIOD_SKIPPED, 32'(seen + 1), '1);
    reg_expect(HUB_PERIOD_STARTED, 0, '1);
    scenario_done("PERIOD writes");
  endtask

  // RUN_START writes executed around an expiry. Early writes go first and
  // the period is skipped, later ones find the period's run and are BUSY.
  // Exactly one of the two starts controller 0 in every round.
  task automatic scenario_period_race();
    longint unsigned        next;
    sno_status_e            status;
    logic            [31:0] rdata;
    int                     boundary;
    int unsigned            seen_before;
    bit                     write_first;
    reset_dut(1'b0);
    plan(0, '{0});
    plan(1, '{0});
    stub[0].test_max = 20;
    stub[1].test_max = 20;
    reg_write(HUB_PERIOD, 1, ST_OK);
    wait_expiries(1, 2 * UNIT);
    reg_write(HUB_PERIOD_MASK, 32'b0001, ST_OK);
    next = expiries[0].cycle + UNIT;
    boundary = 0;

    for (int offset = -6; offset <= 2; offset++) begin
      seen_before = start_count[0];
      launch(0);
      reg_access(1'b1, HUB_RUN_START, 32'b0001, status, rdata, next + longint'(offset));
      wait_expiries(int'(next - expiries[0].cycle) / UNIT + 1, 2 * UNIT);
      wait_sessions(4'b0001, UNIT / 2);
      sessions_done[0] = 0;
      write_first = status == ST_OK;
      if (!(status inside {ST_OK, ST_BUSY}))
        fail($sformatf("race %0d: status %s", offset, status.name()));
      if (expiries[$].started == write_first) begin
        fail($sformatf(
             "race %0d: write %s and period %s",
             offset,
             status.name(),
             expiries[$].started ? "started" : "skipped"
             ));
      end
      if (start_count[0] != seen_before + 1)
        fail($sformatf("race %0d: %0d START", offset, start_count[0] - seen_before));
      if (stub[0].start_infield[$] == write_first) begin
        fail($sformatf(
             "race %0d: START in-field %b after write %s",
             offset,
             stub[0].start_infield[$],
             status.name()
             ));
      end
      if (write_first && boundary != 0)
        fail($sformatf("race %0d: write first after a BUSY", offset));
      if (!write_first && boundary == 0) boundary = offset;
      $display("race offset %0d: write %s, period %s", offset, status.name(),
               expiries[$].started ? "started" : "skipped");
      next += UNIT;
    end
    if (boundary == 0 || boundary == -6) fail("race: the sweep did not cross the expiry");

    // A controller outside the mask starts beside the period at either side
    for (int offset = boundary - 1; offset <= boundary; offset++) begin
      launch(0);
      launch(1);
      reg_access(1'b1, HUB_RUN_START, 32'b0010, status, rdata, next + longint'(offset));
      wait_expiries(int'(next - expiries[0].cycle) / UNIT + 1, 2 * UNIT);
      wait_sessions(4'b0011, UNIT / 2);
      sessions_done[0] = 0;
      sessions_done[1] = 0;
      if (status != ST_OK || !expiries[$].started) begin
        fail($sformatf(
             "disjoint race %0d: write %s, period %s",
             offset,
             status.name(),
             expiries[$].started ? "started" : "skipped"
             ));
      end
      if (stub[0].start_infield[$] != 1 || stub[1].start_infield[$] != 0) begin
        fail($sformatf(
             "disjoint race %0d: START flags %b %b",
             offset,
             stub[0].start_infield[$],
             stub[1].start_infield[$]
             ));
      end
      next += UNIT;
    end
    reg_write(HUB_PERIOD, 0, ST_OK);
    check_idle(4'b0011);
    scenario_done("RUN_START at an expiry");
  endtask

  // Counters stop at 2^32 - 1. They are forced close to it, because a real
  // run would take 2^42 cycles. Expiries past saturation no longer show in
  // the counters, so they are awaited by their known spacing.
  task automatic scenario_period_saturate();
    logic            [31:0] rdata;
    longint unsigned        first;
    reset_dut(1'b0);
    // The timer's own counter checks are killed while the values are forced
    // in, because a force is no expiry.
    @(negedge clk);
    counters_forced = 1;
    $assertkill(0, u_sched.u_period);
    force u_sched.u_period.skipped_q = 32'hFFFF_FFFE;
    force u_sched.u_period.started_q = 32'hFFFF_FFFE;
    @(negedge clk);
    release u_sched.u_period.skipped_q;
    release u_sched.u_period.started_q;
    repeat (2) @(negedge clk);
    $asserton(0, u_sched.u_period);
    counters_forced = 0;

    reg_write(HUB_PERIOD, 1, ST_OK);
    wait_expiries(1, 2 * UNIT);
    first = expiries[0].cycle;
    for (int i = 0; i < 3; i++) begin
      while (cycle < first + i * UNIT + 16) @(negedge clk);
      reg_read(HUB_INT_STATUS, rdata);
      if (!rdata[INT_PERIOD_SKIP]) fail($sformatf("saturation: skip %0d not signalled", i));
      reg_write(HUB_INT_STATUS, 32'(1 << INT_PERIOD_SKIP), ST_OK);
      reg_expect(HUB_PERIOD_SKIPPED, 32'hFFFF_FFFF, '1);
    end
    reg_expect(HUB_PERIOD_STARTED, 32'hFFFF_FFFE, '1);

    plan(0, '{0});
    stub[0].test_max = 20;
    sessions_done[0] = 0;
    launch_series(0, 3);
    reg_write(HUB_PERIOD_MASK, 32'b0001, ST_OK);
    for (int i = 3; i < 6; i++) begin
      while (cycle < first + i * UNIT + 16) @(negedge clk);
      reg_read(HUB_INT_STATUS, rdata);
      if (rdata[INT_PERIOD_SKIP]) fail($sformatf("saturation: start %0d skipped", i - 3));
      reg_expect(HUB_PERIOD_STARTED, 32'hFFFF_FFFF, '1);
    end
    reg_write(HUB_PERIOD, 0, ST_OK);
    wait_sessions(4'b0001, UNIT);
    if (start_count[0] != 3) fail($sformatf("saturation: %0d START, expected 3", start_count[0]));
    if (expiries.size() != 2) fail($sformatf("saturation: %0d counter steps", expiries.size()));
    reg_expect(HUB_PERIOD_SKIPPED, 32'hFFFF_FFFF, '1);
    check_idle(4'b0001);
    scenario_done("counter saturation");
  endtask

  // Core reset in the middle of a count clears the timer and its counters
  task automatic scenario_period_reset();
    longint unsigned written;
    int unsigned     seen;
    reset_dut(1'b0);
    reg_write(HUB_PERIOD_MASK, 32'b0001, ST_OK);
    lock_apb[0] = 1'b0;
    reg_write(HUB_PERIOD, 1, ST_OK);
    wait_expiries(2, 3 * UNIT);
    reg_expect(HUB_PERIOD_SKIPPED, 2, '1);
    repeat (500) @(negedge clk);
    reset_dut(1'b0);
    reg_expect(HUB_PERIOD, 0, '1);
    reg_expect(HUB_PERIOD_MASK, 0, '1);
    reg_expect(HUB_PERIOD_SKIPPED, 0, '1);
    reg_expect(HUB_PERIOD_STARTED, 0, '1);
    reg_expect(HUB_INT_STATUS, 0, '1);
    repeat (3 * UNIT) @(negedge clk);
    if (expiries.size() != 0) fail("expiry after a core reset with PERIOD at its reset value");

    reg_write(HUB_PERIOD, 1, ST_OK);
    written = access_cycle;
    wait_expiries(1, 2 * UNIT);
    if (expiries[0].cycle - written < UNIT || expiries[0].cycle - written > UNIT + LATENCY_MAX) begin
      fail($sformatf(
           "after reset: first expiry %0d cycles after the write", expiries[0].cycle - written));
    end
    reg_write(HUB_PERIOD, 0, ST_OK);
    seen = expiries.size();
    reg_expect(HUB_PERIOD_SKIPPED, 32'(seen), '1);
    scenario_done("core reset mid-count");
  endtask

  // Register rules of the new fields, in-field RUN_START and TRANSP_FAIL
  task automatic scenario_infield_regs();
    logic [31:0] rdata;
    reset_dut(1'b0);
    reg_write(HUB_PERIOD_MASK, 32'h100, ST_ILLEGAL);
    reg_write(HUB_PERIOD_MASK, 32'(1 << TB_CTRL), ST_ILLEGAL);
    reg_write(HUB_PERIOD, 32'h0100_0000, ST_ILLEGAL);
    reg_write(HUB_PERIOD_STARTED, 0, ST_ILLEGAL);
    reg_write(HUB_PERIOD_SKIPPED, 0, ST_ILLEGAL);
    reg_expect(HUB_PERIOD_MASK, 0, '1);
    reg_expect(HUB_PERIOD, 0, '1);
    reg_write(HUB_PERIOD_MASK, 32'((1 << TB_CTRL) - 1), ST_OK);
    reg_expect(HUB_PERIOD_MASK, 32'((1 << TB_CTRL) - 1), '1);

    // In-field RUN_START with a transparent FAIL. The period registers
    // take writes during the run.
    plan(0, '{0, 1});
    stub[0].transparent = 1;
    stub[0].verdict     = VERDICT_FAIL;
    stub[0].test_min    = 200;
    stub[0].test_max    = 200;
    start_fresh(4'b0001, 32'h0000_0101);
    repeat (20) @(negedge clk);
    reg_write(HUB_PERIOD_MASK, 0, ST_OK);
    reg_write(HUB_PERIOD, 32'hFF_FFFF, ST_OK);
    reg_expect(HUB_PERIOD, 32'hFF_FFFF, '1);
    reg_write(HUB_PERIOD, 0, ST_OK);
    wait_sessions(4'b0001, 4 * UNIT);
    reg_read(HUB_INT_STATUS, rdata);
    if (!rdata[INT_TRANSP_FAIL] || !error) begin
      fail($sformatf("transparent FAIL: INT_STATUS 0x%03h, error %b", rdata, error));
    end
    reg_write(HUB_INT_STATUS, 32'(1 << INT_TRANSP_FAIL), ST_OK);
    if (error) fail("error_o high after TRANSP_FAIL was cleared");

    // Ordinary RUN_START on two others, in-field with a transparent PASS
    plan(1, '{3});
    plan(2, '{4});
    start_fresh(4'b0110, 32'h0000_0006);
    wait_sessions(4'b0110, 4 * UNIT);
    stub[0].verdict = VERDICT_PASS;
    start_fresh(4'b0001, 32'h0000_0101);
    wait_sessions(4'b0001, 4 * UNIT);
    reg_read(HUB_INT_STATUS, rdata);
    if (rdata[INT_TRANSP_FAIL] || error) begin
      fail($sformatf("transparent PASS: INT_STATUS 0x%03h, error %b", rdata, error));
    end

    // An ordinary FAIL raises no TRANSP_FAIL, and an empty mask starts none
    stub[0].transparent = 0;
    stub[0].verdict     = VERDICT_FAIL;
    start_fresh(4'b0001, 32'h0000_0001);
    wait_sessions(4'b0001, 4 * UNIT);
    reg_read(HUB_INT_STATUS, rdata);
    if (rdata[INT_TRANSP_FAIL] || error) begin
      fail($sformatf("ordinary FAIL: INT_STATUS 0x%03h, error %b", rdata, error));
    end
    reg_write(HUB_RUN_START, 32'h0000_0100, ST_OK);
    repeat (20) @(negedge clk);

    if (stub[0].start_infield.size() != 3 || stub[0].start_infield[0] != 1 ||
        stub[0].start_infield[1] != 1 || stub[0].start_infield[2] != 0) begin
      fail($sformatf("RUN_START bit 8: flags of controller 0 are %p", stub[0].start_infield));
    end
    expect_starts(1, 1, 1'b0, "ordinary RUN_START");
    expect_starts(2, 1, 1'b0, "ordinary RUN_START");
    expect_starts(3, 0, 1'b0, "ordinary RUN_START");
    check_idle(4'b0111);
    scenario_done("in-field registers");
  endtask

  // ==========================================================================
  // RUN_DONE of restarted runs
  // ==========================================================================

  // The bench sends DONE itself in these cases, so it picks the cycle in
  // which the hub takes it. Stubs only answer the down channel.
  localparam logic [TB_CTRL-1:0] NO_CTRL = '0;

  task automatic raise_done(logic [TB_CTRL-1:0] mask);
    for (int c = 0; c < TB_CTRL; c++) begin
      if (mask[c]) begin
        sb.sb_up[c].valid  = 1'b1;
        sb.sb_up[c].kind   = SB_DONE;
        sb.sb_up[c].collar = '0;
        sb.sb_up[c].result = '0;
        if (stub[c].done_waiting) sb.sb_up[c].result = stub[c].done_result;
      end
    end
  endtask

  // Takes the DONEs raised at the last negedge and checks that the starts
  // in restart come in the same cycle
  task automatic take_done(logic [TB_CTRL-1:0] mask, logic [TB_CTRL-1:0] restart, string name,
                           output longint unsigned taken);
    logic [TB_CTRL-1:0] started;
    @(posedge clk);
    taken   = cycle;
    started = period_start | (run_start ? run_start_mask : NO_CTRL);
    if ((sb.sb_up_ready & mask) != mask) begin
      fail($sformatf("%s: DONE of %b not taken at once, ready %b", name, mask, sb.sb_up_ready));
    end
    if ((started & restart) != restart) begin
      fail($sformatf("%s: %b not started in the DONE cycle, started %b", name, restart, started));
    end
    @(negedge clk);
    for (int c = 0; c < TB_CTRL; c++) if (mask[c]) sb.sb_up[c] = '0;
  endtask

  task automatic direct_start(logic [TB_CTRL-1:0] mask);
    int unsigned counted[TB_CTRL];
    int unsigned waited;
    bit          all;
    for (int c = 0; c < TB_CTRL; c++) counted[c] = start_count[c];
    reg_write(HUB_RUN_START, 32'(mask), ST_OK);
    waited = 0;
    do begin
      @(negedge clk);
      all = 1;
      for (int c = 0; c < TB_CTRL; c++) if (mask[c] && start_count[c] == counted[c]) all = 0;
      if (++waited > 50) $fatal(1, "FAIL: START of %b not taken", mask);
    end while (!all);
  endtask

  task automatic direct_done(logic [TB_CTRL-1:0] mask, output longint unsigned taken);
    @(negedge clk);
    raise_done(mask);
    take_done(mask, NO_CTRL, "DONE", taken);
  endtask

  // DONE of done_mask in the cycle in which a RUN_START write starts restart
  task automatic done_at_write(logic [TB_CTRL-1:0] done_mask, logic [TB_CTRL-1:0] restart,
                               string name, output longint unsigned taken);
    longint unsigned seen;
    int unsigned     waited;
    waited = 0;
    fork
      reg_write(HUB_RUN_START, 32'(restart), ST_OK);
      begin
        do begin
          @(negedge clk);
          #1;
          if (++waited > 50) $fatal(1, "FAIL: %s: RUN_START of %b not executed", name, restart);
        end while (!(run_start && run_start_mask == restart));
        raise_done(done_mask);
        take_done(done_mask, restart, name, seen);
      end
    join
    taken = seen;
  endtask

  // DONE of done_mask in the cycle in which the next period starts restart
  task automatic done_at_period(logic [TB_CTRL-1:0] done_mask, logic [TB_CTRL-1:0] restart,
                                string name, output longint unsigned taken);
    int unsigned waited;
    waited = 0;
    do begin
      @(negedge clk);
      #1;
      if (++waited > 3 * UNIT) $fatal(1, "FAIL: %s: no period started", name);
    end while (period_start == '0);
    raise_done(done_mask);
    take_done(done_mask, restart, name, taken);
  endtask

  // Exactly one RUN_DONE since cycle taken, on time for a DONE taken then,
  // or none, seen both as the event and in INT_STATUS, which is then cleared
  task automatic expect_run_done(string name, longint unsigned taken, bit expected);
    int unsigned        seen;
    bit                 on_time;
    logic        [31:0] rdata;
    repeat (8) @(negedge clk);
    seen    = 0;
    on_time = 0;
    foreach (done_events[i]) begin
      if (done_events[i] >= taken) seen++;
      if (done_events[i] == taken + longint'(done_latency)) on_time = 1;
    end
    if (done_latency < 0) fail($sformatf("%s: RUN_DONE latency not known yet", name));
    if (expected && (seen != 1 || !on_time)) begin
      fail($sformatf(
           "%s: DONE taken at cycle %0d, expected one RUN_DONE at cycle %0d, seen %0d",
           name,
           taken,
           taken + longint'(done_latency),
           seen
           ));
    end
    if (!expected && seen != 0) begin
      fail($sformatf("%s: expected no RUN_DONE since cycle %0d, seen %0d", name, taken, seen));
    end
    reg_read(HUB_INT_STATUS, rdata);
    if (rdata[INT_RUN_DONE] != expected) begin
      fail($sformatf("%s: INT_STATUS RUN_DONE %b, expected %b", name, rdata[INT_RUN_DONE], expected
           ));
    end
    reg_write(HUB_INT_STATUS, 32'(1 << INT_RUN_DONE), ST_OK);
  endtask

  task automatic scenario_restart_run_done();
    longint unsigned taken;
    reset_dut(1'b0);
    for (int c = 0; c < TB_CTRL; c++) stub[c].ready_percent = 100;

    // RUN_START, two members
    direct_start(4'b0011);
    direct_done(4'b0001, taken);
    expect_run_done("write 2: first DONE", taken, 1'b0);
    done_at_write(4'b0010, 4'b0001, "write 2", taken);
    expect_run_done("write 2: last DONE, 0 restarted", taken, 1'b1);
    direct_done(4'b0001, taken);
    expect_run_done("write 2: end of the new run", taken, 1'b1);

    // RUN_START, three members, one restarted and one DONE last
    direct_start(4'b0111);
    direct_done(4'b0001, taken);
    direct_done(4'b0010, taken);
    expect_run_done("write 3: first DONEs", taken, 1'b0);
    done_at_write(4'b0100, 4'b0001, "write 3", taken);
    expect_run_done("write 3: last DONE, 0 restarted", taken, 1'b1);
    direct_done(4'b0001, taken);
    expect_run_done("write 3: end of the new run", taken, 1'b1);

    // RUN_START, three members, two DONEs in the restart cycle
    direct_start(4'b0111);
    direct_done(4'b0001, taken);
    done_at_write(4'b0110, 4'b0001, "write 3 pair", taken);
    expect_run_done("write 3 pair: two last DONEs, 0 restarted", taken, 1'b1);
    direct_done(4'b0001, taken);
    expect_run_done("write 3 pair: end of the new run", taken, 1'b1);

    // RUN_START restarts two finished members
    direct_start(4'b1111);
    direct_done(4'b0011, taken);
    direct_done(4'b0100, taken);
    done_at_write(4'b1000, 4'b0011, "write 4", taken);
    expect_run_done("write 4: last DONE, 0 and 1 restarted", taken, 1'b1);
    direct_done(4'b0011, taken);
    expect_run_done("write 4: end of the new run", taken, 1'b1);

    // A restart while another member still runs ends nothing
    direct_start(4'b0111);
    direct_done(4'b0001, taken);
    done_at_write(4'b0010, 4'b0001, "write early", taken);
    expect_run_done("write early: DONE of 1, 0 restarted, 2 runs", taken, 1'b0);
    taken = cycle;
    direct_start(4'b0010);
    expect_run_done("write early: 1 restarted, 2 runs", taken, 1'b0);
    direct_done(4'b0100, taken);
    expect_run_done("write early: DONE of 2", taken, 1'b1);
    direct_done(4'b0001, taken);
    expect_run_done("write early: end of the run of 0", taken, 1'b1);
    direct_done(4'b0010, taken);
    expect_run_done("write early: end of the run of 1", taken, 1'b1);

    // Period of the timer, two members
    reg_write(HUB_PERIOD_MASK, 32'b0001, ST_OK);
    reg_write(HUB_PERIOD, 1, ST_OK);
    direct_start(4'b0011);
    direct_done(4'b0001, taken);
    done_at_period(4'b0010, 4'b0001, "period 2", taken);
    expect_run_done("period 2: last DONE, 0 restarted", taken, 1'b1);
    direct_done(4'b0001, taken);
    expect_run_done("period 2: end of the new run", taken, 1'b1);

    // Period, three members, two DONEs in the restart cycle
    direct_start(4'b0111);
    direct_done(4'b0001, taken);
    done_at_period(4'b0110, 4'b0001, "period 3 pair", taken);
    expect_run_done("period 3 pair: two last DONEs, 0 restarted", taken, 1'b1);
    direct_done(4'b0001, taken);
    expect_run_done("period 3 pair: end of the new run", taken, 1'b1);

    // Period restarts two finished members, one DONE last
    reg_write(HUB_PERIOD_MASK, 32'b0011, ST_OK);
    direct_start(4'b0111);
    direct_done(4'b0011, taken);
    done_at_period(4'b0100, 4'b0011, "period 3", taken);
    expect_run_done("period 3: last DONE, 0 and 1 restarted", taken, 1'b1);
    direct_done(4'b0011, taken);
    expect_run_done("period 3: end of the new run", taken, 1'b1);

    // Period restart while another member still runs
    reg_write(HUB_PERIOD_MASK, 32'b0001, ST_OK);
    direct_start(4'b0111);
    direct_done(4'b0001, taken);
    done_at_period(4'b0010, 4'b0001, "period early", taken);
    expect_run_done("period early: DONE of 1, 0 restarted, 2 runs", taken, 1'b0);
    reg_write(HUB_PERIOD, 0, ST_OK);
    direct_done(4'b0100, taken);
    expect_run_done("period early: DONE of 2", taken, 1'b1);
    direct_done(4'b0001, taken);
    expect_run_done("period early: end of the new run", taken, 1'b1);

    reg_expect(HUB_RUN_STATUS, 32'h0000_0F00, 32'h0000_0FFF);
    scenario_done("RUN_DONE of restarted runs");
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    int unsigned rounds;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 20;
    scenario_por();
    scenario_order();
    scenario_quiesce_timeout();
    scenario_pause();
    scenario_abort(12);
    scenario_watchdog();
    scenario_busy();
    scenario_infield_regs();
    scenario_period_runs();
    scenario_period_skips();
    scenario_period_write();
    scenario_period_race();
    scenario_period_saturate();
    scenario_period_reset();
    scenario_restart_run_done();
    scenario_random(rounds);
    if (failures == 0 && stub_failures == 0) $display("PASS tb_sched");
    else $fatal(1, "FAIL tb_sched: %0d checks failed", failures + stub_failures);
    $finish;
  end

endmodule
