// ============================================================================
// sva_sched.sv : scheduler weight, release and message order checks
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
    input logic     [sno_pkg::COLLAR_W-1:0] grant_collar_i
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
  // Properties
  // ==========================================================================

  weight_sum_matches_grants_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) weight_sum_o == held_weight);

  result_releases_collar_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) (released_q & quiesce_req_o) == '0);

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
    .clk_i          (clk_i),
    .rst_n_i        (rst_n_i),
    .sb_down_o      (sb_down_o),
    .sb_down_ready_i(sb_down_ready_i),
    .sb_up_i        (sb_up_i),
    .sb_up_ready_o  (sb_up_ready_o),
    .quiesce_req_o  (quiesce_req_o),
    .weight_sum_o   (weight_sum_o),
    .grant_i        (serve_grant),
    .grant_sel_i    (serve_sel),
    .grant_collar_i (serve_collar)
);
