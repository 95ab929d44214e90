// ============================================================================
// sno_tap.sv : IEEE 1149.1 TAP controller and data registers
// ============================================================================

module sno_tap #(
    parameter type access_in_t  = sno_pkg::sno_access_in_t,
    parameter type access_out_t = sno_pkg::sno_access_out_t
) (
    input  logic        tck_i,
    input  logic        trst_n_i,
    input  logic        tms_i,
    input  logic        tdi_i,
    output logic        tdo_o,
    output logic        tdo_en_o,
    output logic        access_capture_o,
    input  access_out_t access_capture_i,
    output logic        access_update_o,
    output access_in_t  access_word_o
);

  import sno_pkg::*;

  localparam int unsigned IDCODE_W = 32;
  localparam int unsigned ACCESS_W = $bits(access_in_t);
  localparam logic [IR_W-1:0] IR_CAPTURE = 4'b0001;

  typedef enum logic [3:0] {
    TEST_LOGIC_RESET = 4'hF,
    RUN_TEST_IDLE    = 4'hC,
    SELECT_DR_SCAN   = 4'h7,
    CAPTURE_DR       = 4'h6,
    SHIFT_DR         = 4'h2,
    EXIT1_DR         = 4'h1,
    PAUSE_DR         = 4'h3,
    EXIT2_DR         = 4'h0,
    UPDATE_DR        = 4'h5,
    SELECT_IR_SCAN   = 4'h4,
    CAPTURE_IR       = 4'hE,
    SHIFT_IR         = 4'hA,
    EXIT1_IR         = 4'h9,
    PAUSE_IR         = 4'hB,
    EXIT2_IR         = 4'h8,
    UPDATE_IR        = 4'hD
  } tap_state_e;

  tap_state_e state_q;
  tap_state_e state_d;

  logic [IR_W-1:0] ir_shift_q;
  logic [IR_W-1:0] ir_q;
  logic [IDCODE_W-1:0] idcode_q;
  logic bypass_q;
  logic [ACCESS_W-1:0] access_q;
  logic tdo_d;

  logic select_access;
  logic select_idcode;

  // ==========================================================================
  // State machine
  // ==========================================================================

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      TEST_LOGIC_RESET: state_d = tms_i ? TEST_LOGIC_RESET : RUN_TEST_IDLE;
      RUN_TEST_IDLE:    state_d = tms_i ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      SELECT_DR_SCAN:   state_d = tms_i ? SELECT_IR_SCAN : CAPTURE_DR;
      CAPTURE_DR:       state_d = tms_i ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR:         state_d = tms_i ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR:         state_d = tms_i ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR:         state_d = tms_i ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR:         state_d = tms_i ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR:        state_d = tms_i ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      SELECT_IR_SCAN:   state_d = tms_i ? TEST_LOGIC_RESET : CAPTURE_IR;
      CAPTURE_IR:       state_d = tms_i ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR:         state_d = tms_i ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR:         state_d = tms_i ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR:         state_d = tms_i ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR:         state_d = tms_i ? UPDATE_IR : SHIFT_IR;
      UPDATE_IR:        state_d = tms_i ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      default:          state_d = TEST_LOGIC_RESET;
    endcase
  end

  always_ff @(posedge tck_i or negedge trst_n_i) begin
    if (!trst_n_i) begin
      state_q <= TEST_LOGIC_RESET;
    end else begin
      state_q <= state_d;
    end
  end

  // ==========================================================================
  // Instruction register
  // ==========================================================================

  always_ff @(posedge tck_i or negedge trst_n_i) begin
    if (!trst_n_i) begin
      ir_shift_q <= IR_CAPTURE;
      ir_q       <= IR_IDCODE;
    end else begin
      unique case (state_q)
        TEST_LOGIC_RESET: ir_q <= IR_IDCODE;
        CAPTURE_IR:       ir_shift_q <= IR_CAPTURE;
        SHIFT_IR:         ir_shift_q <= {tdi_i, ir_shift_q[IR_W-1:1]};
        UPDATE_IR:        ir_q <= ir_shift_q;
        default:          ;
      endcase
    end
  end

  assign select_access = (ir_q == IR_ACCESS);
  assign select_idcode = (ir_q == IR_IDCODE);

  // ==========================================================================
  // Data registers
  // ==========================================================================

  always_ff @(posedge tck_i or negedge trst_n_i) begin
    if (!trst_n_i) begin
      idcode_q <= IDCODE_VALUE;
      bypass_q <= 1'b0;
      access_q <= '0;
    end else begin
      unique case (state_q)
        TEST_LOGIC_RESET: idcode_q <= IDCODE_VALUE;
        CAPTURE_DR: begin
          if (select_idcode) idcode_q <= IDCODE_VALUE;
          else if (select_access) access_q <= ACCESS_W'(access_capture_i);
          else bypass_q <= 1'b0;
        end
        SHIFT_DR: begin
          if (select_idcode) idcode_q <= {tdi_i, idcode_q[IDCODE_W-1:1]};
          else if (select_access) access_q <= {tdi_i, access_q[ACCESS_W-1:1]};
          else bypass_q <= tdi_i;
        end
        default: ;
      endcase
    end
  end

  assign access_capture_o = (state_q == CAPTURE_DR) && select_access;
  assign access_update_o  = (state_q == UPDATE_DR) && select_access;
  assign access_word_o    = access_in_t'(access_q);

  // ==========================================================================
  // TDO on the falling edge
  // ==========================================================================

  always_comb begin
    if (state_q == SHIFT_IR) tdo_d = ir_shift_q[0];
    else if (select_idcode) tdo_d = idcode_q[0];
    else if (select_access) tdo_d = access_q[0];
    else tdo_d = bypass_q;
  end

  always_ff @(negedge tck_i or negedge trst_n_i) begin
    if (!trst_n_i) begin
      tdo_o    <= 1'b0;
      tdo_en_o <= 1'b0;
    end else begin
      tdo_o    <= tdo_d;
      tdo_en_o <= (state_q == SHIFT_IR) || (state_q == SHIFT_DR);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  tms_known_a :
  assert property (@(posedge tck_i) disable iff (!trst_n_i) !$isunknown(tms_i))
  else $error("TMS unknown");

  tdo_en_shift_a :
  assert property (@(posedge tck_i) disable iff (!trst_n_i)
    tdo_en_o |-> (state_q == SHIFT_IR) || (state_q == SHIFT_DR) ||
                 (state_q == EXIT1_IR) || (state_q == EXIT1_DR))
  else $error("TDO enabled outside a shift");
`endif

endmodule
