// ============================================================================
// tb_march_model.svh : March reference model and expected fail records
// ============================================================================

// ============================================================================
// Pairs, elements and sessions
// ============================================================================

typedef struct {
  sno_alg_e    alg;
  sno_bg_e     bg;
  int unsigned intra_k;
  bit          col_fast;
  bit          main_b;
} pair_cfg_t;

function automatic logic [31:0] pair_word(pair_cfg_t pair);
  logic [31:0] word;
  word        = '0;
  word[2:0]   = pair.alg;
  word[6:4]   = pair.bg;
  word[11:8]  = 4'(pair.intra_k);
  word[12]    = pair.col_fast;
  word[13]    = pair.main_b;
  return word;
endfunction

function automatic pair_cfg_t make_pair(sno_alg_e alg, sno_bg_e bg = BG_SOLID, bit col_fast = 0,
                                        bit main_b = 0, int unsigned intra_k = 0);
  pair_cfg_t pair;
  pair.alg      = alg;
  pair.bg       = bg;
  pair.intra_k  = intra_k;
  pair.col_fast = col_fast;
  pair.main_b   = main_b;
  return pair;
endfunction

typedef sno_op_e op_list_t[$];

function automatic logic [31:0] march_word(sno_dir_e dir, op_list_t ops, int unsigned repeat_m1 = 0,
                                           bit interact = 0);
  logic [31:0] word;
  word        = '0;
  word[31:30] = ELEM_MARCH;
  word[29:28] = dir;
  word[27]    = interact;
  word[26:23] = 4'(repeat_m1);
  word[22:20] = 3'(ops.size() - 1);
  foreach (ops[i]) word[2*i+:2] = ops[i];
  return word;
endfunction

function automatic logic [31:0] pause_word(int unsigned cycles);
  logic [31:0] word;
  word        = '0;
  word[31:30] = ELEM_PAUSE;
  word[23:0]  = 24'(cycles - 1);
  return word;
endfunction

typedef logic [31:0] word_list_t[$];

