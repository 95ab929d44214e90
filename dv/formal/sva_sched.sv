// ============================================================================
// sva_sched.sv : scheduler weight, release, message order and run end checks
// ============================================================================

module sno_sva_sched #(
    parameter sno_pkg::sno_cfg_t CFG = sno_pkg::SNO_CFG_DEFAULT,
    parameter type sb_down_t = sno_pkg::sno_sb_down_t,
    parameter type sb_up_t = sno_pkg::sno_sb_up_t,
    localparam int unsigned NUM_CTRL = int'(CFG.num_ctrl),
    localparam int unsigned CPC = int'(CFG.collars_per_ctrl),
    localparam int unsigned NUM_COLLARS = NUM_CTRL * CPC
) (
    input logic                             clk_i,
    input logic                             rst_n_i,
    input sb_down_t [         NUM_CTRL-1:0] sb_down_o,
    input logic     [         NUM_CTRL-1:0] sb_down_ready_i,
    input sb_up_t   [         NUM_CTRL-1:0] sb_up_i,
    input logic     [         NUM_CTRL-1:0] sb_up_ready_o,
    input logic     [      NUM_COLLARS-1:0] quiesce_req_o,
    input logic     [sno_pkg::BUDGET_W-1:0] weight_sum_o,
    input logic                             grant_i,
    input logic     [         NUM_CTRL-1:0] grant_sel_i,
    input logic     [sno_pkg::COLLAR_W-1:0] grant_collar_i,
    input logic                             run_start_i,
    input logic     [         NUM_CTRL-1:0] run_start_mask_i,
    input logic     [         NUM_CTRL-1:0] period_start_o,
    input logic     [         NUM_CTRL-1:0] running_o,
    input logic                             run_done_event_o
);

  import sno_pkg::*;

  // ==========================================================================
  // Observers
  // ==========================================================================

  logic [   NUM_CTRL-1:0]               up_take;
  logic [   NUM_CTRL-1:0]               down_take;
  logic [   NUM_CTRL-1:0]               admit_open_q;
  logic [   NUM_CTRL-1:0][COLLAR_W-1:0] admit_collar_q;
  logic [   NUM_CTRL-1:0]               aborted_q;
  logic [NUM_COLLARS-1:0]               held_q;
  logic [NUM_COLLARS-1:0]               released_q;
  logic [   BUDGET_W-1:0]               held_weight;

  always_comb begin
    held_weight = '0;
    for (int c = 0; c < NUM_CTRL; c++) begin
      up_take[c]   = sb_up_i[c].valid && sb_up_ready_o[c];
      down_take[c] = sb_down_o[c].valid && sb_down_ready_i[c];
      for (int k = 0; k < CPC; k++) begin
        if (held_q[c*CPC+k]) held_weight = held_weight + BUDGET_W'(CFG.collar[c*CPC+k].weight);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      admit_open_q   <= '0;
      admit_collar_q <= '0;
      aborted_q      <= '0;
      held_q         <= '0;
      released_q     <= '0;
    end else begin
      for (int c = 0; c < NUM_CTRL; c++) begin
        if (up_take[c] && sb_up_i[c].kind == SB_ADMIT) begin
          admit_open_q[c]   <= 1'b1;
          admit_collar_q[c] <= sb_up_i[c].collar;
        end
        if (down_take[c]) begin
          unique case (sb_down_o[c].kind)
            SB_START: aborted_q[c] <= 1'b0;
            SB_ABORT: aborted_q[c] <= 1'b1;
            SB_GRANT, SB_DENY: admit_open_q[c] <= 1'b0;
            default: ;
          endcase
        end
        for (int k = 0; k < CPC; k++) begin
          released_q[c*CPC+k] <= up_take[c] && sb_up_i[c].kind == SB_RESULT &&
                                 sb_up_i[c].collar == COLLAR_W'(k);
          if (up_take[c] && sb_up_i[c].kind == SB_RESULT && sb_up_i[c].collar == COLLAR_W'(k)) begin
            held_q[c*CPC+k] <= 1'b0;
          end
          // A grant revoked by an abort is released by its denial
          if (down_take[c] && sb_down_o[c].kind == SB_DENY && sb_down_o[c].collar == COLLAR_W'(k)) begin
            held_q[c*CPC+k] <= 1'b0;
          end
          if (grant_i && grant_sel_i[c] && grant_collar_i == COLLAR_W'(k)) begin
            held_q[c*CPC+k] <= 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Runs
  // ==========================================================================

  // Each controller keeps the set it was started with, less those started
  // again since. The power-on run is taken from a rise of running that no
  // start of the cycle before explains, one cycle late, which no DONE can
  // precede, and forms a run of its own beside a start of that cycle.
  // Checking stops after a RUN_START that names a running controller, which
  // the hub refuses.
  logic [NUM_CTRL-1:0]               command_start;
  logic [NUM_CTRL-1:0]               command_q;
  logic [NUM_CTRL-1:0]               power_on_start;
  logic [NUM_CTRL-1:0]               running_q;
  logic [NUM_CTRL-1:0]               start_now;
  logic [NUM_CTRL-1:0]               done_now;
  logic [NUM_CTRL-1:0]               member_q;
  logic [NUM_CTRL-1:0][NUM_CTRL-1:0] mates_q;
  logic                              run_end;
  logic                              run_end_q;
  logic                              starts_legal_q;

  always_comb begin
    command_start  = period_start_o | (run_start_i ? run_start_mask_i : '0);
    power_on_start = running_o & ~running_q & ~command_q;
    start_now      = command_start | power_on_start;
    run_end        = 1'b0;
    for (int c = 0; c < NUM_CTRL; c++) begin
      done_now[c] = up_take[c] && sb_up_i[c].kind == SB_DONE && member_q[c];
    end
    for (int c = 0; c < NUM_CTRL; c++) begin
      if (done_now[c] && (mates_q[c] & member_q & ~done_now & ~start_now) == '0) run_end = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      command_q      <= '0;
      running_q      <= '0;
      member_q       <= '0;
      mates_q        <= '0;
      run_end_q      <= 1'b0;
      starts_legal_q <= 1'b1;
    end else begin
      if (run_start_i && (run_start_mask_i & running_o) != '0) starts_legal_q <= 1'b0;
      command_q <= command_start;
      running_q <= running_o;
      member_q  <= (member_q & ~done_now) | start_now;
      run_end_q <= run_end;
      for (int c = 0; c < NUM_CTRL; c++) begin
        if (command_start[c]) mates_q[c] <= command_start;
        else if (power_on_start[c]) mates_q[c] <= power_on_start;
        else mates_q[c] <= mates_q[c] & ~start_now;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  weight_sum_matches_grants_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) weight_sum_o == held_weight);

  result_releases_collar_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) (released_q & quiesce_req_o) == '0);

  run_done_at_run_end_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    starts_legal_q |-> run_done_event_o == run_end_q);

  for (genvar c = 0; c < NUM_CTRL; c++) begin : g_ctrl
    answer_only_to_admission_a :
    assert property (@(posedge clk_i) disable iff (!rst_n_i)
      sb_down_o[c].valid && (sb_down_o[c].kind == SB_GRANT || sb_down_o[c].kind == SB_DENY) |->
        admit_open_q[c] && sb_down_o[c].collar == admit_collar_q[c]);

    no_grant_after_abort_sent_a :
    assert property (@(posedge clk_i) disable iff (!rst_n_i)
      sb_down_o[c].valid && aborted_q[c] |-> sb_down_o[c].kind != SB_GRANT);
  end

endmodule

bind sno_sched sno_sva_sched #(
    .CFG      (CFG),
    .sb_down_t(sb_down_t),
    .sb_up_t  (sb_up_t)
) u_sva_sched (
    .clk_i           (clk_i),
    .rst_n_i         (rst_n_i),
    .sb_down_o       (sb_down_o),
    .sb_down_ready_i (sb_down_ready_i),
    .sb_up_i         (sb_up_i),
    .sb_up_ready_o   (sb_up_ready_o),
    .quiesce_req_o   (quiesce_req_o),
    .weight_sum_o    (weight_sum_o),
    .grant_i         (serve_grant),
    .grant_sel_i     (serve_sel),
    .grant_collar_i  (serve_collar),
    .run_start_i     (run_start_i),
    .run_start_mask_i(run_start_mask_i),
    .period_start_o  (period_start_o),
    .running_o       (running_o),
    .run_done_event_o(run_done_event_o)
);
