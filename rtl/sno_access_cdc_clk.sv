// ============================================================================
// sno_access_cdc_clk.sv : core side of the access handshake
// ============================================================================

module sno_access_cdc_clk #(
    parameter type acc_req_t = sno_pkg::sno_acc_req_t,
    parameter type acc_rsp_t = sno_pkg::sno_acc_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_n_i,
    input  logic     req_i,
    input  logic     req_tag_i,
    input  acc_req_t req_word_i,
    output logic     ack_o,
    output logic     ack_tag_o,
    output acc_rsp_t ack_rsp_o,
    output logic     valid_o,
    output acc_req_t req_o,
    input  logic     ready_i,
    input  logic     rsp_valid_i,
    input  acc_rsp_t rsp_i
);

  import sno_pkg::*;

  localparam int unsigned SYNC_STAGES = 2;
  localparam int unsigned SETTLE_W = $clog2(SYNC_STAGES + 1);

  typedef enum logic [2:0] {
    CORE_SETTLE,
    CORE_IDLE,
    CORE_ISSUE,
    CORE_EXEC,
    CORE_ACK
  } core_state_e;

  core_state_e                state_q;
  logic        [SETTLE_W-1:0] settle_q;
  logic                       req_sync;
  logic                       abandoned_q;
  logic                       valid_q;
  acc_req_t                   req_q;
  logic                       ack_q;
  logic                       ack_tag_q;
  acc_rsp_t                   ack_rsp_q;

  // ==========================================================================
  // Request synchronizer
  // ==========================================================================

  sno_sync #(
      .RESET_VALUE(1'b0)
  ) u_req_sync (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .d_i    (req_i),
      .q_o    (req_sync)
  );

  // ==========================================================================
  // Handshake and execution
  // ==========================================================================

  // After a reset the synchronizer needs SYNC_STAGES cycles before req_sync
  // shows the request. A request seen high at the end of that wait was
  // already high when the reset ended, so it is answered NOT_READY and not
  // executed. A request that falls while it executes is finished and its
  // result dropped.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q     <= CORE_SETTLE;
      settle_q    <= '0;
      abandoned_q <= 1'b0;
      valid_q     <= 1'b0;
      req_q       <= '0;
      ack_q       <= 1'b0;
      ack_tag_q   <= 1'b0;
      ack_rsp_q   <= '0;
    end else begin
      unique case (state_q)
        CORE_SETTLE: begin
          if (settle_q == SETTLE_W'(SYNC_STAGES)) begin
            if (req_sync) begin
              ack_q            <= 1'b1;
              ack_tag_q        <= req_tag_i;
              ack_rsp_q.status <= ST_NOT_READY;
              ack_rsp_q.rdata  <= '0;
              state_q          <= CORE_ACK;
            end else begin
              state_q <= CORE_IDLE;
            end
          end else begin
            settle_q <= settle_q + SETTLE_W'(1);
          end
        end
        CORE_IDLE: begin
          if (req_sync) begin
            req_q        <= req_word_i;
            req_q.source <= SRC_JTAG;
            ack_tag_q    <= req_tag_i;
            valid_q      <= 1'b1;
            abandoned_q  <= 1'b0;
            state_q      <= CORE_ISSUE;
          end
        end
        CORE_ISSUE: begin
          if (!req_sync) abandoned_q <= 1'b1;
          if (ready_i) begin
            valid_q <= 1'b0;
            state_q <= CORE_EXEC;
          end
        end
        CORE_EXEC: begin
          if (!req_sync) abandoned_q <= 1'b1;
          if (rsp_valid_i) begin
            if (abandoned_q || !req_sync) begin
              state_q <= CORE_IDLE;
            end else begin
              ack_q     <= 1'b1;
              ack_rsp_q <= rsp_i;
              state_q   <= CORE_ACK;
            end
          end
        end
        CORE_ACK: begin
          if (!req_sync) begin
            ack_q   <= 1'b0;
            state_q <= CORE_IDLE;
          end
        end
        default: state_q <= CORE_IDLE;
      endcase
    end
  end

  assign valid_o   = valid_q;
  assign req_o     = req_q;
  assign ack_o     = ack_q;
  assign ack_tag_o = ack_tag_q;
  assign ack_rsp_o = ack_rsp_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  valid_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    valid_q && !ready_i |=> valid_q && $stable(
      req_q
  ))
  else $error("request withdrawn before it was taken");

  rsp_when_executing_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) rsp_valid_i |-> state_q == CORE_EXEC)
  else $error("response without an access in flight");

  ack_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) ack_q && $past(
      ack_q
  ) |-> $stable(
      ack_rsp_q
  ) && $stable(
      ack_tag_q
  ))
  else $error("acknowledge data changed while the acknowledge is high");
`endif

endmodule
