// ============================================================================
// sno_sched_quiesce.sv : acknowledge watch of one granted collar
// ============================================================================

module sno_sched_quiesce #(
    parameter int unsigned TIMEOUT_W = 16
) (
    input  logic                                  clk_i,
    input  logic                                  rst_n_i,
    input  logic                                  grant_i,
    input  logic                                  release_i,
    input  logic                                  ack_i,
    input  logic                  [TIMEOUT_W-1:0] timeout_i,
    output logic                                  msg_valid_o,
    output sno_pkg::sno_sb_down_e                 msg_kind_o,
    input  logic                                  msg_taken_i,
    output logic                                  granted_o
);

  import sno_pkg::*;

  // ==========================================================================
  // State
  // ==========================================================================

  typedef enum logic [1:0] {
    WATCH_IDLE   = 2'd0,
    WATCH_ACTIVE = 2'd1,
    WATCH_PAUSED = 2'd2,
    WATCH_LOST   = 2'd3
  } watch_state_e;

  watch_state_e state_q;
  logic [TIMEOUT_W-1:0] timer_q;
  logic msg_valid_q;
  sno_sb_down_e msg_kind_q;
  logic slot_free;

  // A message waits in the slot until the down register takes it, and the
  // next state change that needs a message waits for the slot.
  assign slot_free   = !msg_valid_q || msg_taken_i;
  assign msg_valid_o = msg_valid_q;
  assign msg_kind_o  = msg_kind_q;
  assign granted_o   = (state_q != WATCH_IDLE);

  // ==========================================================================
  // Watch
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q     <= WATCH_IDLE;
      timer_q     <= '0;
      msg_valid_q <= 1'b0;
      msg_kind_q  <= SB_PAUSE;
    end else begin
      if (msg_taken_i) msg_valid_q <= 1'b0;

      if (release_i) begin
        state_q     <= WATCH_IDLE;
        msg_valid_q <= 1'b0;
      end else begin
        unique case (state_q)
          WATCH_IDLE: begin
            if (grant_i) state_q <= WATCH_ACTIVE;
          end

          WATCH_ACTIVE: begin
            if (!ack_i && slot_free) begin
              state_q     <= WATCH_PAUSED;
              timer_q     <= '0;
              msg_valid_q <= 1'b1;
              msg_kind_q  <= SB_PAUSE;
            end
          end

          // The timer holds while the acknowledge is back, so a RESUME that
          // waits for the slot is never turned into ABORT_COLLAR.
          WATCH_PAUSED: begin
            if (ack_i) begin
              if (slot_free) begin
                state_q     <= WATCH_ACTIVE;
                msg_valid_q <= 1'b1;
                msg_kind_q  <= SB_RESUME;
              end
            end else if (timer_q >= timeout_i) begin
              if (slot_free) begin
                state_q     <= WATCH_LOST;
                msg_valid_q <= 1'b1;
                msg_kind_q  <= SB_ABORT_COLLAR;
              end
            end else begin
              timer_q <= timer_q + 1'b1;
            end
          end

          default: ;
        endcase
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_grant_idle :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) grant_i |-> (state_q == WATCH_IDLE))
  else $error("grant of a collar while the previous grant is open");

  a_taken_valid :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) msg_taken_i |-> msg_valid_q)
  else $error("collar message taken from an empty slot");

  a_resume_after_pause :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      msg_valid_q && (msg_kind_q == SB_RESUME) |-> (state_q == WATCH_ACTIVE))
  else $error("RESUME queued outside the active state");
`endif

endmodule
