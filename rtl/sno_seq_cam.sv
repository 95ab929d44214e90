// ============================================================================
// sno_seq_cam.sv : CAM match-line operations and invalidate sweep
// ============================================================================

module sno_seq_cam #(
    parameter type op_t = sno_pkg::sno_seq_op_t
) (
    input  logic                           clk_i,
    input  logic                           rst_n_i,
    // Collar
    input  logic                           start_i,
    input  logic                           run_i,
    input  logic [sno_pkg::CAM_ADDR_W-1:0] entries_m1_i,
    input  logic [   sno_pkg::WIDTH_W-1:0] width_m1_i,
    // Run control
    input  logic                           hold_i,
    input  logic                           abort_i,
    // Issued operation, ahead of the output register
    output logic                           issue_o,
    output op_t                            op_o,
    output logic                           check_o,
    output logic                           busy_o,
    output logic                           done_o,
    output logic                           sweeping_o,
    output logic                           restore_o,
    // Resume point
    output logic [    sno_pkg::PAIR_W-1:0] resume_pair_o,
    output logic [    sno_pkg::ELEM_W-1:0] resume_element_o,
    output logic [   sno_pkg::OPIDX_W-1:0] resume_op_o,
    output logic [    sno_pkg::ADDR_W-1:0] resume_sweep_o
);

  import sno_pkg::*;

  // ==========================================================================
  // Position
  // ==========================================================================

  typedef enum logic [2:0] {
    CAM_IDLE,
    CAM_LOAD,
    CAM_RUN,
    CAM_SWEEP,
    CAM_DONE
  } state_e;

  // Elements M1 to M6, and the element number the sweep writes carry
  localparam logic [2:0] M1 = 3'd0;
  localparam logic [2:0] M2 = 3'd1;
  localparam logic [2:0] M3 = 3'd2;
  localparam logic [2:0] M4 = 3'd3;
  localparam logic [2:0] M5 = 3'd4;
  localparam logic [2:0] M6 = 3'd5;
  localparam logic [2:0] SWEEP_ELEMENT = 3'd6;

  // Background runs: 0101..., 1010..., all zeros, all ones
  localparam logic [1:0] LAST_RUN = 2'd3;
  localparam logic [1:0] FIRST_SOLID_RUN = 2'd2;

  localparam int unsigned INDEX_W = WIDTH_W;

  state_e               state_q;
  logic   [        1:0] run_q;
  logic   [        2:0] element_q;
  logic   [        1:0] step_q;
  logic   [INDEX_W-1:0] index_q;
  logic   [INDEX_W-1:0] entries_m1_q;
  logic   [INDEX_W-1:0] width_m1_q;
  logic                 run_tail_q;
  logic                 sweep_tail_q;
  logic                 working;

  // ==========================================================================
  // Element end
  // ==========================================================================

  logic   [        1:0] last_step;
  logic                 last_index;
  logic                 element_end;
  logic                 run_end;
  logic                 final_op;
  logic                 issue;
  logic                 sweep_issue;
  logic                 sweep_end;

  always_comb begin
    unique case (element_q)
      M4, M5:  last_step = 2'd2;
      M6:      last_step = 2'd1;
      default: last_step = 2'd0;
    endcase
    unique case (element_q)
      M2:      last_index = 1'b1;
      M3:      last_index = index_q == width_m1_q;
      M5:      last_index = index_q == '0;
      default: last_index = index_q == entries_m1_q;
    endcase
  end

  assign element_end = step_q == last_step && last_index;
  assign run_end     = element_end && (run_q < FIRST_SOLID_RUN ? element_q == M3 : element_q == M6);
  assign final_op    = run_end && run_q == LAST_RUN;
  assign issue       = state_q == CAM_RUN && !hold_i && !abort_i;
  assign sweep_issue = state_q == CAM_SWEEP;
  assign sweep_end   = index_q == entries_m1_q;
  assign working     = state_q == CAM_LOAD || state_q == CAM_RUN || state_q == CAM_SWEEP;

  // ==========================================================================
  // State
  // ==========================================================================

  // An abort in the load cycle sweeps too, so every aborted run leaves all
  // entries invalid.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q      <= CAM_IDLE;
      run_q        <= '0;
      element_q    <= M1;
      step_q       <= '0;
      index_q      <= '0;
      entries_m1_q <= '0;
      width_m1_q   <= '0;
    end else if (start_i) begin
      state_q      <= run_i ? CAM_LOAD : CAM_IDLE;
      run_q        <= '0;
      element_q    <= M1;
      step_q       <= '0;
      index_q      <= '0;
      entries_m1_q <= INDEX_W'(entries_m1_i);
      width_m1_q   <= width_m1_i;
    end else begin
      unique case (state_q)
        CAM_LOAD, CAM_RUN: begin
          if (abort_i) begin
            state_q <= CAM_SWEEP;
            index_q <= '0;
          end else if (state_q == CAM_LOAD) begin
            state_q <= CAM_RUN;
          end else if (issue) begin
            if (final_op) begin
              state_q <= CAM_DONE;
            end else if (run_end) begin
              run_q     <= run_q + 2'd1;
              element_q <= M1;
              step_q    <= '0;
              index_q   <= '0;
            end else if (element_end) begin
              element_q <= element_q + 3'd1;
              step_q    <= '0;
              index_q   <= element_q == M4 ? entries_m1_q : '0;
            end else if (step_q == last_step) begin
              step_q  <= '0;
              index_q <= element_q == M5 ? index_q - INDEX_W'(1) : index_q + INDEX_W'(1);
            end else begin
              step_q <= step_q + 2'd1;
            end
          end
        end
        CAM_SWEEP: begin
          if (sweep_end) state_q <= CAM_DONE;
          else index_q <= index_q + INDEX_W'(1);
        end
        CAM_DONE: begin
          if (abort_i) state_q <= CAM_IDLE;
        end
        default: ;
      endcase
    end
  end

  // Busy and restore stay high while the last operation is on the output, as
  // for March and the transparent restore sweep.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      run_tail_q   <= 1'b0;
      sweep_tail_q <= 1'b0;
    end else begin
      run_tail_q   <= issue && final_op && !start_i;
      sweep_tail_q <= sweep_issue && sweep_end && !start_i;
    end
  end

  // ==========================================================================
  // Operation
  // ==========================================================================

  logic                        is_write;
  logic                        complement;
  logic                        entry_valid;
  logic                        flip;
  sno_cam_mode_e               mode;
  logic          [INDEX_W-1:0] address;
  logic                        at_top;
  logic                        at_bottom;

  assign at_top    = index_q == entries_m1_q;
  assign at_bottom = index_q == '0;

  // LOW(-1) and HIGH(n) go out as NONE at the index of the operation
  always_comb begin
    is_write    = step_q == '0 && element_q != M2 && element_q != M3;
    complement  = 1'b0;
    entry_valid = element_q != M6;
    flip        = 1'b0;
    mode        = CAM_ALL;
    address     = index_q;
    unique case (element_q)
      M3: begin
        flip = 1'b1;
        mode = CAM_NONE;
      end
      M4: begin
        complement = step_q != 2'd2;
        if (step_q == 2'd1) begin
          mode = CAM_LOW;
        end else if (step_q == 2'd2) begin
          mode    = at_top ? CAM_NONE : CAM_HIGH;
          address = at_top ? index_q : index_q + INDEX_W'(1);
        end
      end
      M5: begin
        complement = step_q == 2'd2;
        if (step_q == 2'd1) begin
          mode = CAM_HIGH;
        end else if (step_q == 2'd2) begin
          mode    = at_bottom ? CAM_NONE : CAM_LOW;
          address = at_bottom ? index_q : index_q - INDEX_W'(1);
        end
      end
      M6: begin
        if (step_q == 2'd1) begin
          mode    = at_top ? CAM_NONE : CAM_HIGH;
          address = at_top ? index_q : index_q + INDEX_W'(1);
        end
      end
      default: ;
    endcase

    if (sweeping_o) begin
      is_write    = 1'b1;
      complement  = 1'b0;
      entry_valid = 1'b0;
      flip        = 1'b0;
      mode        = CAM_ALL;
      address     = index_q;
    end
  end

  // The word is W or C of the run: intra-word pattern 1 for the alternating
  // runs and solid for the others, with the invert bit choosing the phase.
  // Sweep writes carry the all-zero word.
  always_comb begin
    op_o                = '0;
    op_o.valid          = 1'b1;
    op_o.we             = is_write;
    op_o.addr           = ADDR_W'(address);
    op_o.row            = ROW_W'(address);
    op_o.desc.bg        = run_q < FIRST_SOLID_RUN && !sweeping_o ? BG_INTRA : BG_SOLID;
    op_o.desc.intra_k   = run_q < FIRST_SOLID_RUN && !sweeping_o ? 4'd1 : 4'd0;
    op_o.desc.invert    = !sweeping_o && (run_q[0] ^ complement);
    op_o.desc.wmask     = WMASK_ALL;
    op_o.desc.cam_valid = is_write && entry_valid;
    op_o.desc.cam_mode  = is_write ? CAM_ALL : mode;
    op_o.desc.cam_flip  = !is_write && flip;
    op_o.pair_desc      = '0;
    op_o.element        = ELEM_W'(sweeping_o ? SWEEP_ELEMENT : element_q);
    op_o.op             = OPIDX_W'(sweeping_o ? 2'd0 : step_q);
    op_o.pair           = PAIR_W'(run_q);
    op_o.bg             = op_o.desc.bg;
    op_o.last           = !sweeping_o && final_op;
    op_o.pass           = PASS_NORMAL;
  end

  assign issue_o          = issue || sweep_issue;
  assign check_o          = !is_write;
  assign busy_o           = working || run_tail_q || sweep_tail_q;
  assign restore_o        = sweeping_o || sweep_tail_q;
  assign done_o           = state_q == CAM_DONE;
  assign sweeping_o       = state_q == CAM_SWEEP;
  assign resume_pair_o    = PAIR_W'(run_q);
  assign resume_element_o = ELEM_W'(element_q);
  assign resume_op_o      = OPIDX_W'(step_q);
  assign resume_sweep_o   = ADDR_W'(index_q);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_run_issues_unless_held :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      state_q == CAM_RUN && !hold_i && !abort_i && !start_i |-> issue_o);
  a_sweep_issues_each_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      state_q == CAM_SWEEP && !start_i |-> issue_o && op_o.we && !op_o.desc.cam_valid);
  a_index_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      state_q == CAM_RUN |-> (element_q == M3 ? index_q <= width_m1_q : index_q <= entries_m1_q));
  a_solid_only_past_m3 :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      state_q == CAM_RUN && element_q > M3 |-> run_q >= FIRST_SOLID_RUN);
`endif

endmodule
