// ============================================================================
// sno_access_cdc_tck.sv : TAP side of the access handshake
// ============================================================================

module sno_access_cdc_tck #(
    parameter type acc_req_t    = sno_pkg::sno_acc_req_t,
    parameter type acc_rsp_t    = sno_pkg::sno_acc_rsp_t,
    parameter type access_in_t  = sno_pkg::sno_access_in_t,
    parameter type access_out_t = sno_pkg::sno_access_out_t
) (
    input  logic        tck_i,
    input  logic        rst_n_i,
    input  logic        core_rst_n_i,
    input  logic        capture_i,
    output access_out_t capture_word_o,
    input  logic        update_i,
    input  access_in_t  update_word_i,
    output logic        req_o,
    output logic        req_tag_o,
    output acc_req_t    req_word_o,
    input  logic        ack_i,
    input  logic        ack_tag_i,
    input  acc_rsp_t    ack_rsp_i
);

  import sno_pkg::*;

  // The request is bit 1 of the phase
  typedef enum logic [1:0] {
    PHASE_IDLE = 2'b00,
    PHASE_ARM  = 2'b01,
    PHASE_REQ  = 2'b10
  } phase_e;

  phase_e                       phase_q;
  logic                         alive_q;
  logic                         tag_q;
  acc_req_t                     word_q;
  acc_rsp_t                     result_q;
  logic                         launched_q;
  logic                         overrun_q;
  logic                         reported_pending_q;

  logic                         link_rst_n;
  logic                         core_up;
  logic                         core_ready;
  logic                         ack_sync;
  logic                         pending;
  logic                         ack_match;
  logic                         launch;
  logic                         refuse;
  sno_status_e                  capture_status;
  logic        [REG_DATA_W-1:0] capture_rdata;

  // ==========================================================================
  // Synchronizers
  // ==========================================================================

  assign link_rst_n = rst_n_i && core_rst_n_i;

  // core_up falls with the core reset, however short, and rises on the second
  // tck edge after it. It is synchronized again for the flops that decide on
  // it, because it falls between tck edges.
  sno_rst_sync u_core_up_sync (
      .clk_i  (tck_i),
      .rst_n_i(link_rst_n),
      .rst_n_o(core_up)
  );

  sno_sync #(
      .RESET_VALUE(1'b0)
  ) u_core_ready_sync (
      .clk_i  (tck_i),
      .rst_n_i(rst_n_i),
      .d_i    (core_up),
      .q_o    (core_ready)
  );

  // The core reset also clears the acknowledge synchronizer. It drops ack_i
  // and resets the tag and response behind it at once, and the two flops
  // would otherwise still show the old acknowledge next to reset values for
  // up to two tck edges. The release is safe because ack_i stays low until
  // the core has settled after its reset.
  sno_sync #(
      .RESET_VALUE(1'b0)
  ) u_ack_sync (
      .clk_i  (tck_i),
      .rst_n_i(link_rst_n),
      .d_i    (ack_i),
      .q_o    (ack_sync)
  );

  // ==========================================================================
  // Capture-DR word
  // ==========================================================================

  assign pending = (phase_q != PHASE_IDLE);

  always_comb begin
    capture_rdata = '0;
    if (!core_ready) begin
      capture_status = ST_NOT_READY;
    end else if (pending) begin
      capture_status = ST_PENDING;
    end else if (!launched_q) begin
      capture_status = ST_IDLE;
    end else begin
      capture_status = sno_status_e'(result_q.status);
      capture_rdata  = result_q.rdata;
    end
  end

  always_comb begin
    capture_word_o         = '0;
    capture_word_o.tag     = tag_q;
    capture_word_o.overrun = overrun_q;
    capture_word_o.status  = capture_status;
    capture_word_o.rdata   = capture_rdata;
  end

  // ==========================================================================
  // Launch and refusal at Update-DR
  // ==========================================================================

  // A scan whose capture saw PENDING may not launch, even when the access
  // has finished since, because its result has not been read yet.
  assign refuse = update_i && !update_word_i.poll && (pending || reported_pending_q);
  assign launch = update_i && !update_word_i.poll && !pending && !reported_pending_q;
  assign ack_match = ack_sync && (ack_tag_i == tag_q);

  always_ff @(posedge tck_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      overrun_q          <= 1'b0;
      reported_pending_q <= 1'b0;
    end else if (capture_i) begin
      overrun_q          <= 1'b0;
      reported_pending_q <= (capture_status == ST_PENDING);
    end else if (refuse) begin
      overrun_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Core reset since launch
  // ==========================================================================

  // Set at launch and cleared by a core reset of any length, so a pulse that
  // falls between the launch and the request is not missed. core_ready lags
  // a pulse by two edges, so core_up also gates the set and a launch on the
  // first two edges after a short pulse is not served. Both are low until
  // after the release of the clear, so a set never meets that release.
  always_ff @(posedge tck_i or negedge link_rst_n) begin
    if (!link_rst_n) begin
      alive_q <= 1'b0;
    end else if (launch && core_ready && core_up) begin
      alive_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Four-phase handshake
  // ==========================================================================

  always_ff @(posedge tck_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      phase_q    <= PHASE_IDLE;
      tag_q      <= 1'b0;
      word_q     <= '0;
      result_q   <= '0;
      launched_q <= 1'b0;
    end else begin
      unique case (phase_q)
        PHASE_IDLE: begin
          if (launch) begin
            tag_q           <= !tag_q;
            launched_q      <= 1'b1;
            word_q.addr     <= update_word_i.addr;
            word_q.wdata    <= update_word_i.wdata;
            word_q.write    <= update_word_i.write;
            word_q.source   <= SRC_JTAG;
            result_q.status <= ST_NOT_READY;
            result_q.rdata  <= '0;
            if (core_ready) phase_q <= PHASE_ARM;
          end
        end
        PHASE_ARM: begin
          // A core reset clears alive_q and ack_sync between tck edges, so each
          // phase bit is decided alone and any mix of sampled values leaves a
          // state that ends NOT_READY. The result already reads NOT_READY.
          phase_q <= phase_e'({alive_q && !ack_sync, alive_q && ack_sync});
        end
        PHASE_REQ: begin
          if (ack_match) begin
            result_q <= ack_rsp_i;
            phase_q  <= PHASE_IDLE;
          end else if (ack_sync) begin
            // Not expected (ack_tag_match_a). Drop the request, wait for the
            // acknowledge to fall, and ask again.
            phase_q <= PHASE_ARM;
          end
        end
        // Both bits are set only by a core reset that clears alive_q and
        // ack_sync at an edge in PHASE_ARM. The request stays high, and the
        // core answers it NOT_READY when it leaves reset.
        default: phase_q <= PHASE_REQ;
      endcase
    end
  end

  assign req_o      = phase_q[1];
  assign req_tag_o  = tag_q;
  assign req_word_o = word_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  req_word_stable_a :
  assert property (@(posedge tck_i) disable iff (!rst_n_i) req_o |=> !req_o || ($stable(
      word_q
  ) && $stable(
      tag_q
  )))
  else $error("request word changed while the request is high");

  req_after_ack_low_a :
  assert property (@(posedge tck_i) disable iff (!rst_n_i) $rose(req_o) |-> !$past(ack_sync))
  else $error("request raised while the acknowledge is high");

  // The core acknowledges only the request in flight, also across its reset
  ack_tag_match_a :
  assert property (@(posedge tck_i) disable iff (!rst_n_i)
    (phase_q == PHASE_REQ) && ack_sync |-> ack_tag_i == tag_q)
  else $error("acknowledge for another tag");

  one_action_a :
  assert property (@(posedge tck_i) disable iff (!rst_n_i) !(capture_i && update_i))
  else $error("capture and update in one cycle");

  logic result_not_ready;
  assign result_not_ready = (result_q.status == ST_NOT_READY) && (result_q.rdata == '0);

  phase_legal_a :
  assert property (@(posedge tck_i) disable iff (!rst_n_i)
    phase_q inside {PHASE_IDLE, PHASE_ARM, PHASE_REQ})
  else $error("phase out of range");

  req_after_reset_a :
  assert property (@(posedge tck_i) disable iff (!rst_n_i) $rose(req_o) |-> $past(alive_q))
  else $error("request raised after a core reset since its launch");

  launch_not_ready_a :
  assert property (@(posedge tck_i) disable iff (!rst_n_i)
    launch && !core_ready |=> (phase_q == PHASE_IDLE) && result_not_ready)
  else $error("launch while the core is not ready not ended NOT_READY");

  arm_drop_a :
  assert property (@(posedge tck_i) disable iff (!rst_n_i)
    (phase_q == PHASE_ARM) ##1 (phase_q == PHASE_IDLE) |-> result_not_ready)
  else $error("access dropped before its request not ended NOT_READY");
`endif

endmodule
