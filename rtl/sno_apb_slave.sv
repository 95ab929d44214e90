// ============================================================================
// sno_apb_slave.sv : APB4 slave for register access
// ============================================================================

module sno_apb_slave #(
    parameter type apb_req_t = sno_pkg::sno_apb_req_t,
    parameter type apb_rsp_t = sno_pkg::sno_apb_rsp_t,
    parameter type acc_req_t = sno_pkg::sno_acc_req_t,
    parameter type acc_rsp_t = sno_pkg::sno_acc_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_n_i,
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output logic     valid_o,
    output acc_req_t req_o,
    input  logic     ready_i,
    input  logic     rsp_valid_i,
    input  acc_rsp_t rsp_i
);

  import sno_pkg::*;

  localparam int unsigned STRB_W = REG_DATA_W / 8;

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_ISSUE,
    APB_WAIT,
    APB_DONE
  } apb_state_e;

  apb_state_e                  state_q;
  logic                        valid_q;
  acc_req_t                    req_q;
  logic                        pready_q;
  logic                        pslverr_q;
  logic       [REG_DATA_W-1:0] prdata_q;

  logic                        access_phase;
  logic                        strobe_illegal;

  // PPROT is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [           2:0] pprot_ignored;
  /* verilator lint_on UNUSEDSIGNAL */
  assign pprot_ignored  = apb_req_i.pprot;

  assign access_phase   = apb_req_i.psel && apb_req_i.penable;
  assign strobe_illegal = apb_req_i.pwrite && (apb_req_i.pstrb != {STRB_W{1'b1}});

  // ==========================================================================
  // Transfer
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q   <= APB_IDLE;
      valid_q   <= 1'b0;
      req_q     <= '0;
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
      unique case (state_q)
        APB_IDLE: begin
          if (access_phase) begin
            if (strobe_illegal) begin
              pready_q  <= 1'b1;
              pslverr_q <= 1'b1;
              state_q   <= APB_DONE;
            end else begin
              req_q.addr   <= apb_req_i.paddr;
              req_q.wdata  <= apb_req_i.pwrite ? apb_req_i.pwdata : '0;
              req_q.write  <= apb_req_i.pwrite;
              req_q.source <= SRC_APB;
              valid_q      <= 1'b1;
              state_q      <= APB_ISSUE;
            end
          end
        end
        APB_ISSUE: begin
          if (ready_i) begin
            valid_q <= 1'b0;
            state_q <= APB_WAIT;
          end
        end
        APB_WAIT: begin
          if (rsp_valid_i) begin
            pready_q  <= 1'b1;
            pslverr_q <= (rsp_i.status != ST_OK);
            prdata_q  <= (rsp_i.status == ST_OK) ? rsp_i.rdata : '0;
            state_q   <= APB_DONE;
          end
        end
        APB_DONE: state_q <= APB_IDLE;
        default:  state_q <= APB_IDLE;
      endcase
    end
  end

  assign valid_o = valid_q;
  assign req_o   = req_q;

  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = pready_q;
    apb_rsp_o.pslverr = pslverr_q;
    apb_rsp_o.prdata  = prdata_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  pready_in_access_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) pready_q |-> access_phase)
  else $error("PREADY outside an access phase");

  request_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    access_phase && !pready_q |=> access_phase && $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ) && $stable(
      apb_req_i.pwdata
  ))
  else $error("APB request changed during a wait state");

  valid_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    valid_q && !ready_i |=> valid_q && $stable(
      req_q
  ))
  else $error("request withdrawn before it was taken");

  rsp_when_waiting_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) rsp_valid_i |-> state_q == APB_WAIT)
  else $error("response without an access in flight");
`endif

endmodule
