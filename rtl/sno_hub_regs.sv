// ============================================================================
// sno_hub_regs.sv : hub page registers
// ============================================================================

module sno_hub_regs #(
    parameter sno_pkg::sno_cfg_t CFG = sno_pkg::SNO_CFG_DEFAULT,
    parameter type acc_req_t = sno_pkg::sno_acc_req_t,
    parameter type acc_rsp_t = sno_pkg::sno_acc_rsp_t,
    parameter bit HAS_FUSE = 1'b0,
    localparam int unsigned NUM_CTRL = int'(CFG.num_ctrl),
    localparam int unsigned NUM_COLLARS = int'(CFG.num_ctrl) * int'(CFG.collars_per_ctrl),
    localparam int unsigned TABLE_AW = (NUM_COLLARS > 1) ? sno_pkg::clog2(NUM_COLLARS) : 1,
    localparam int unsigned TIMEOUT_W = 16,
    localparam int unsigned WATCHDOG_W = 32,
    localparam int unsigned PERIOD_W = sno_pkg::PERIOD_W
) (
    input logic clk_i,
    input logic rst_n_i,

    // Register access
    input  logic     req_valid_i,
    input  acc_req_t req_i,
    output logic     rsp_valid_o,
    output acc_rsp_t rsp_o,

    // Scheduler
    output logic                         run_start_o,
    output logic [         NUM_CTRL-1:0] run_start_mask_o,
    output logic                         run_start_infield_o,
    output logic                         run_abort_o,
    output logic [         NUM_CTRL-1:0] run_abort_mask_o,
    output logic [sno_pkg::BUDGET_W-1:0] budget_o,
    output logic [        TIMEOUT_W-1:0] quiesce_timeout_o,
    output logic [       WATCHDOG_W-1:0] watchdog_o,
    input  logic [         NUM_CTRL-1:0] running_i,
    input  logic [         NUM_CTRL-1:0] done_i,
    input  logic [         NUM_CTRL-1:0] error_i,
    input  logic [sno_pkg::BUDGET_W-1:0] weight_sum_i,
    input  logic                         watchdog_event_i,
    input  logic                         run_done_event_i,
    input  logic                         run_error_event_i,

    // Network and locks
    input logic [ sno_pkg::COUNT_W-1:0] retry_count_i,
    input logic [ sno_pkg::COUNT_W-1:0] link_count_i,
    input logic [ sno_pkg::COUNT_W-1:0] drop_count_i,
    input logic                         link_error_i,
    input logic [sno_pkg::MAX_CTRL-1:0] lock_forced_i,

    // Repair table
    output logic                                table_req_o,
    output logic                 [TABLE_AW-1:0] table_raddr_o,
    input  logic                                table_gnt_i,
    input  logic                                table_rvalid_i,
    input  sno_pkg::sno_repair_t                table_rdata_i,

    // Fuse unit. Without one (HAS_FUSE clear) the defaults hold, the repair
    // is ready at once and every fuse command is refused.
    output logic                                       fuse_program_o,
    output logic                                       fuse_readback_o,
    output logic                                       fuse_reload_o,
    input  sno_pkg::sno_err_e                          fuse_error_i = sno_pkg::ERR_NONE,
    input  logic                                       fuse_busy_i = 1'b0,
    input  logic                                       fuse_chain_busy_i = 1'b0,
    input  logic                                       fuse_loaded_i = 1'b1,
    input  logic              [  sno_pkg::COUNT_W-1:0] fuse_warn_i = '0,
    input  logic                                       fuse_event_i = 1'b0,
    input  logic                                       chain_event_i = 1'b0,
    input  logic              [sno_pkg::GCOLLAR_W-1:0] chain_first_i = '0,
    input  logic                                       chain_mismatch_i = 1'b0,
    input  logic                                       chain_broken_i = 1'b0,
    input  logic              [       NUM_COLLARS-1:0] repair_held_i = '1,

    // Period timer and transparent fails
    output logic [        NUM_CTRL-1:0] period_mask_o,
    output logic [        PERIOD_W-1:0] period_o,
    output logic                        period_restart_o,
    output logic                        period_hold_o,
    input  logic [        NUM_CTRL-1:0] period_start_i,
    input  logic [sno_pkg::COUNT_W-1:0] period_started_i,
    input  logic [sno_pkg::COUNT_W-1:0] period_skipped_i,
    input  logic                        period_skip_event_i,
    input  logic                        transp_fail_event_i,

    // Status
    output logic irq_o,
    output logic error_o,
    output logic repair_ready_o
);

  import sno_pkg::*;

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int unsigned WORD_SEL_W = 2;
  localparam logic [REG_DATA_W-1:0] CONFIG_VALUE = REG_DATA_W'({
    CFG.ring_stages, CFG.spare_cols, CFG.spare_rows, CFG.collars_per_ctrl, CFG.num_ctrl
  });
  localparam logic [INT_W-1:0] INT_ERROR_MASK =
      INT_W'((1 << INT_LINK) | (1 << INT_WATCHDOG) | (1 << INT_FUSE) | (1 << INT_RUN_ERROR)
             | (1 << INT_CHAIN) | (1 << INT_TRANSP_FAIL));
  localparam logic [INT_W-1:0] INT_PERIOD_HOLD =
      INT_W'((1 << INT_TRANSP_FAIL) | (1 << INT_RUN_ERROR) | (1 << INT_WATCHDOG));
  localparam logic [MAX_CTRL-1:0] CTRL_PRESENT = MAX_CTRL'((1 << NUM_CTRL) - 1);
  localparam int unsigned HELD_WORDS = 4;
  localparam int unsigned HELD_W = HELD_WORDS * REG_DATA_W;

  typedef enum logic [1:0] {
    REGS_IDLE   = 2'd0,
    REGS_TABLE  = 2'd1,
    REGS_RETURN = 2'd2
  } regs_state_e;

  // ==========================================================================
  // State
  // ==========================================================================

  regs_state_e                  state_q;
  logic                         rsp_valid_q;
  acc_rsp_t                     rsp_q;
  logic        [  TABLE_AW-1:0] table_index_q;
  logic        [WORD_SEL_W-1:0] table_word_q;

  logic        [  BUDGET_W-1:0] budget_q;
  logic        [ TIMEOUT_W-1:0] quiesce_timeout_q;
  logic        [WATCHDOG_W-1:0] watchdog_q;
  logic        [     INT_W-1:0] int_status_q;
  logic        [     INT_W-1:0] int_enable_q;
  logic                         start_q;
  logic        [  NUM_CTRL-1:0] start_mask_q;
  logic                         start_infield_q;
  logic                         abort_q;
  logic        [  NUM_CTRL-1:0] abort_mask_q;
  logic                         program_q;
  logic                         readback_q;
  logic                         reload_q;
  logic                         loaded_before_q;
  logic        [  NUM_CTRL-1:0] period_mask_q;
  logic        [  PERIOD_W-1:0] period_q;
  logic                         period_restart_q;

  // ==========================================================================
  // Decode
  // ==========================================================================

  logic        [          11:0] offset;
  logic                         write;
  logic        [REG_DATA_W-1:0] wdata;
  logic                         is_repair;
  logic        [           7:0] repair_row;
  logic                         repair_in_range;
  logic        [  MAX_CTRL-1:0] wmask;
  sno_status_e                  status;
  logic        [REG_DATA_W-1:0] rdata;
  logic                         take_table;
  logic do_start, do_abort, do_budget, do_timeout, do_watchdog;
  logic do_int_clear, do_int_enable;
  logic do_program, do_readback, do_reload;
  logic do_period_mask, do_period;
  logic [NUM_CTRL-1:0] active;
  logic                fuse_command_busy;
  logic [  HELD_W-1:0] held_padded;

  // The page is decoded by the router and the source by the lock checks
  logic                unused_request;
  assign unused_request = ^{req_i.addr[REG_ADDR_W-1:12], req_i.addr[1:0], req_i.source};

  assign offset = {req_i.addr[11:2], 2'b00};
  assign write = req_i.write;
  assign wdata = req_i.wdata;
  assign wmask = wdata[MAX_CTRL-1:0];
  assign is_repair = (offset >= HUB_REPAIR_BASE);
  assign repair_row = 8'(offset[11:4] - HUB_REPAIR_BASE[11:4]);
  assign repair_in_range = (int'(repair_row) < NUM_COLLARS);
  assign held_padded = HELD_W'(repair_held_i);

  // A run the period timer starts in this cycle is not yet in running_i, so
  // it is added here to keep every BUSY rule exact.
  assign active = running_i | period_start_i;

  // A readback or reload may not meet a run. The power-on run starts in the
  // cycle loaded rises, before running shows it, so the commands also wait
  // one cycle after loaded.
  assign fuse_command_busy = fuse_busy_i || !fuse_loaded_i || !loaded_before_q || (active != '0);

  always_comb begin
    status         = ST_OK;
    rdata          = '0;
    take_table     = 1'b0;
    do_start       = 1'b0;
    do_abort       = 1'b0;
    do_budget      = 1'b0;
    do_timeout     = 1'b0;
    do_watchdog    = 1'b0;
    do_int_clear   = 1'b0;
    do_int_enable  = 1'b0;
    do_program     = 1'b0;
    do_readback    = 1'b0;
    do_reload      = 1'b0;
    do_period_mask = 1'b0;
    do_period      = 1'b0;

    if (is_repair) begin
      if (!repair_in_range) status = ST_DECODE;
      else if (write) status = ST_ILLEGAL;
      else take_table = 1'b1;
    end else begin
      unique case (offset)
        HUB_ID: begin
          rdata = HUB_ID_VALUE;
          if (write) status = ST_ILLEGAL;
        end

        HUB_CONFIG: begin
          rdata = CONFIG_VALUE;
          if (write) status = ST_ILLEGAL;
        end

        HUB_RUN_START: begin
          if (write) begin
            if ((wmask & ~CTRL_PRESENT) != '0) status = ST_ILLEGAL;
            else if ((NUM_CTRL'(wmask) & active) != '0) status = ST_BUSY;
            else if (!fuse_loaded_i || fuse_chain_busy_i) status = ST_BUSY;
            else do_start = 1'b1;
          end
        end

        HUB_RUN_ABORT: begin
          if (write) begin
            if ((wmask & ~CTRL_PRESENT) != '0) status = ST_ILLEGAL;
            else do_abort = 1'b1;
          end
        end

        HUB_RUN_STATUS: begin
          rdata[7:0]   = 8'(running_i);
          rdata[15:8]  = 8'(done_i);
          rdata[23:16] = 8'(error_i);
          if (write) status = ST_ILLEGAL;
        end

        HUB_BUDGET: begin
          rdata = REG_DATA_W'(budget_q);
          if (write) begin
            if (active != '0) status = ST_BUSY;
            else do_budget = 1'b1;
          end
        end

        HUB_QUIESCE_TIMEOUT: begin
          rdata      = REG_DATA_W'(quiesce_timeout_q);
          do_timeout = write;
        end

        HUB_WATCHDOG: begin
          rdata       = watchdog_q;
          do_watchdog = write;
        end

        HUB_WEIGHT_SUM: begin
          rdata = REG_DATA_W'(weight_sum_i);
          if (write) status = ST_ILLEGAL;
        end

        HUB_INT_STATUS: begin
          rdata        = REG_DATA_W'(int_status_q);
          do_int_clear = write;
        end

        HUB_INT_ENABLE: begin
          rdata         = REG_DATA_W'(int_enable_q);
          do_int_enable = write;
        end

        HUB_NET_RETRY: begin
          rdata = retry_count_i;
          if (write) status = ST_ILLEGAL;
        end

        HUB_NET_LINK: begin
          rdata = link_count_i;
          if (write) status = ST_ILLEGAL;
        end

        HUB_NET_DROP: begin
          rdata = drop_count_i;
          if (write) status = ST_ILLEGAL;
        end

        // One command bit per write
        HUB_FUSE_CTRL: begin
          if (write) begin
            if (wdata == '0) status = ST_OK;
            else if (!$onehot(wdata) || wdata[REG_DATA_W-1:FUSE_CMD_RELOAD+1] != '0 || !HAS_FUSE)
              status = ST_ILLEGAL;
            else if (wdata[FUSE_CMD_PROGRAM] && (fuse_busy_i || !fuse_loaded_i)) status = ST_BUSY;
            else if (!wdata[FUSE_CMD_PROGRAM] && fuse_command_busy) status = ST_BUSY;
            else begin
              do_program  = wdata[FUSE_CMD_PROGRAM];
              do_readback = wdata[FUSE_CMD_READBACK];
              do_reload   = wdata[FUSE_CMD_RELOAD];
            end
          end
        end

        HUB_FUSE_STATUS: begin
          rdata[3:0] = fuse_error_i;
          rdata[4]   = fuse_busy_i;
          rdata[5]   = fuse_loaded_i;
          if (write) status = ST_ILLEGAL;
        end

        HUB_FUSE_WARN: begin
          rdata = fuse_warn_i;
          if (write) status = ST_ILLEGAL;
        end

        HUB_FUSE_CHAIN: begin
          rdata[GCOLLAR_W-1:0] = chain_first_i;
          rdata[8]             = chain_mismatch_i;
          rdata[9]             = chain_broken_i;
          if (write) status = ST_ILLEGAL;
        end

        HUB_REPAIR_HELD_BASE, HUB_REPAIR_HELD_BASE + 12'h4, HUB_REPAIR_HELD_BASE + 12'h8,
            HUB_REPAIR_HELD_BASE + 12'hC: begin
          rdata = held_padded[offset[3:2]*REG_DATA_W+:REG_DATA_W];
          if (write) status = ST_ILLEGAL;
        end

        HUB_PERIOD_MASK: begin
          rdata[NUM_CTRL-1:0] = period_mask_q;
          if (write) begin
            if ((wdata & ~REG_DATA_W'(CTRL_PRESENT)) != '0) status = ST_ILLEGAL;
            else do_period_mask = 1'b1;
          end
        end

        HUB_PERIOD: begin
          rdata[PERIOD_W-1:0] = period_q;
          if (write) begin
            if (wdata[REG_DATA_W-1:PERIOD_W] != '0) status = ST_ILLEGAL;
            else do_period = 1'b1;
          end
        end

        HUB_PERIOD_STARTED: begin
          rdata = period_started_i;
          if (write) status = ST_ILLEGAL;
        end

        HUB_PERIOD_SKIPPED: begin
          rdata = period_skipped_i;
          if (write) status = ST_ILLEGAL;
        end

        default: status = ST_DECODE;
      endcase
    end

    if (status != ST_OK) rdata = '0;
  end

  // ==========================================================================
  // Access sequencing
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q       <= REGS_IDLE;
      rsp_valid_q   <= 1'b0;
      rsp_q         <= '0;
      table_index_q <= '0;
      table_word_q  <= '0;
    end else begin
      rsp_valid_q <= 1'b0;
      unique case (state_q)
        REGS_IDLE: begin
          if (req_valid_i) begin
            if (take_table) begin
              state_q       <= REGS_TABLE;
              table_index_q <= TABLE_AW'(repair_row);
              table_word_q  <= offset[WORD_SEL_W+1:2];
            end else begin
              rsp_valid_q  <= 1'b1;
              rsp_q.status <= status;
              rsp_q.rdata  <= rdata;
            end
          end
        end

        REGS_TABLE: begin
          if (table_gnt_i) state_q <= REGS_RETURN;
        end

        REGS_RETURN: begin
          if (table_rvalid_i) begin
            state_q      <= REGS_IDLE;
            rsp_valid_q  <= 1'b1;
            rsp_q.status <= ST_OK;
            rsp_q.rdata  <= repair_word(table_rdata_i, table_word_q);
          end
        end

        default: state_q <= REGS_IDLE;
      endcase
    end
  end

  function automatic logic [REG_DATA_W-1:0] repair_word(sno_repair_t entry,
                                                        logic [WORD_SEL_W-1:0] word);
    logic [REG_DATA_W-1:0] value;
    value = '0;
    unique case (word)
      2'd0: begin
        value[13:0]  = entry.rows[0];
        value[29:16] = entry.rows[1];
      end
      2'd1: begin
        value[13:0]  = entry.rows[2];
        value[29:16] = entry.rows[3];
      end
      2'd2: begin
        value[9:0]   = entry.cols[0];
        value[25:16] = entry.cols[1];
      end
      default: begin
        value[0]   = entry.applied;
        value[2:1] = entry.status;
      end
    endcase
    return value;
  endfunction

  assign table_req_o   = (state_q == REGS_TABLE);
  assign table_raddr_o = table_index_q;

  // ==========================================================================
  // Registers
  // ==========================================================================

  logic [INT_W-1:0] int_set;

  always_comb begin
    int_set                  = '0;
    int_set[INT_LINK]        = link_error_i;
    int_set[INT_LOCK_FORCED] = |lock_forced_i;
    int_set[INT_WATCHDOG]    = watchdog_event_i;
    int_set[INT_RUN_DONE]    = run_done_event_i;
    int_set[INT_RUN_ERROR]   = run_error_event_i;
    int_set[INT_FUSE]        = fuse_event_i;
    int_set[INT_CHAIN]       = chain_event_i;
    int_set[INT_TRANSP_FAIL] = transp_fail_event_i;
    int_set[INT_PERIOD_SKIP] = period_skip_event_i;
  end

  // A fuse command still on its way to the fuse unit holds the period timer
  // back, so the chain never moves under a run the timer starts.
  logic period_fuse_hold;

  assign period_fuse_hold = !fuse_loaded_i || fuse_busy_i || program_q || readback_q || reload_q;

  // A source that fires in the cycle of a W1C write stays set
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      budget_q          <= BUDGET_RESET;
      quiesce_timeout_q <= QUIESCE_TIMEOUT_RESET;
      watchdog_q        <= '0;
      int_status_q      <= '0;
      int_enable_q      <= '0;
      start_q           <= 1'b0;
      start_mask_q      <= '0;
      start_infield_q   <= 1'b0;
      abort_q           <= 1'b0;
      abort_mask_q      <= '0;
      program_q         <= 1'b0;
      readback_q        <= 1'b0;
      reload_q          <= 1'b0;
      loaded_before_q   <= 1'b0;
      period_mask_q     <= '0;
      period_q          <= '0;
      period_restart_q  <= 1'b0;
    end else begin
      start_q          <= 1'b0;
      period_restart_q <= 1'b0;
      abort_q          <= 1'b0;
      program_q        <= 1'b0;
      readback_q       <= 1'b0;
      reload_q         <= 1'b0;
      loaded_before_q  <= fuse_loaded_i;
      if (req_valid_i && (state_q == REGS_IDLE)) begin
        if (do_program) program_q <= 1'b1;
        if (do_readback) readback_q <= 1'b1;
        if (do_reload) reload_q <= 1'b1;
        if (do_start) begin
          start_q         <= 1'b1;
          start_mask_q    <= NUM_CTRL'(wmask);
          start_infield_q <= wdata[RUN_START_INFIELD];
        end
        if (do_abort) begin
          abort_q      <= 1'b1;
          abort_mask_q <= NUM_CTRL'(wmask);
        end
        if (do_budget) budget_q <= wdata[BUDGET_W-1:0];
        if (do_timeout) quiesce_timeout_q <= wdata[TIMEOUT_W-1:0];
        if (do_watchdog) watchdog_q <= wdata;
        if (do_int_enable) int_enable_q <= wdata[INT_W-1:0];
        if (do_period_mask) period_mask_q <= wdata[NUM_CTRL-1:0];
        if (do_period) begin
          period_q         <= wdata[PERIOD_W-1:0];
          period_restart_q <= 1'b1;
        end
      end

      int_status_q <= (int_status_q
                       & ~((req_valid_i && (state_q == REGS_IDLE) && do_int_clear)
                           ? wdata[INT_W-1:0] : '0))
                      | int_set;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign rsp_valid_o         = rsp_valid_q;
  assign rsp_o               = rsp_q;
  assign run_start_o         = start_q;
  assign run_start_mask_o    = start_mask_q;
  assign run_start_infield_o = start_infield_q;
  assign run_abort_o         = abort_q;
  assign run_abort_mask_o    = abort_mask_q;
  assign budget_o            = budget_q;
  assign quiesce_timeout_o   = quiesce_timeout_q;
  assign watchdog_o          = watchdog_q;
  assign fuse_program_o      = program_q;
  assign fuse_readback_o     = readback_q;
  assign fuse_reload_o       = reload_q;
  assign repair_ready_o      = &repair_held_i;
  assign irq_o               = |(int_status_q & int_enable_q);
  assign error_o             = |(int_status_q & INT_ERROR_MASK);
  assign period_mask_o       = period_mask_q;
  assign period_o            = period_q;
  assign period_restart_o    = period_restart_q;
  assign period_hold_o       = period_fuse_hold || ((int_status_q & INT_PERIOD_HOLD) != '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_one_access :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      req_valid_i |-> (state_q == REGS_IDLE) && !rsp_valid_q)
  else $error("hub register access while another is open");

  a_ready_is_all_held :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) repair_ready_o == (&repair_held_i))
  else $error("repair_ready_o differs from the AND of the held bits");

  a_chain_command_not_running :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      readback_q || reload_q |-> (running_i == '0) && fuse_loaded_i)
  else $error("fuse readback or reload issued while a controller runs");

  a_no_start_during_chain :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      start_q |-> !fuse_chain_busy_i && fuse_loaded_i)
  else $error("run started while the repair chain moves");

  a_period_start_allowed :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      period_start_i != '0 |-> fuse_loaded_i && !fuse_busy_i && !readback_q && !reload_q &&
                               ((int_status_q & INT_PERIOD_HOLD) == '0) &&
                               (period_start_i == period_mask_q))
  else $error("period run started while the fuse unit or an interrupt forbids it");

  a_period_start_not_written :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      period_start_i != '0 |-> !(start_q && ((start_mask_q & period_start_i) != '0)))
  else $error("period run started on a controller of the RUN_START just executed");

  a_period_restart_only_by_write :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) !period_restart_q |-> period_q == $past(
      period_q
  ))
  else $error("PERIOD changed without a write");
`endif

endmodule
