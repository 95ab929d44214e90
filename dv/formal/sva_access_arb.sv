// ============================================================================
// sva_access_arb.sv : access order, lock and service checks
// ============================================================================

module sno_sva_access_arb #(
    parameter sno_pkg::sno_cfg_t CFG       = sno_pkg::SNO_CFG_DEFAULT,
    parameter type               acc_req_t = sno_pkg::sno_acc_req_t
) (
    input logic                                        clk_i,
    input logic                                        rst_n_i,
    input logic                                        jtag_valid_i,
    input logic                                        jtag_ready_o,
    input logic                                        jtag_rsp_valid_o,
    input logic                                        apb_valid_i,
    input logic                                        apb_ready_o,
    input logic                                        apb_rsp_valid_o,
    input logic                                        core_req_valid_o,
    input acc_req_t                                    core_req_o,
    input logic                                        core_rsp_valid_i,
    input sno_pkg::sno_owner_e [sno_pkg::MAX_CTRL-1:0] owner_o,
    input logic                [sno_pkg::MAX_CTRL-1:0] lock_forced_o
);

  import sno_pkg::*;

  localparam int unsigned NUM_CTRL = int'(CFG.num_ctrl);

  // ==========================================================================
  // Observers
  // ==========================================================================

  logic                      open_q;
  logic                      open_apb_q;
  logic                      core_open_q;
  logic                      core_done_q;
  sno_owner_e [MAX_CTRL-1:0] owner_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      open_q      <= 1'b0;
      open_apb_q  <= 1'b0;
      core_open_q <= 1'b0;
      core_done_q <= 1'b0;
      owner_q     <= {MAX_CTRL{OWNER_FREE}};
    end else begin
      owner_q <= owner_o;
      if (jtag_ready_o || apb_ready_o) begin
        open_q     <= 1'b1;
        open_apb_q <= apb_ready_o;
      end else if (jtag_rsp_valid_o || apb_rsp_valid_o) begin
        open_q <= 1'b0;
      end
      if (core_req_valid_o) core_open_q <= 1'b1;
      else if (core_rsp_valid_i) core_open_q <= 1'b0;
      core_done_q <= core_open_q && core_rsp_valid_i;
    end
  end

  logic       [         3:0] page;
  logic       [        11:0] offset;
  logic                      owner_only;
  logic                      run_command;
  logic       [  CTRL_W-1:0] ctrl;
  sno_owner_e                source_owner;
  logic       [MAX_CTRL-1:0] source_owns;
  logic       [MAX_CTRL-1:0] lock_moves_ok;

  always_comb begin
    page = core_req_o.addr[15:12];
    offset = {core_req_o.addr[11:2], 2'b00};
    ctrl = CTRL_W'(page - 4'd1);
    source_owner = (core_req_o.source == SRC_APB) ? OWNER_APB : OWNER_JTAG;
    owner_only   = (page != '0) && (int'(page) <= NUM_CTRL) &&
                   (core_req_o.write || offset == CTRL_FIFO_POP);
    run_command  = (page == '0) && core_req_o.write &&
                   (offset == HUB_RUN_START || offset == HUB_RUN_ABORT);
    for (int n = 0; n < MAX_CTRL; n++) begin
      source_owns[n] = owner_o[n] == source_owner;
      lock_moves_ok[n] = !(owner_q[n] == OWNER_JTAG && owner_o[n] == OWNER_APB) &&
                         (!(owner_q[n] == OWNER_APB && owner_o[n] == OWNER_JTAG) || lock_forced_o[n]);
    end
  end

  // ==========================================================================
  // Ordering
  // ==========================================================================

  single_grant_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) !(jtag_ready_o && apb_ready_o));

  one_access_at_a_time_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    open_q && !jtag_rsp_valid_o && !apb_rsp_valid_o |-> !jtag_ready_o && !apb_ready_o);

  response_to_open_source_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    (jtag_rsp_valid_o |-> open_q && !open_apb_q) and (apb_rsp_valid_o |-> open_q && open_apb_q));

  // ==========================================================================
  // Exclusive ownership
  // ==========================================================================

  owner_only_forwarded_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    core_req_valid_o && owner_only |-> owner_o[ctrl] == source_owner);

  run_only_owned_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    core_req_valid_o && run_command |-> (core_req_o.wdata[MAX_CTRL-1:0] & ~source_owns) == '0);

  lock_taken_only_by_force_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) &lock_moves_ok);

  // ==========================================================================
  // Progress
  // ==========================================================================

  // The bound in cycles depends on how fast the core answers, so here the
  // service is checked step by step: an idle arbiter grants a waiting source
  // at once and a core answer is passed on in the next cycle.
  idle_grants_at_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    !open_q && (jtag_valid_i || apb_valid_i) |-> jtag_ready_o || apb_ready_o);

  answer_passed_on_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    core_done_q |-> jtag_rsp_valid_o || apb_rsp_valid_o);

endmodule

bind sno_access_arb sno_sva_access_arb #(
    .CFG      (CFG),
    .acc_req_t(acc_req_t)
) u_sva_access_arb (
    .clk_i           (clk_i),
    .rst_n_i         (rst_n_i),
    .jtag_valid_i    (jtag_valid_i),
    .jtag_ready_o    (jtag_ready_o),
    .jtag_rsp_valid_o(jtag_rsp_valid_o),
    .apb_valid_i     (apb_valid_i),
    .apb_ready_o     (apb_ready_o),
    .apb_rsp_valid_o (apb_rsp_valid_o),
    .core_req_valid_o(core_req_valid_o),
    .core_req_o      (core_req_o),
    .core_rsp_valid_i(core_rsp_valid_i),
    .owner_o         (owner_o),
    .lock_forced_o   (lock_forced_o)
);
