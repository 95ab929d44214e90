// ============================================================================
// sno_access_arb.sv : access arbiter, lock check and lock registers
// ============================================================================

module sno_access_arb #(
    parameter sno_pkg::sno_cfg_t CFG = sno_pkg::SNO_CFG_DEFAULT,
    parameter type acc_req_t = sno_pkg::sno_acc_req_t,
    parameter type acc_rsp_t = sno_pkg::sno_acc_rsp_t
) (
    input  logic                                        clk_i,
    input  logic                                        rst_n_i,
    input  logic                                        jtag_valid_i,
    input  acc_req_t                                    jtag_req_i,
    output logic                                        jtag_ready_o,
    output logic                                        jtag_rsp_valid_o,
    input  logic                                        apb_valid_i,
    input  acc_req_t                                    apb_req_i,
    output logic                                        apb_ready_o,
    output logic                                        apb_rsp_valid_o,
    output acc_rsp_t                                    rsp_o,
    output logic                                        core_req_valid_o,
    output acc_req_t                                    core_req_o,
    input  logic                                        core_req_ready_i,
    input  logic                                        core_rsp_valid_i,
    input  acc_rsp_t                                    core_rsp_i,
    output sno_pkg::sno_owner_e [sno_pkg::MAX_CTRL-1:0] owner_o,
    output logic                [sno_pkg::MAX_CTRL-1:0] lock_forced_o
);

  import sno_pkg::*;

  localparam int unsigned PAGE_W = 4;
  localparam int unsigned OFFSET_W = REG_ADDR_W - PAGE_W;
  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned MASK_LSB = 0;
  localparam int unsigned RELEASE_LSB = 8;
  localparam int unsigned FORCE_BIT = 31;
  localparam int unsigned NUM_CTRL = int'(CFG.num_ctrl);
  localparam logic [MAX_CTRL-1:0] CTRL_PRESENT = MAX_CTRL'((1 << NUM_CTRL) - 1);

  typedef enum logic [1:0] {
    ARB_IDLE,
    ARB_EXEC,
    ARB_FORWARD,
    ARB_WAIT
  } arb_state_e;

  arb_state_e                  state_q;
  acc_req_t                    cur_q;
  logic                        last_apb_q;
  sno_owner_e [  MAX_CTRL-1:0] owner_q;
  logic       [  MAX_CTRL-1:0] event_q;
  logic       [  MAX_CTRL-1:0] forced_q;
  logic                        core_valid_q;
  logic                        jtag_rsp_valid_q;
  logic                        apb_rsp_valid_q;
  acc_rsp_t                    rsp_q;

  logic                        grant_jtag;
  logic                        grant_apb;

  logic       [    PAGE_W-1:0] page;
  logic       [  OFFSET_W-1:0] page_offset;
  logic                        is_hub;
  logic                        is_ctrl;
  logic       [    CTRL_W-1:0] ctrl_index;
  sno_owner_e                  source_owner;
  logic       [  MAX_CTRL-1:0] owned;
  logic       [  MAX_CTRL-1:0] held_by_other;
  logic       [  MAX_CTRL-1:0] held_by_apb;
  logic       [  MAX_CTRL-1:0] write_mask;

  logic                        hit_lock_status;
  logic                        hit_lock_ctrl;
  logic                        hit_lock_event;
  logic                        hit_run;

  logic       [  MAX_CTRL-1:0] acquire;
  logic       [  MAX_CTRL-1:0] release_mask;
  logic                        force_free;
  logic       [  MAX_CTRL-1:0] forced;
  logic                        lock_conflict;

  logic                        local_answer;
  acc_rsp_t                    local_rsp;
  logic                        apply_lock_ctrl;
  logic                        apply_event_clear;
  logic       [REG_DATA_W-1:0] status_word;

  // ==========================================================================
  // Pick, alternating when both wait
  // ==========================================================================

  always_comb begin
    grant_jtag = 1'b0;
    grant_apb  = 1'b0;
    if (state_q == ARB_IDLE) begin
      if (jtag_valid_i && apb_valid_i) begin
        grant_apb  = !last_apb_q;
        grant_jtag = last_apb_q;
      end else begin
        grant_apb  = apb_valid_i;
        grant_jtag = jtag_valid_i;
      end
    end
  end

  assign jtag_ready_o = grant_jtag;
  assign apb_ready_o  = grant_apb;

  // ==========================================================================
  // Decode and lock check
  // ==========================================================================

  assign page         = cur_q.addr[REG_ADDR_W-1-:PAGE_W];
  assign page_offset  = {cur_q.addr[OFFSET_W-1:WORD_LSB], WORD_LSB'(0)};
  assign is_hub       = (page == '0);
  assign is_ctrl      = (page != '0) && (int'(page) <= NUM_CTRL);
  assign ctrl_index   = CTRL_W'(page - 1'b1);
  assign source_owner = (cur_q.source == SRC_APB) ? OWNER_APB : OWNER_JTAG;

  always_comb begin
    for (int n = 0; n < MAX_CTRL; n++) begin
      owned[n]         = (owner_q[n] == source_owner);
      held_by_other[n] = (owner_q[n] != OWNER_FREE) && (owner_q[n] != source_owner);
      held_by_apb[n]   = (owner_q[n] == OWNER_APB);
    end
  end

  assign hit_lock_status = is_hub && (page_offset == HUB_LOCK_STATUS);
  assign hit_lock_ctrl = is_hub && (page_offset == HUB_LOCK_CTRL);
  assign hit_lock_event = is_hub && (page_offset == HUB_LOCK_EVENT);
  assign hit_run         = is_hub && cur_q.write &&
                           ((page_offset == HUB_RUN_START) ||
                            (page_offset == HUB_RUN_ABORT));
  assign write_mask = cur_q.wdata[MASK_LSB+:MAX_CTRL];

  // Lock control. Masks name existing controllers only. Every check uses
  // the owners before the write, so a bit in both masks keeps the lock.
  assign acquire = cur_q.wdata[MASK_LSB+:MAX_CTRL] & CTRL_PRESENT;
  assign release_mask = cur_q.wdata[RELEASE_LSB+:MAX_CTRL] & CTRL_PRESENT;
  assign force_free = cur_q.wdata[FORCE_BIT];
  assign forced = (force_free && (cur_q.source == SRC_JTAG)) ? (acquire & held_by_apb) : '0;
  assign lock_conflict = |(acquire & held_by_other & ~forced) | |(release_mask & ~owned);

  always_comb begin
    status_word = '0;
    for (int n = 0; n < MAX_CTRL; n++) begin
      status_word[2*n+:2] = owner_q[n];
    end
  end

  always_comb begin
    local_answer      = 1'b1;
    local_rsp         = '0;
    local_rsp.status  = ST_OK;
    apply_lock_ctrl   = 1'b0;
    apply_event_clear = 1'b0;
    if (!is_hub && !is_ctrl) begin
      local_rsp.status = ST_DECODE;
    end else if (is_ctrl) begin
      if ((cur_q.write || (page_offset == CTRL_FIFO_POP)) && !owned[ctrl_index]) begin
        local_rsp.status = ST_LOCK;
      end else begin
        local_answer = 1'b0;
      end
    end else if (hit_lock_status) begin
      if (cur_q.write) local_rsp.status = ST_ILLEGAL;
      else local_rsp.rdata = status_word;
    end else if (hit_lock_ctrl) begin
      if (!cur_q.write) begin
        local_rsp.rdata = '0;
      end else if (force_free && (cur_q.source == SRC_APB)) begin
        local_rsp.status = ST_ILLEGAL;
      end else if (lock_conflict) begin
        local_rsp.status = ST_LOCK;
      end else begin
        apply_lock_ctrl = 1'b1;
      end
    end else if (hit_lock_event) begin
      if (cur_q.write) apply_event_clear = 1'b1;
      else local_rsp.rdata = REG_DATA_W'(event_q);
    end else if (hit_run && |(write_mask & ~owned)) begin
      local_rsp.status = ST_LOCK;
    end else begin
      local_answer = 1'b0;
    end
  end

  // ==========================================================================
  // Sequencing
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q          <= ARB_IDLE;
      cur_q            <= '0;
      last_apb_q       <= 1'b0;
      core_valid_q     <= 1'b0;
      jtag_rsp_valid_q <= 1'b0;
      apb_rsp_valid_q  <= 1'b0;
      rsp_q            <= '0;
    end else begin
      jtag_rsp_valid_q <= 1'b0;
      apb_rsp_valid_q  <= 1'b0;
      unique case (state_q)
        ARB_IDLE: begin
          if (grant_jtag) begin
            cur_q        <= jtag_req_i;
            cur_q.source <= SRC_JTAG;
            last_apb_q   <= 1'b0;
            state_q      <= ARB_EXEC;
          end else if (grant_apb) begin
            cur_q        <= apb_req_i;
            cur_q.source <= SRC_APB;
            last_apb_q   <= 1'b1;
            state_q      <= ARB_EXEC;
          end
        end
        ARB_EXEC: begin
          if (local_answer) begin
            rsp_q            <= local_rsp;
            jtag_rsp_valid_q <= (cur_q.source == SRC_JTAG);
            apb_rsp_valid_q  <= (cur_q.source == SRC_APB);
            state_q          <= ARB_IDLE;
          end else begin
            core_valid_q <= 1'b1;
            state_q      <= ARB_FORWARD;
          end
        end
        ARB_FORWARD: begin
          if (core_req_ready_i) begin
            core_valid_q <= 1'b0;
            state_q      <= ARB_WAIT;
          end
        end
        ARB_WAIT: begin
          if (core_rsp_valid_i) begin
            rsp_q            <= core_rsp_i;
            jtag_rsp_valid_q <= (cur_q.source == SRC_JTAG);
            apb_rsp_valid_q  <= (cur_q.source == SRC_APB);
            state_q          <= ARB_IDLE;
          end
        end
        default: state_q <= ARB_IDLE;
      endcase
    end
  end

  assign core_req_valid_o = core_valid_q;
  assign core_req_o       = cur_q;
  assign jtag_rsp_valid_o = jtag_rsp_valid_q;
  assign apb_rsp_valid_o  = apb_rsp_valid_q;
  assign rsp_o            = rsp_q;

  // ==========================================================================
  // Lock registers
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      owner_q  <= {MAX_CTRL{OWNER_FREE}};
      event_q  <= '0;
      forced_q <= '0;
    end else begin
      forced_q <= '0;
      if (state_q == ARB_EXEC && apply_lock_ctrl) begin
        for (int n = 0; n < MAX_CTRL; n++) begin
          if (acquire[n]) owner_q[n] <= source_owner;
          else if (release_mask[n]) owner_q[n] <= OWNER_FREE;
        end
        event_q  <= event_q | forced;
        forced_q <= forced;
      end else if (state_q == ARB_EXEC && apply_event_clear) begin
        event_q <= event_q & ~write_mask;
      end
    end
  end

  assign owner_o       = owner_q;
  assign lock_forced_o = forced_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  one_grant_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) !(grant_jtag && grant_apb))
  else $error("both sources granted");

  core_valid_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    core_valid_q && !core_req_ready_i |=> core_valid_q && $stable(
      cur_q
  ))
  else $error("core request withdrawn before it was taken");

  core_rsp_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) core_rsp_valid_i |-> state_q == ARB_WAIT)
  else $error("core response without a request");

  logic [MAX_CTRL-1:0] held;
  always_comb begin
    for (int n = 0; n < MAX_CTRL; n++) held[n] = (owner_q[n] != OWNER_FREE);
  end

  absent_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) (held & ~CTRL_PRESENT) == '0)
  else $error("lock of an absent controller taken");

  owner_encoding_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) owner_legal(owner_q))
  else $error("lock owner out of range");

  // A source passed over once is served next.
  no_double_pass_jtag_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    grant_apb && jtag_valid_i |-> !last_apb_q)
  else $error("JTAG passed over twice");

  no_double_pass_apb_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) grant_jtag && apb_valid_i |-> last_apb_q)
  else $error("APB passed over twice");

  function automatic logic owner_legal(sno_owner_e [MAX_CTRL-1:0] owners);
    for (int n = 0; n < MAX_CTRL; n++) begin
      if (owners[n] != OWNER_FREE && owners[n] != OWNER_JTAG && owners[n] != OWNER_APB) return 1'b0;
    end
    return 1'b1;
  endfunction
`endif

endmodule
