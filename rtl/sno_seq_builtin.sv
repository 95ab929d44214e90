// ============================================================================
// sno_seq_builtin.sv : element tables of the built-in algorithms
// ============================================================================

module sno_seq_builtin (
    input  sno_pkg::sno_alg_e                               alg_i,
    input  logic                                            transparent_i,
    input  logic                     [ sno_pkg::ELEM_W-1:0] element_i,
    output sno_pkg::sno_march_word_t                        word_o,
    output sno_pkg::sno_wmask_e      [sno_pkg::MAX_OPS-1:0] wmask_o,
    output logic                     [ sno_pkg::ELEM_W-1:0] last_o
);

  import sno_pkg::*;

  // ==========================================================================
  // Element constructors
  // ==========================================================================

  function automatic sno_march_word_t march1(sno_dir_e dir, sno_op_e op0);
    sno_march_word_t word;
    word        = '0;
    word.kind   = ELEM_MARCH;
    word.dir    = dir;
    word.ops_m1 = OPIDX_W'(0);
    word.ops[0] = op0;
    return word;
  endfunction

  function automatic sno_march_word_t march2(sno_dir_e dir, sno_op_e op0, sno_op_e op1);
    sno_march_word_t word;
    word        = march1(dir, op0);
    word.ops_m1 = OPIDX_W'(1);
    word.ops[1] = op1;
    return word;
  endfunction

  function automatic sno_march_word_t march5(sno_dir_e dir, sno_op_e op0, sno_op_e op1,
                                             sno_op_e op2, sno_op_e op3, sno_op_e op4);
    sno_march_word_t word;
    word        = march2(dir, op0, op1);
    word.ops_m1 = OPIDX_W'(4);
    word.ops[2] = op2;
    word.ops[3] = op3;
    word.ops[4] = op4;
    return word;
  endfunction

  function automatic sno_march_word_t march8(sno_dir_e dir, sno_op_e op0, sno_op_e op1,
                                             sno_op_e op2, sno_op_e op3, sno_op_e op4, sno_op_e op5,
                                             sno_op_e op6, sno_op_e op7);
    sno_march_word_t word;
    word        = march5(dir, op0, op1, op2, op3, op4);
    word.ops_m1 = OPIDX_W'(7);
    word.ops[5] = op5;
    word.ops[6] = op6;
    word.ops[7] = op7;
    return word;
  endfunction

  // ==========================================================================
  // Tables
  // ==========================================================================

  localparam int unsigned MATS_PLUS_LEN = 3;
  localparam int unsigned MATS_PLUS_TRANSP_LEN = 4;
  localparam int unsigned MARCH_CM_LEN = 6;
  localparam int unsigned MARCH_SS_LEN = 6;
  localparam int unsigned BWE_LEN = 2;
  localparam int unsigned SIGNATURE_LEN = 2;

  // The trailing read runs in transparent sessions only
  localparam sno_march_word_t [MATS_PLUS_TRANSP_LEN-1:0] MATS_PLUS = '{
      march1(DIR_EITHER, OP_R0),
      march2(DIR_DOWN, OP_R1, OP_W0),
      march2(DIR_UP, OP_R0, OP_W1),
      march1(DIR_EITHER, OP_W0)
  };

  localparam sno_march_word_t [MARCH_CM_LEN-1:0] MARCH_CM = '{
      march1(DIR_EITHER, OP_R0),
      march2(DIR_DOWN, OP_R1, OP_W0),
      march2(DIR_DOWN, OP_R0, OP_W1),
      march2(DIR_UP, OP_R1, OP_W0),
      march2(DIR_UP, OP_R0, OP_W1),
      march1(DIR_EITHER, OP_W0)
  };

  localparam sno_march_word_t [MARCH_SS_LEN-1:0] MARCH_SS = '{
      march1(DIR_EITHER, OP_R0),
      march5(DIR_DOWN, OP_R1, OP_R1, OP_W1, OP_R1, OP_W0),
      march5(DIR_DOWN, OP_R0, OP_R0, OP_W0, OP_R0, OP_W1),
      march5(DIR_UP, OP_R1, OP_R1, OP_W1, OP_R1, OP_W0),
      march5(DIR_UP, OP_R0, OP_R0, OP_W0, OP_R0, OP_W1),
      march1(DIR_EITHER, OP_W0)
  };

  localparam sno_march_word_t [BWE_LEN-1:0] BWE = '{
      march8(DIR_UP, OP_W1, OP_R1, OP_W0, OP_R1, OP_W1, OP_W0, OP_R1, OP_W0),
      march1(DIR_EITHER, OP_W0)
  };

  // Up then down over the logical addresses, read only
  localparam sno_march_word_t [SIGNATURE_LEN-1:0] SIGNATURE = '{
      march1(DIR_DOWN, OP_R0),
      march1(DIR_UP, OP_R0)
  };

  // Write masks of the second BWE element, operation 0 first
  localparam sno_wmask_e [MAX_OPS-1:0] BWE_MASKS = '{
      WMASK_ALL,
      WMASK_ODD,
      WMASK_EVEN,
      WMASK_ODD,
      WMASK_EVEN,
      WMASK_ODD,
      WMASK_EVEN,
      WMASK_EVEN
  };

  // ==========================================================================
  // Lookup
  // ==========================================================================

  // Elements past the end of a table read as zero, which is not a March word.
  always_comb begin
    word_o = '0;
    last_o = '0;
    for (int unsigned op = 0; op < MAX_OPS; op++) wmask_o[op] = WMASK_ALL;
    case (alg_i)
      ALG_MATS_PLUS: begin
        last_o = ELEM_W'(transparent_i ? MATS_PLUS_TRANSP_LEN - 1 : MATS_PLUS_LEN - 1);
        if (element_i <= last_o) word_o = MATS_PLUS[element_i[1:0]];
      end
      ALG_MARCH_CM: begin
        last_o = ELEM_W'(MARCH_CM_LEN - 1);
        if (element_i < ELEM_W'(MARCH_CM_LEN)) word_o = MARCH_CM[element_i];
      end
      ALG_MARCH_SS: begin
        last_o = ELEM_W'(MARCH_SS_LEN - 1);
        if (element_i < ELEM_W'(MARCH_SS_LEN)) word_o = MARCH_SS[element_i];
      end
      ALG_BWE: begin
        last_o = ELEM_W'(BWE_LEN - 1);
        if (element_i < ELEM_W'(BWE_LEN)) word_o = BWE[element_i];
        if (element_i == ELEM_W'(1)) wmask_o = BWE_MASKS;
      end
      ALG_SIGNATURE: begin
        last_o = ELEM_W'(SIGNATURE_LEN - 1);
        if (element_i < ELEM_W'(SIGNATURE_LEN)) word_o = SIGNATURE[element_i[0]];
      end
      default: ;
    endcase
  end

endmodule
