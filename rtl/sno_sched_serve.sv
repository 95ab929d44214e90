// ============================================================================
// sno_sched_serve.sv : admission head service, budget and quiesce
// ============================================================================

module sno_sched_serve #(
    parameter sno_pkg::sno_cfg_t CFG = sno_pkg::SNO_CFG_DEFAULT,
    localparam int unsigned NUM_CTRL = int'(CFG.num_ctrl),
    localparam int unsigned NUM_COLLARS = int'(CFG.num_ctrl) * int'(CFG.collars_per_ctrl),
    localparam int unsigned TABLE_AW = (NUM_COLLARS > 1) ? sno_pkg::clog2(NUM_COLLARS) : 1,
    localparam int unsigned TIMEOUT_W = 16
) (
    input logic clk_i,
    input logic rst_n_i,

    // Settings
    input logic [sno_pkg::BUDGET_W-1:0] budget_i,
    input logic [        TIMEOUT_W-1:0] quiesce_timeout_i,
    input logic [         NUM_CTRL-1:0] aborting_i,

    // Head of the admission queue
    input  logic                         head_valid_i,
    input  logic [         NUM_CTRL-1:0] head_i,
    input  logic [sno_pkg::COLLAR_W-1:0] head_collar_i,
    input  logic [sno_pkg::WEIGHT_W-1:0] head_weight_i,
    input  logic [         TABLE_AW-1:0] head_index_i,
    output logic                         pop_o,

    // Repair entry of the head
    input sno_pkg::sno_repair_t table_rdata_i,

    // Decision
    output logic                                         busy_o,
    output logic                                         grant_o,
    output logic                                         deny_o,
    output sno_pkg::sno_err_e                            reason_o,
    output logic                 [         NUM_CTRL-1:0] sel_o,
    output logic                 [sno_pkg::COLLAR_W-1:0] collar_o,
    output sno_pkg::sno_repair_t                         repair_o,

    // Granted collars
    input  logic [         NUM_CTRL-1:0]                        release_i,
    output logic [         NUM_CTRL-1:0][sno_pkg::COLLAR_W-1:0] granted_collar_o,
    output logic [sno_pkg::BUDGET_W-1:0]                        weight_sum_o,

    // Functional clients
    output logic [NUM_COLLARS-1:0] quiesce_req_o,
    input  logic [NUM_COLLARS-1:0] quiesce_ack_i,

    // Acknowledge watch messages
    output logic                  [NUM_CTRL-1:0] watch_valid_o,
    output sno_pkg::sno_sb_down_e [NUM_CTRL-1:0] watch_kind_o,
    input  logic                  [NUM_CTRL-1:0] watch_taken_i,
    output logic                  [NUM_CTRL-1:0] watch_granted_o
);

  import sno_pkg::*;

  localparam int unsigned CPC = int'(CFG.collars_per_ctrl);
  localparam int unsigned SUM_W = BUDGET_W;

  function automatic logic [TABLE_AW-1:0] table_index(int unsigned ctrl,
                                                      logic [COLLAR_W-1:0] collar);
    return TABLE_AW'(ctrl * CPC + int'(collar));
  endfunction

  // ==========================================================================
  // Declarations
  // ==========================================================================

  typedef enum logic [1:0] {
    SERVE_IDLE    = 2'd0,
    SERVE_BUDGET  = 2'd1,
    SERVE_QUIESCE = 2'd2
  } serve_state_e;

  serve_state_e serve_q;
  logic [NUM_CTRL-1:0] serve_sel_q;
  logic [COLLAR_W-1:0] serve_collar_q;
  logic [WEIGHT_W-1:0] serve_weight_q;
  logic [TABLE_AW-1:0] serve_index_q;
  logic [TIMEOUT_W-1:0] serve_timer_q;
  logic serve_loaded_q;
  sno_repair_t serve_repair_q;

  logic [NUM_CTRL-1:0][COLLAR_W-1:0] granted_collar_q;
  logic [NUM_CTRL-1:0][WEIGHT_W-1:0] held_q;
  logic [SUM_W-1:0] weight_sum_q;
  logic [NUM_COLLARS-1:0] quiesce_q;
  logic [NUM_COLLARS-1:0] ack_q;
  logic [(1 << TABLE_AW)-1:0] ack_padded;

  logic queue_pop;
  logic serve_grant, serve_deny;
  sno_err_e serve_reason;
  logic serve_ack;
  logic serve_raise;
  logic serve_fits;
  logic [SUM_W-1:0] release_sum;
  logic [NUM_CTRL-1:0] granted_ack;
  logic [NUM_CTRL-1:0][MAX_COLLARS_PER_CTRL-1:0] ack_grid;
  logic [NUM_CTRL-1:0] watch_granted;

  // ==========================================================================
  // Service of the head
  // ==========================================================================

  assign queue_pop = (serve_q == SERVE_IDLE) && head_valid_i;

  // Padded to a power of two so that every index reads a defined bit
  assign ack_padded = (1 << TABLE_AW)'(ack_q);
  assign serve_ack = ack_padded[serve_index_q];
  assign serve_fits = ({1'b0, weight_sum_q} + (SUM_W + 1)'(serve_weight_q))
                      <= (SUM_W + 1)'(budget_i);

  assign serve_raise = (serve_q == SERVE_BUDGET) && !serve_deny && serve_loaded_q && serve_fits
                       && !serve_ack;

  always_comb begin
    serve_grant  = 1'b0;
    serve_deny   = 1'b0;
    serve_reason = ERR_NONE;
    if (serve_q != SERVE_IDLE && |(aborting_i & serve_sel_q)) begin
      serve_deny   = 1'b1;
      serve_reason = ERR_ABORTED;
    end else if (serve_q == SERVE_QUIESCE) begin
      if (serve_ack) begin
        serve_grant = 1'b1;
      end else if (serve_timer_q >= quiesce_timeout_i) begin
        serve_deny   = 1'b1;
        serve_reason = ERR_QUIESCE_TIMEOUT;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      serve_q        <= SERVE_IDLE;
      serve_sel_q    <= '0;
      serve_collar_q <= '0;
      serve_weight_q <= '0;
      serve_index_q  <= '0;
      serve_timer_q  <= '0;
      serve_loaded_q <= 1'b0;
      serve_repair_q <= '0;
    end else begin
      unique case (serve_q)
        SERVE_IDLE: begin
          if (queue_pop) begin
            serve_q        <= SERVE_BUDGET;
            serve_sel_q    <= head_i;
            serve_collar_q <= head_collar_i;
            serve_weight_q <= head_weight_i;
            serve_index_q  <= head_index_i;
            serve_loaded_q <= 1'b0;
          end
        end

        // A collar is quiesced only once its acknowledge from the previous
        // use has fallen, so a late acknowledge is never taken for a new one.
        SERVE_BUDGET: begin
          if (!serve_loaded_q) begin
            serve_repair_q <= table_rdata_i;
            serve_loaded_q <= 1'b1;
          end
          if (serve_deny) begin
            serve_q <= SERVE_IDLE;
          end else if (serve_raise) begin
            serve_q       <= SERVE_QUIESCE;
            serve_timer_q <= '0;
          end
        end

        SERVE_QUIESCE: begin
          if (serve_grant || serve_deny) serve_q <= SERVE_IDLE;
          else serve_timer_q <= serve_timer_q + 1'b1;
        end

        default: serve_q <= SERVE_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Weight and quiesce
  // ==========================================================================

  always_comb begin
    release_sum = '0;
    for (int c = 0; c < NUM_CTRL; c++) begin
      if (release_i[c]) release_sum = release_sum + SUM_W'(held_q[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      weight_sum_q     <= '0;
      held_q           <= '0;
      granted_collar_q <= '0;
      quiesce_q        <= '0;
      ack_q            <= '0;
    end else begin
      ack_q        <= quiesce_ack_i;
      weight_sum_q <= weight_sum_q + (serve_grant ? SUM_W'(serve_weight_q) : '0) - release_sum;

      for (int c = 0; c < NUM_CTRL; c++) begin
        if (release_i[c]) begin
          held_q[c]                                      <= '0;
          quiesce_q[table_index(c, granted_collar_q[c])] <= 1'b0;
        end
      end

      if (serve_raise) quiesce_q[serve_index_q] <= 1'b1;
      if ((serve_q == SERVE_QUIESCE) && serve_deny) quiesce_q[serve_index_q] <= 1'b0;

      for (int c = 0; c < NUM_CTRL; c++) begin
        if (serve_grant && serve_sel_q[c]) begin
          held_q[c]           <= serve_weight_q;
          granted_collar_q[c] <= serve_collar_q;
        end
      end
    end
  end

  // ==========================================================================
  // Acknowledge watch per controller
  // ==========================================================================

  always_comb begin
    ack_grid = '0;
    for (int c = 0; c < NUM_CTRL; c++) begin
      for (int k = 0; k < CPC; k++) ack_grid[c][k] = ack_q[c*CPC+k];
      granted_ack[c] = ack_grid[c][granted_collar_q[c]];
    end
  end

  for (genvar c = 0; c < NUM_CTRL; c++) begin : g_watch
    sno_sched_quiesce #(
        .TIMEOUT_W(TIMEOUT_W)
    ) u_watch (
        .clk_i      (clk_i),
        .rst_n_i    (rst_n_i),
        .grant_i    (serve_grant && serve_sel_q[c]),
        .release_i  (release_i[c]),
        .ack_i      (granted_ack[c]),
        .timeout_i  (quiesce_timeout_i),
        .msg_valid_o(watch_valid_o[c]),
        .msg_kind_o (watch_kind_o[c]),
        .msg_taken_i(watch_taken_i[c]),
        .granted_o  (watch_granted[c])
    );
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign pop_o            = queue_pop;
  assign busy_o           = serve_q != SERVE_IDLE;
  assign grant_o          = serve_grant;
  assign deny_o           = serve_deny;
  assign reason_o         = serve_reason;
  assign sel_o            = serve_sel_q;
  assign collar_o         = serve_collar_q;
  assign repair_o         = serve_repair_q;
  assign granted_collar_o = granted_collar_q;
  assign weight_sum_o     = weight_sum_q;
  assign quiesce_req_o    = quiesce_q;
  assign watch_granted_o  = watch_granted;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [SUM_W-1:0] held_total;
  always_comb begin
    held_total = '0;
    for (int c = 0; c < NUM_CTRL; c++) held_total = held_total + SUM_W'(held_q[c]);
  end

  a_weight_sum :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) weight_sum_q == held_total)
  else $error("weight sum %0d differs from the granted weight %0d", weight_sum_q, held_total);

  a_weight_budget :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) weight_sum_q <= budget_i)
  else $error("weight sum %0d above budget %0d", weight_sum_q, budget_i);

  for (genvar c = 0; c < NUM_CTRL; c++) begin : g_assert
    a_granted_quiesced :
    assert property (@(posedge clk_i) disable iff (!rst_n_i)
        watch_granted[c] |-> quiesce_q[table_index(
        c, granted_collar_q[c]
    )])
    else $error("controller %0d holds a grant without quiesce", c);

    a_held_granted :
    assert property (@(posedge clk_i) disable iff (!rst_n_i)
        !watch_granted[c] |-> (held_q[c] == '0))
    else $error("controller %0d holds weight without a grant", c);
  end

  a_grant_fits :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      serve_grant |-> ({1'b0, weight_sum_q} + (SUM_W + 1)'(serve_weight_q)) <= (SUM_W + 1)'(budget_i))
  else $error("grant above budget");
`endif

endmodule
