// ============================================================================
// sno_fv_access_arb.sv : access arbiter and lock proof
// ============================================================================

module sno_fv_access_arb (
    input logic                  clk_i,
    input logic                  rst_n_i,
    input logic                  jtag_valid_i,
    input sno_pkg::sno_acc_req_t jtag_req_i,
    input logic                  apb_valid_i,
    input sno_pkg::sno_acc_req_t apb_req_i,
    input logic                  core_req_ready_i,
    input logic                  core_rsp_valid_i,
    input sno_pkg::sno_acc_rsp_t core_rsp_i
);

  import sno_pkg::*;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  // Two controllers. The core takes a request within READY_MAX cycles and
  // answers it within RSP_MAX cycles of taking it.
  localparam int unsigned NUM_CTRL = 2;
  localparam int unsigned READY_MAX = 2;
  localparam int unsigned RSP_MAX = 3;
  localparam int unsigned ACCESS_MAX = 1 + READY_MAX + RSP_MAX;
  localparam int unsigned WAIT_MAX = ACCESS_MAX + 1;
  localparam int unsigned TIMER_W = 5;

  function automatic sno_cfg_t small_cfg();
    sno_cfg_t cfg;
    cfg                  = '0;
    cfg.num_ctrl         = 4'(NUM_CTRL);
    cfg.collars_per_ctrl = 5'd1;
    cfg.spare_rows       = 3'd2;
    cfg.spare_cols       = 2'd1;
    cfg.fail_list        = 5'd4;
    for (int i = 0; i < NUM_CTRL; i++) begin
      cfg.collar[i] = collar_entry(PORT_SP, 64, 8, 1, 4, perm_identity(), 1'b0, 1);
    end
    return cfg;
  endfunction

  localparam sno_cfg_t CFG = small_cfg();

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  logic                        jtag_ready;
  logic                        jtag_rsp_valid;
  logic                        apb_ready;
  logic                        apb_rsp_valid;
  sno_acc_rsp_t                rsp;
  logic                        core_req_valid;
  sno_acc_req_t                core_req;
  sno_owner_e   [MAX_CTRL-1:0] owner;
  logic         [MAX_CTRL-1:0] lock_forced;

  sno_access_arb #(
      .CFG(CFG)
  ) u_arb (
      .clk_i           (clk_i),
      .rst_n_i         (rst_n_i),
      .jtag_valid_i    (jtag_valid_i),
      .jtag_req_i      (jtag_req_i),
      .jtag_ready_o    (jtag_ready),
      .jtag_rsp_valid_o(jtag_rsp_valid),
      .apb_valid_i     (apb_valid_i),
      .apb_req_i       (apb_req_i),
      .apb_ready_o     (apb_ready),
      .apb_rsp_valid_o (apb_rsp_valid),
      .rsp_o           (rsp),
      .core_req_valid_o(core_req_valid),
      .core_req_o      (core_req),
      .core_req_ready_i(core_req_ready_i),
      .core_rsp_valid_i(core_rsp_valid_i),
      .core_rsp_i      (core_rsp_i),
      .owner_o         (owner),
      .lock_forced_o   (lock_forced)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  // Each source holds its request until ready and then waits for its
  // response before it asks again. The core answers every request it takes
  // exactly once.
  logic started = 1'b0;

  always_ff @(posedge clk_i) started <= 1'b1;

  logic                       jtag_waiting_q;
  logic                       apb_waiting_q;
  logic                       jtag_held_q;
  logic                       apb_held_q;
  sno_acc_req_t               jtag_req_q;
  sno_acc_req_t               apb_req_q;
  logic                       core_open_q;
  logic         [TIMER_W-1:0] core_ready_wait_q;
  logic         [TIMER_W-1:0] core_rsp_wait_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      jtag_waiting_q    <= 1'b0;
      apb_waiting_q     <= 1'b0;
      jtag_held_q       <= 1'b0;
      apb_held_q        <= 1'b0;
      jtag_req_q        <= '0;
      apb_req_q         <= '0;
      core_open_q       <= 1'b0;
      core_ready_wait_q <= '0;
      core_rsp_wait_q   <= '0;
    end else begin
      jtag_held_q <= jtag_valid_i && !jtag_ready;
      apb_held_q  <= apb_valid_i && !apb_ready;
      jtag_req_q  <= jtag_req_i;
      apb_req_q   <= apb_req_i;
      if (jtag_ready) jtag_waiting_q <= 1'b1;
      else if (jtag_rsp_valid) jtag_waiting_q <= 1'b0;
      if (apb_ready) apb_waiting_q <= 1'b1;
      else if (apb_rsp_valid) apb_waiting_q <= 1'b0;

      core_ready_wait_q <= (core_req_valid && !core_req_ready_i) ? core_ready_wait_q + 1'b1 : '0;
      if (core_req_valid && core_req_ready_i) begin
        core_open_q     <= 1'b1;
        core_rsp_wait_q <= '0;
      end else if (core_rsp_valid_i) begin
        core_open_q <= 1'b0;
      end else if (core_open_q) begin
        core_rsp_wait_q <= core_rsp_wait_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (!started) assume (!rst_n_i);
    if (jtag_waiting_q) assume (!jtag_valid_i);
    if (apb_waiting_q) assume (!apb_valid_i);
    if (jtag_held_q) assume (jtag_valid_i && jtag_req_i == jtag_req_q);
    if (apb_held_q) assume (apb_valid_i && apb_req_i == apb_req_q);
    assume (!core_rsp_valid_i || core_open_q);
    if (core_ready_wait_q == TIMER_W'(READY_MAX - 1)) assume (!core_req_valid || core_req_ready_i);
    if (core_open_q && core_rsp_wait_q == TIMER_W'(RSP_MAX - 1)) assume (core_rsp_valid_i);
  end

  // ==========================================================================
  // Observers
  // ==========================================================================

  logic                      open_q;
  logic                      open_apb_q;
  logic       [ TIMER_W-1:0] open_age_q;
  logic       [ TIMER_W-1:0] jtag_wait_q;
  logic       [ TIMER_W-1:0] apb_wait_q;
  logic                      core_done_q;
  sno_owner_e [MAX_CTRL-1:0] owner_q;
  logic                      past_valid_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      open_q       <= 1'b0;
      open_apb_q   <= 1'b0;
      open_age_q   <= '0;
      jtag_wait_q  <= '0;
      apb_wait_q   <= '0;
      core_done_q  <= 1'b0;
      owner_q      <= {MAX_CTRL{OWNER_FREE}};
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
      owner_q      <= owner;
      core_done_q  <= core_open_q && core_rsp_valid_i;
      jtag_wait_q  <= (jtag_valid_i && !jtag_ready) ? jtag_wait_q + 1'b1 : '0;
      apb_wait_q   <= (apb_valid_i && !apb_ready) ? apb_wait_q + 1'b1 : '0;
      if (jtag_ready || apb_ready) begin
        open_q     <= 1'b1;
        open_apb_q <= apb_ready;
        open_age_q <= '0;
      end else if (jtag_rsp_valid || apb_rsp_valid) begin
        open_q <= 1'b0;
      end else if (open_q) begin
        open_age_q <= open_age_q + 1'b1;
      end
    end
  end

  // Forwarded request decode
  logic       [         3:0] page;
  logic       [        11:0] offset;
  logic                      to_ctrl;
  logic       [  CTRL_W-1:0] ctrl;
  sno_owner_e                source_owner;
  logic                      owner_only;
  logic                      run_command;
  logic       [MAX_CTRL-1:0] run_mask;
  logic       [MAX_CTRL-1:0] source_owns;

  always_comb begin
    page = core_req.addr[15:12];
    offset = {core_req.addr[11:2], 2'b00};
    to_ctrl = (page != '0) && (page <= 4'(NUM_CTRL));
    ctrl = CTRL_W'(page - 4'd1);
    source_owner = (core_req.source == SRC_APB) ? OWNER_APB : OWNER_JTAG;
    owner_only = to_ctrl && (core_req.write || offset == CTRL_FIFO_POP);
    run_command  = (page == '0) && core_req.write &&
                   (offset == HUB_RUN_START || offset == HUB_RUN_ABORT);
    run_mask = core_req.wdata[MAX_CTRL-1:0];
    for (int n = 0; n < MAX_CTRL; n++) source_owns[n] = owner[n] == source_owner;
  end

  logic [MAX_CTRL-1:0] lock_moves_ok;

  always_comb begin
    for (int n = 0; n < MAX_CTRL; n++) begin
      lock_moves_ok[n] = !(owner_q[n] == OWNER_JTAG && owner[n] == OWNER_APB) &&
                         (!(owner_q[n] == OWNER_APB && owner[n] == OWNER_JTAG) || lock_forced[n]);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Ordering
  single_grant :
  assert property (@(posedge clk_i) !rst_n_i || !(jtag_ready && apb_ready));

  one_access_at_a_time :
  assert property (@(posedge clk_i) !rst_n_i || !open_q || jtag_rsp_valid || apb_rsp_valid ||
    (!jtag_ready && !apb_ready));

  response_to_open_source :
  assert property (@(posedge clk_i) !rst_n_i ||
    ((!jtag_rsp_valid || (open_q && !open_apb_q)) && (!apb_rsp_valid || (open_q && open_apb_q))));

  // Exclusive ownership
  owner_only_forwarded :
  assert property (@(posedge clk_i) !rst_n_i || !core_req_valid || !owner_only ||
    owner[ctrl] == source_owner);

  run_only_owned :
  assert property (@(posedge clk_i) !rst_n_i || !core_req_valid || !run_command ||
    (run_mask & ~source_owns) == '0);

  lock_taken_only_by_force :
  assert property (@(posedge clk_i) !rst_n_i || !past_valid_q || (&lock_moves_ok));

  absent_locks_free :
  assert property (@(posedge clk_i) !rst_n_i || (owner[MAX_CTRL-1:NUM_CTRL] == '0));

  // Progress
  access_answered_in_time :
  assert property (@(posedge clk_i) !rst_n_i || !open_q || open_age_q <= TIMER_W'(ACCESS_MAX));

  jtag_served_in_time :
  assert property (@(posedge clk_i) !rst_n_i || jtag_wait_q <= TIMER_W'(WAIT_MAX));

  apb_served_in_time :
  assert property (@(posedge clk_i) !rst_n_i || apb_wait_q <= TIMER_W'(WAIT_MAX));

  idle_grants_at_once :
  assert property (@(posedge clk_i) !rst_n_i || open_q || !(jtag_valid_i || apb_valid_i) ||
    jtag_ready || apb_ready);

  answer_passed_on :
  assert property (@(posedge clk_i) !rst_n_i || !core_done_q || jtag_rsp_valid || apb_rsp_valid);

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always @(posedge clk_i) begin
    if (rst_n_i) begin
      cover_forward_owned : cover (core_req_valid && owner_only && core_req.source == SRC_APB);
      cover_run_owned : cover (core_req_valid && run_command && run_mask[1:0] == 2'b11);
      cover_force : cover (lock_forced[1]);
      cover_jtag_long_wait : cover (jtag_wait_q == TIMER_W'(WAIT_MAX));
      cover_apb_long_wait : cover (apb_wait_q == TIMER_W'(WAIT_MAX));
      cover_long_access : cover (open_q && open_age_q == TIMER_W'(ACCESS_MAX));
    end
  end

endmodule
