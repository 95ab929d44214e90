// ============================================================================
// sno_sched_admit.sv : admission queue served oldest first
// ============================================================================

module sno_sched_admit #(
    parameter sno_pkg::sno_cfg_t CFG = sno_pkg::SNO_CFG_DEFAULT,
    localparam int unsigned NUM_CTRL = int'(CFG.num_ctrl)
) (
    input  logic                                                clk_i,
    input  logic                                                rst_n_i,
    input  logic [         NUM_CTRL-1:0]                        push_i,
    input  logic [         NUM_CTRL-1:0][sno_pkg::COLLAR_W-1:0] push_collar_i,
    input  logic [         NUM_CTRL-1:0]                        remove_i,
    input  logic [         NUM_CTRL-1:0]                        eligible_i,
    input  logic                                                pop_i,
    output logic [         NUM_CTRL-1:0]                        pending_o,
    output logic [         NUM_CTRL-1:0][sno_pkg::COLLAR_W-1:0] collar_o,
    output logic                                                head_valid_o,
    output logic [         NUM_CTRL-1:0]                        head_o,
    output logic [  sno_pkg::CTRL_W-1:0]                        head_ctrl_o,
    output logic [sno_pkg::COLLAR_W-1:0]                        head_collar_o
);

  import sno_pkg::*;

  // ==========================================================================
  // State
  // ==========================================================================

  // older_q[i][j] is set when the request of controller j arrived before that
  // of controller i. Bits of entries that are not pending are don't-care.
  logic [NUM_CTRL-1:0]               pending_q;
  logic [NUM_CTRL-1:0][COLLAR_W-1:0] collar_q;
  logic [NUM_CTRL-1:0][NUM_CTRL-1:0] older_q;

  logic [NUM_CTRL-1:0]               candidate;
  logic [NUM_CTRL-1:0]               head;
  logic [NUM_CTRL-1:0]               taken;

  // ==========================================================================
  // Head selection
  // ==========================================================================

  assign candidate = pending_q & eligible_i;

  always_comb begin
    for (int i = 0; i < NUM_CTRL; i++) begin
      head[i] = candidate[i] && ((older_q[i] & candidate) == '0);
    end
  end

  always_comb begin
    head_ctrl_o   = '0;
    head_collar_o = '0;
    for (int i = 0; i < NUM_CTRL; i++) begin
      if (head[i]) begin
        head_ctrl_o   = CTRL_W'(i);
        head_collar_o = collar_q[i];
      end
    end
  end

  assign head_valid_o = |head;
  assign head_o       = head;
  assign pending_o    = pending_q;
  assign collar_o     = collar_q;
  assign taken        = remove_i | (pop_i ? head : '0);

  // ==========================================================================
  // Update
  // ==========================================================================

  // Requests that arrive together are ordered by controller index.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      pending_q <= '0;
      collar_q  <= '0;
      older_q   <= '0;
    end else begin
      for (int i = 0; i < NUM_CTRL; i++) begin
        if (push_i[i]) begin
          pending_q[i] <= 1'b1;
          collar_q[i]  <= push_collar_i[i];
        end else if (taken[i]) begin
          pending_q[i] <= 1'b0;
        end

        for (int j = 0; j < NUM_CTRL; j++) begin
          if (push_i[i]) begin
            older_q[i][j] <= pending_q[j] || (push_i[j] && (j < i));
          end else if (push_i[j]) begin
            older_q[i][j] <= 1'b0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar i = 0; i < NUM_CTRL; i++) begin : g_assert
    a_push_free :
    assert property (@(posedge clk_i) disable iff (!rst_n_i) push_i[i] |-> !pending_q[i])
    else $error("second admission queued for controller %0d", i);

    a_no_loop :
    assert property (@(posedge clk_i) disable iff (!rst_n_i) pending_q[i] |-> !older_q[i][i])
    else $error("admission of controller %0d is older than itself", i);
  end

  a_one_head :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) $onehot0(head))
  else $error("more than one admission at the head");

  a_head_exists :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) (candidate != '0) |-> head_valid_o)
  else $error("pending admissions but no head");

  a_pop_head :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) pop_i |-> head_valid_o)
  else $error("admission taken from an empty queue");
`endif

endmodule