function automatic word_list_t builtin_elements(sno_alg_e alg);
  word_list_t elements;
  case (alg)
    ALG_MATS_PLUS: begin
      elements.push_back(march_word(DIR_EITHER, '{OP_W0}));
      elements.push_back(march_word(DIR_UP, '{OP_R0, OP_W1}));
      elements.push_back(march_word(DIR_DOWN, '{OP_R1, OP_W0}));
    end
    ALG_MARCH_CM: begin
      elements.push_back(march_word(DIR_EITHER, '{OP_W0}));
      elements.push_back(march_word(DIR_UP, '{OP_R0, OP_W1}));
      elements.push_back(march_word(DIR_UP, '{OP_R1, OP_W0}));
      elements.push_back(march_word(DIR_DOWN, '{OP_R0, OP_W1}));
      elements.push_back(march_word(DIR_DOWN, '{OP_R1, OP_W0}));
      elements.push_back(march_word(DIR_EITHER, '{OP_R0}));
    end
    ALG_MARCH_SS: begin
      elements.push_back(march_word(DIR_EITHER, '{OP_W0}));
      elements.push_back(march_word(DIR_UP, '{OP_R0, OP_R0, OP_W0, OP_R0, OP_W1}));
      elements.push_back(march_word(DIR_UP, '{OP_R1, OP_R1, OP_W1, OP_R1, OP_W0}));
      elements.push_back(march_word(DIR_DOWN, '{OP_R0, OP_R0, OP_W0, OP_R0, OP_W1}));
      elements.push_back(march_word(DIR_DOWN, '{OP_R1, OP_R1, OP_W1, OP_R1, OP_W0}));
      elements.push_back(march_word(DIR_EITHER, '{OP_R0}));
    end
    ALG_BWE: begin
      elements.push_back(march_word(DIR_EITHER, '{OP_W0}));
      elements.push_back(march_word(DIR_UP, '{OP_W1, OP_R1, OP_W0, OP_R1, OP_W1, OP_W0, OP_R1,
                                              OP_W0}));
    end
    default: ;
  endcase
  return elements;
endfunction

// Write mask of an operation. Only the bit-write-enable test masks.
function automatic sno_wmask_e op_wmask(sno_alg_e alg, int unsigned element, int unsigned op_index);
  sno_wmask_e masks[8];
  masks = '{WMASK_EVEN, WMASK_EVEN, WMASK_ODD, WMASK_EVEN, WMASK_ODD, WMASK_EVEN, WMASK_ODD,
            WMASK_ALL};
  if (alg != ALG_BWE || element != 1 || op_index >= 8) return WMASK_ALL;
  return masks[op_index];
endfunction

// Operations per word of an element list, pauses excluded
function automatic int unsigned ops_per_word(word_list_t elements);
  int unsigned total;
  total = 0;
  foreach (elements[i]) begin
    if (elements[i][31:30] == ELEM_MARCH) begin
      total += (int'(elements[i][22:20]) + 1) * (int'(elements[i][26:23]) + 1);
    end
  end
  return total;
endfunction

class session_cfg;
  int unsigned ctrl;
  bit [15:0]   mask;
  bit          scramble = 1'b1;
  pair_cfg_t   pairs      [$];
  word_list_t  user_program;

  function new(int unsigned ctrl);
    this.ctrl = ctrl;
  endfunction
endclass

// ============================================================================
// Program loader
// ============================================================================

// Polarity a March element leaves in every cell, from the polarity it found
function automatic bit element_leaves(logic [31:0] word, bit found);
  bit value;
  value = found;
  for (int pass = 0; pass <= int'(word[26:23]); pass++) begin
    for (int i = 0; i <= int'(word[22:20]); i++) begin
      if (word[2*i+1]) value = word[2*i];
    end
  end
  return value;
endfunction

// First failing commit rule of a program, REJECT_NONE when it commits
function automatic sno_reject_e commit_reason(word_list_t prog, int unsigned length);
  bit known;
  bit value;
  if (length < 1 || length > MAX_ELEMENTS) return REJECT_LENGTH;
  while (prog.size() < length) prog.push_back('0);
  if (prog[0][31:30] != ELEM_MARCH || !prog[0][1]) return REJECT_FIRST;
  known = 1'b0;
  value = 1'b0;
  for (int e = 0; e < int'(length); e++) begin
    if (prog[e][31:30] != ELEM_MARCH) continue;
    for (int pass = 0; pass <= int'(prog[e][26:23]); pass++) begin
      for (int i = 0; i <= int'(prog[e][22:20]); i++) begin
        if (prog[e][2*i+1]) begin
          known = 1'b1;
          value = prog[e][2*i];
        end else if (!known || prog[e][2*i] != value) begin
          return REJECT_READ_VALUE;
        end
      end
    end
  end
  for (int e = 0; e < int'(length); e++) begin
    if (prog[e][31:30] != ELEM_MARCH && prog[e][31:30] != ELEM_PAUSE) return REJECT_WORD;
  end
  return REJECT_NONE;
endfunction

function automatic bit program_interacts(word_list_t prog);
  foreach (prog[e]) if (prog[e][31:30] == ELEM_MARCH && prog[e][27]) return 1'b1;
  return 1'b0;
endfunction

// ============================================================================
// Expected operations
// ============================================================================

typedef struct {
  bit          port_b;
  bit          we;
  int unsigned addr;
  word_t       data;
  word_t       enables;
  sno_wmask_e  wmask;
  int unsigned row;
  int unsigned position;
  int unsigned sweep;
  int unsigned element;
  int unsigned op_index;
  int unsigned pair;
  int unsigned bg;
  int unsigned gap_before;
  bit          pair_en;
  bit          pair_port_b;
  int unsigned pair_addr;
  word_t       pair_data;
} exp_op_t;

typedef struct {
  int unsigned row;
  int unsigned position;
  int unsigned first_bit;
  int unsigned last_bit;
  int unsigned bit_count;
  int unsigned collar;
  int unsigned element;
  int unsigned op_index;
  int unsigned pair;
  int unsigned bg;
  bit          port_b;
  bit          intermittent;
} fail_rec_t;

function automatic logic [63:0] fail_words(fail_rec_t rec);
  logic [31:0] low;
  logic [31:0] high;
  low         = '0;
  high        = '0;
  low[11:0]   = 12'(rec.row);
  low[15:12]  = 4'(rec.position);
  low[23:16]  = 8'(rec.first_bit);
  low[31:24]  = 8'(rec.last_bit);
  high[7:0]   = 8'(rec.bit_count);
  high[11:8]  = 4'(rec.collar);
  high[15:12] = 4'(rec.element);
  high[18:16] = 3'(rec.op_index);
  high[22:19] = 4'(rec.pair);
  high[25:23] = 3'(rec.bg);
  high[26]    = rec.port_b;
  high[27]    = rec.intermittent;
  high[31]    = 1'b1;
  return {high, low};
endfunction

function automatic string fail_string(logic [63:0] words);
  return $sformatf("row %0d col %0d bits %0d..%0d count %0d collar %0d elem %0d op %0d pair %0d bg %0d port %0d int %0d valid %0d",
                   words[11:0], words[15:12], words[23:16], words[31:24], words[39:32],
                   words[43:40], words[47:44], words[50:48], words[54:51], words[57:55],
                   words[58], words[59], words[63]);
endfunction

// Walks the pair list of one collar and yields its operations in issue order
class march_gen;
  macro_geometry geo;
  session_cfg    session;
  int unsigned   local_index;
  bit            pair_na;
  bit            done;

  int unsigned   pair_index;
  word_list_t    elements;
  pair_cfg_t     pair;
  int unsigned   element_index;
  int unsigned   step;
  int unsigned   repeat_index;
  int unsigned   op_index;
  int unsigned   pending_gap;
  bit            entry_value;
  bit            left_value;

  function new(macro_geometry geo, session_cfg session, int unsigned local_index);
    this.geo         = geo;
    this.session     = session;
    this.local_index = local_index;
    restart();
  endfunction

  function void restart();
    done        = 1'b0;
    pair_na     = 1'b0;
    pending_gap = 0;
    pair_index  = 0;
    open_pair();
  endfunction

  // Finds the next applicable pair from pair_index on
  function void open_pair();
    while (pair_index < session.pairs.size()) begin
      pair = session.pairs[pair_index];
      if (pair.main_b && geo.port_type == PORT_SP) begin
        pair_na = 1'b1;
        pair_index++;
        continue;
      end
      if (pair.alg == ALG_USER) elements = session.user_program;
      else elements = builtin_elements(pair.alg);
      element_index = 0;
      entry_value   = 1'b0;
      open_element();
      if (element_index < elements.size()) return;
      pair_index++;
    end
    done = 1'b1;
  endfunction

  // Skips pauses from element_index on, adding their length as a gap
  function void open_element();
    step         = 0;
    repeat_index = 0;
    op_index     = 0;
    while (element_index < elements.size() && elements[element_index][31:30] == ELEM_PAUSE) begin
      pending_gap += int'(elements[element_index][23:0]) + 1;
      element_index++;
    end
    if (element_index < elements.size()) begin
      left_value = element_leaves(elements[element_index], entry_value);
    end
  endfunction

  // Physical row and mux position of a sweep index
  function void place(int unsigned index, output int unsigned row, output int unsigned position);
    if (pair.col_fast) begin
      row      = index / geo.mux;
      position = index % geo.mux;
    end else begin
      row      = index % geo.rows;
      position = index / geo.rows;
    end
  endfunction

  function bit next(output exp_op_t op);
    logic [31:0] word;
    int unsigned index;
    int unsigned logical;
    sno_op_e     code;
    if (done) return 1'b0;
    word  = elements[element_index];
    index = (word[29:28] == DIR_DOWN) ? geo.depth - 1 - step : step;
    code  = sno_op_e'(word[2*op_index+:2]);

    place(index, op.row, op.position);
    logical       = geo.logical_row(op.row, session.scramble);
    op.addr       = logical * geo.mux + op.position;
    op.we         = (code == OP_W0 || code == OP_W1);
    op.wmask      = (pair.alg == ALG_USER) ? WMASK_ALL : op_wmask(pair.alg, element_index, op_index);
    op.enables    = geo.wmask_bits(op.wmask);

    // A masked read expects only the enabled bits inverted
    op.data = geo.background(pair.bg, pair.intra_k, op.row, op.position, session.scramble, 1'b0);
    if (code == OP_W1) op.data = op.data ^ geo.width_mask;
    if (code == OP_R1) op.data = op.data ^ op.enables;
    op.sweep      = index;
    op.element    = element_index;
    op.op_index   = op_index;
    op.pair       = pair_index;
    op.bg         = pair.bg;
    op.gap_before = pending_gap;
    pending_gap   = 0;
    case (geo.port_type)
      PORT_SP: op.port_b = 1'b0;
      PORT_2P: op.port_b = op.we;
      default: op.port_b = pair.main_b;
    endcase

    // Paired write to the previous address of the sweep
    op.pair_en     = 1'b0;
    op.pair_port_b = ~op.port_b;
    op.pair_addr   = 0;
    op.pair_data   = '0;
    if (word[27] && !op.we && geo.port_type != PORT_SP && step > 0) begin
      int unsigned previous;
      int unsigned prev_row;
      int unsigned prev_position;
      previous = (word[29:28] == DIR_DOWN) ? index + 1 : index - 1;
      place(previous, prev_row, prev_position);
      if ((prev_row == op.row && (prev_position + 1 == op.position || op.position + 1 == prev_position)) ||
          (prev_position == op.position && (prev_row + 1 == op.row || op.row + 1 == prev_row))) begin
        op.pair_en   = 1'b1;
        op.pair_addr = geo.logical_row(prev_row, session.scramble) * geo.mux + prev_position;
        op.pair_data = geo.background(pair.bg, pair.intra_k, prev_row, prev_position,
                                      session.scramble, left_value);
      end
    end

    // Advance
    op_index++;
    if (op_index > int'(word[22:20])) begin
      op_index = 0;
      repeat_index++;
      if (repeat_index > int'(word[26:23])) begin
        repeat_index = 0;
        step++;
        if (step == geo.depth) begin
          entry_value = left_value;
          element_index++;
          open_element();
          if (element_index >= elements.size()) begin
            // A trailing pause is not run
            pending_gap = 0;
            pair_index++;
            open_pair();
          end
        end
      end
    end
    return 1'b1;
  endfunction
endclass
