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
  bit          transparent = 1'b0;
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
  bit          signature;
  bit          cam;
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
  high[28]    = rec.signature;
  high[29]    = rec.cam;
  high[31]    = 1'b1;
  return {high, low};
endfunction

function automatic string fail_string(logic [63:0] words);
  return $sformatf("row %0d col %0d bits %0d..%0d count %0d collar %0d elem %0d op %0d pair %0d bg %0d port %0d int %0d sig %0d cam %0d valid %0d",
                   words[11:0], words[15:12], words[23:16], words[31:24], words[39:32],
                   words[43:40], words[47:44], words[50:48], words[54:51], words[57:55],
                   words[58], words[59], words[60], words[61], words[63]);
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

// ============================================================================
// Transparent form
// ============================================================================

// MATS+ with the trailing read, the listing a transparent session runs
function automatic word_list_t mats_plus_listing();
  word_list_t elements;
  elements.push_back(march_word(DIR_EITHER, '{OP_W0}));
  elements.push_back(march_word(DIR_UP, '{OP_R0, OP_W1}));
  elements.push_back(march_word(DIR_DOWN, '{OP_R1, OP_W0}));
  elements.push_back(march_word(DIR_EITHER, '{OP_R0}));
  return elements;
endfunction

// Element list before the transform, element 0 included
function automatic word_list_t transparent_source(sno_alg_e alg, word_list_t user_program);
  case (alg)
    ALG_USER:      return user_program;
    ALG_MATS_PLUS: return mats_plus_listing();
    default:       return builtin_elements(alg);
  endcase
endfunction

function automatic bit is_march(logic [31:0] word);
  return word[31:30] == ELEM_MARCH;
endfunction

function automatic bit op_is_write(logic [31:0] word, int unsigned op_index);
  return word[2*op_index+1];
endfunction

// First transparent rule a committed program breaks, TRULE_NONE when it has a form
function automatic sno_trule_e transparent_rule(word_list_t prog);
  bit p0;
  bit value;
  bit reads;
  int last_march;
  if (prog.size() == 0 || !is_march(prog[0])) return TRULE_FIRST;
  for (int i = 0; i <= int'(prog[0][22:20]); i++) if (!op_is_write(prog[0], i)) return TRULE_FIRST;
  for (int e = 1; e < prog.size(); e++) begin
    if (is_march(prog[e]) && op_is_write(prog[e], 0)) return TRULE_READ_FIRST;
  end
  foreach (prog[e]) if (is_march(prog[e]) && prog[e][27]) return TRULE_INTERACT;

  p0    = element_leaves(prog[0], 1'b0);
  value = p0;
  for (int e = 1; e < prog.size(); e++) if (is_march(prog[e])) value = element_leaves(prog[e], value);
  if (value != p0) return TRULE_RESTORE;

  reads      = 1'b0;
  last_march = 0;
  for (int e = 1; e < prog.size(); e++) begin
    if (!is_march(prog[e])) continue;
    last_march = e;
    for (int i = 0; i <= int'(prog[e][22:20]); i++) if (!op_is_write(prog[e], i)) reads = 1'b1;
  end
  if (!reads) return TRULE_READ_AFTER;
  for (int i = 0; i <= int'(prog[last_march][22:20]); i++) begin
    if (op_is_write(prog[last_march], i)) return TRULE_LAST_READS;
  end
  return TRULE_NONE;
endfunction

// Reads and operations per word of the form, pauses excluded
function automatic int unsigned form_reads_per_word(word_list_t elements);
  int unsigned total;
  total = 0;
  for (int e = 1; e < elements.size(); e++) begin
    if (!is_march(elements[e])) continue;
    for (int i = 0; i <= int'(elements[e][22:20]); i++) begin
      if (!op_is_write(elements[e], i)) total += int'(elements[e][26:23]) + 1;
    end
  end
  return total;
endfunction

function automatic int unsigned form_ops_per_word(word_list_t elements);
  int unsigned total;
  total = 0;
  for (int e = 1; e < elements.size(); e++) begin
    if (is_march(elements[e])) total += (int'(elements[e][22:20]) + 1) * (int'(elements[e][26:23]) + 1);
  end
  return total;
endfunction

// ============================================================================
// Signature
// ============================================================================

typedef logic [MISR_MAX_W-1:0] sig_t;

// Feedback taps below x^M
function automatic sig_t misr_poly(int unsigned width);
  sig_t poly;
  int   tap;
  case (width)
    32:      tap = 22;
    48:      tap = 28;
    64:      tap = 11;
    80:      tap = 54;
    96:      tap = 19;
    112:     tap = 63;
    128:     tap = 7;
    default: tap = 11;
  endcase
  poly      = '0;
  poly[tap] = 1'b1;
  poly[1]   = 1'b1;
  poly[0]   = 1'b1;
  if (width == 48) poly[3] = 1'b1;
  else poly[2] = 1'b1;
  return poly;
endfunction

function automatic sig_t sig_mask(int unsigned width);
  sig_t mask;
  mask = '0;
  for (int b = 0; b < int'(width); b++) mask[b] = 1'b1;
  return mask;
endfunction

function automatic sig_t misr_step(sig_t state, word_t data, int unsigned width, sig_t poly);
  sig_t next;
  next = (state << 1) & sig_mask(width);
  if (state[width-1]) next ^= poly;
  return next ^ (sig_t'(data) & sig_mask(width));
endfunction

// Signature pass of a ROM: the words up from address 0, then down to it
function automatic sig_t rom_image_signature(word_t image[], int unsigned width);
  sig_t state;
  sig_t poly;
  state = '0;
  poly  = misr_poly(width);
  for (int a = 0; a < image.size(); a++) state = misr_step(state, image[a], width, poly);
  for (int a = image.size() - 1; a >= 0; a--) state = misr_step(state, image[a], width, poly);
  return state;
endfunction

// ============================================================================
// Transparent operations
// ============================================================================

typedef struct {
  sno_pass_e   pass;
  bit          port_b;
  bit          we;
  int unsigned addr;
  int unsigned row;
  int unsigned position;
  int unsigned sweep;
  int unsigned step;
  int unsigned element;
  int unsigned op_index;
  int unsigned repeat_index;
  int unsigned pair;
  int unsigned bg;
  bit          flip;
  word_t       pattern;
  bit          origin;
  bit          address_first;
  bit          address_last;
  int unsigned gap_before;
} transp_op_t;

// One reading of a transparent grant, either the pair list in issue order or
// a restore sweep after an abort. It holds the origin register and the MISR,
// so a copy can follow another reading of the same operations.
class transp_gen;
  macro_geometry geo;
  session_cfg    session;
  int unsigned   misr_w;
  sig_t          poly;
  bit            restore_kind;
  string         label;

  bit            pair_na;
  bit            done;
  int unsigned   pair_index;
  pair_cfg_t     pair;
  word_list_t    elements;
  bit            p0;
  word_t         flip_word;
  bit            found_flip [MAX_ELEMENTS];
  bit            left_flip  [MAX_ELEMENTS];

  sno_pass_e     pass;
  int unsigned   element_index;
  int unsigned   step;
  int unsigned   repeat_index;
  int unsigned   op_index;
  int unsigned   pending_gap;
  int unsigned   pass_ops;

  int unsigned   sweep_element;
  bit            sweep_down;
  int unsigned   sweep_done;
  bit            sweep_write;
  bit            sweep_complete;
  longint        sweep_first_cycle;
  longint        sweep_last_cycle;

  word_t         origin;
  longint        origin_cycle;
  sig_t          state;
  sig_t          predicted;

  // Set by the step that ends a test pass, unless an abort cut it off
  bit            cut;
  bit            test_end;
  int unsigned   end_pair;
  sig_t          end_predicted;
  sig_t          end_seen;

  function new(macro_geometry geo, session_cfg session, int unsigned misr_w);
    this.geo     = geo;
    this.session = session;
    this.misr_w  = misr_w;
    poly         = misr_poly(misr_w);
    restore_kind = 1'b0;
    label        = "pair list";
    done         = 1'b0;
    pair_na      = 1'b0;
    pair_index   = 0;
    origin       = '0;
    origin_cycle = -1;
    cut          = 1'b0;
    test_end     = 1'b0;
    sweep_first_cycle = -1;
    sweep_last_cycle  = -1;
    open_pair();
  endfunction

  function transp_gen copy();
    transp_gen other;
    other = new(geo, session, misr_w);
    other.restore_kind      = restore_kind;
    other.label             = label;
    other.pair_na           = pair_na;
    other.done              = done;
    other.pair_index        = pair_index;
    other.pair              = pair;
    other.elements          = elements;
    other.p0                = p0;
    other.flip_word         = flip_word;
    other.found_flip        = found_flip;
    other.left_flip         = left_flip;
    other.pass              = pass;
    other.element_index     = element_index;
    other.step              = step;
    other.repeat_index      = repeat_index;
    other.op_index          = op_index;
    other.pending_gap       = pending_gap;
    other.pass_ops          = pass_ops;
    other.sweep_element     = sweep_element;
    other.sweep_down        = sweep_down;
    other.sweep_done        = sweep_done;
    other.sweep_write       = sweep_write;
    other.sweep_complete    = sweep_complete;
    other.sweep_first_cycle = sweep_first_cycle;
    other.sweep_last_cycle  = sweep_last_cycle;
    other.origin            = origin;
    other.origin_cycle      = origin_cycle;
    other.state             = state;
    other.predicted         = predicted;
    other.cut               = cut;
    other.test_end          = 1'b0;
    return other;
  endfunction

  // ==========================================================================
  // Pair list
  // ==========================================================================

  // A pair is skipped on a single-port collar with main port B, or when its
  // flip mask is zero on this width
  function bit applicable(pair_cfg_t candidate);
    if (candidate.main_b && geo.port_type == PORT_SP) return 1'b0;
    return flip_mask(candidate.bg, 4'(candidate.intra_k), WIDTH_W'(geo.width)) != '0;
  endfunction

  function void open_pair();
    bit value;
    while (pair_index < session.pairs.size()) begin
      pair = session.pairs[pair_index];
      if (!applicable(pair)) begin
        pair_na = 1'b1;
        pair_index++;
        continue;
      end
      flip_word = flip_mask(pair.bg, 4'(pair.intra_k), WIDTH_W'(geo.width));
      elements  = transparent_source(pair.alg, session.user_program);
      p0        = element_leaves(elements[0], 1'b0);
      value     = p0;
      for (int e = 1; e < elements.size(); e++) begin
        found_flip[e] = value ^ p0;
        if (is_march(elements[e])) value = element_leaves(elements[e], value);
        left_flip[e] = value ^ p0;
      end
      pass = PASS_PREDICT;
      start_pass();
      return;
    end
    done = 1'b1;
  endfunction

  function void start_pass();
    element_index = 1;
    step          = 0;
    repeat_index  = 0;
    op_index      = 0;
    pending_gap   = 0;
    pass_ops      = 0;
    state         = '0;
    settle();
  endfunction

  function bit march_follows(int unsigned element);
    for (int e = element + 1; e < elements.size(); e++) if (is_march(elements[e])) return 1'b1;
    return 1'b0;
  endfunction

  function void step_forward();
    logic [31:0] word;
    word = elements[element_index];
    op_index++;
    if (op_index > int'(word[22:20])) begin
      op_index = 0;
      repeat_index++;
      if (repeat_index > int'(word[26:23])) begin
        repeat_index = 0;
        step++;
        if (step == geo.depth) begin
          step = 0;
          element_index++;
        end
      end
    end
  endfunction

  // Moves to the next operation that issues: pauses become idle cycles of
  // the test pass, and the prediction pass passes over writes
  function void settle();
    forever begin
      if (element_index >= elements.size()) begin
        if (pass == PASS_PREDICT) begin
          predicted = state;
          pass      = PASS_TEST;
          start_pass();
        end else begin
          test_end      = !cut;
          end_pair      = pair_index;
          end_predicted = predicted;
          end_seen      = state;
          pair_index++;
          open_pair();
        end
        return;
      end
      if (!is_march(elements[element_index])) begin
        if (pass == PASS_TEST && march_follows(element_index)) begin
          pending_gap += int'(elements[element_index][23:0]) + 1;
        end
        element_index++;
        continue;
      end
      if (pass == PASS_PREDICT && op_is_write(elements[element_index], op_index)) begin
        step_forward();
        continue;
      end
      return;
    end
  endfunction

  // ==========================================================================
  // Restore sweep
  // ==========================================================================

  // The first done steps of the element's sweep get the polarity it leaves,
  // the others the polarity it finds
  function void begin_restore(int unsigned element, int unsigned done_steps);
    logic [31:0] word;
    word              = elements[element];
    restore_kind      = 1'b1;
    pass              = PASS_RESTORE;
    sweep_element     = element;
    sweep_down        = is_march(word) && word[29:28] == DIR_DOWN;
    sweep_done        = done_steps;
    sweep_write       = 1'b0;
    sweep_complete    = 1'b0;
    step              = 0;
    sweep_first_cycle = -1;
    sweep_last_cycle  = -1;
    label             = $sformatf("restore sweep of element %0d from step %0d", element, done_steps);
  endfunction

  // ==========================================================================
  // Operations
  // ==========================================================================

  function void place(int unsigned index, output int unsigned row, output int unsigned position);
    if (pair.col_fast) begin
      row      = index / geo.mux;
      position = index % geo.mux;
    end else begin
      row      = index % geo.rows;
      position = index / geo.rows;
    end
  endfunction

  function bit port_of(bit we);
    case (geo.port_type)
      PORT_SP: return 1'b0;
      PORT_2P: return we;
      default: return pair.main_b;
    endcase
  endfunction

  function int first_write(logic [31:0] word);
    for (int i = 0; i <= int'(word[22:20]); i++) if (op_is_write(word, i)) return i;
    return -1;
  endfunction

  // Operation at the current position, without moving on
  function void current(output transp_op_t op);
    logic [31:0] word;
    sno_op_e     code;
    int          write_index;
    op.pass = pass;
    op.pair = pair_index;
    op.bg   = pair.bg;
    if (pass == PASS_RESTORE) begin
      op.sweep         = sweep_down ? geo.depth - 1 - step : step;
      op.step          = step;
      op.element       = sweep_element;
      op.op_index      = sweep_write;
      op.repeat_index  = 0;
      op.we            = sweep_write;
      op.flip          = sweep_write ? 1'b0 :
                         (step < sweep_done ? left_flip[sweep_element] : found_flip[sweep_element]);
      op.origin        = 1'b1;
      op.address_first = !sweep_write;
      op.address_last  = sweep_write;
      op.gap_before    = sweep_write ? geo.latency : 0;
    end else begin
      word             = elements[element_index];
      code             = sno_op_e'(word[2*op_index+:2]);
      op.sweep         = (word[29:28] == DIR_DOWN) ? geo.depth - 1 - step : step;
      op.step          = step;
      op.element       = element_index;
      op.op_index      = op_index;
      op.repeat_index  = repeat_index;
      op.we            = code == OP_W0 || code == OP_W1;
      op.address_first = repeat_index == 0 && op_index == 0;
      op.address_last  = repeat_index == int'(word[26:23]) && op_index == int'(word[22:20]);
      if (pass == PASS_PREDICT) begin
        op.flip       = 1'b0;
        op.origin     = 1'b0;
        op.gap_before = 0;
      end else begin
        op.flip       = code[0] ^ p0;
        op.origin     = op.we || op.address_first;
        op.gap_before = pending_gap;
        write_index   = first_write(word);
        if (repeat_index == 0 && write_index >= 0 && op_index == write_index &&
            int'(geo.latency) + 1 > write_index) begin
          op.gap_before += int'(geo.latency) + 1 - write_index;
        end
      end
    end
    op.pattern = op.flip ? flip_word : '0;
    op.port_b  = port_of(op.we);
    place(op.sweep, op.row, op.position);
    op.addr = geo.logical_row(op.row, session.scramble) * geo.mux + op.position;
  endfunction

  // Takes the current operation with the read data the macro returned
  function void take(transp_op_t op, word_t data, longint cycle);
    word_t seen;
    test_end = 1'b0;
    if (!op.we) begin
      seen = (data & geo.width_mask) ^ op.pattern;
      if (op.origin) begin
        origin       = seen;
        origin_cycle = cycle;
      end
      if (pass != PASS_RESTORE) state = misr_step(state, seen, misr_w, poly);
    end
    if (pass == PASS_RESTORE) begin
      if (sweep_first_cycle < 0) sweep_first_cycle = cycle;
      sweep_last_cycle = cycle;
      if (!sweep_write) begin
        sweep_write = 1'b1;
      end else begin
        sweep_write = 1'b0;
        step++;
        if (step == geo.depth) sweep_complete = 1'b1;
      end
      return;
    end
    pending_gap = 0;
    pass_ops++;
    step_forward();
    settle();
  endfunction

  // Data an origin-relative write stores
  function word_t write_data(transp_op_t op);
    return (origin ^ op.pattern) & geo.width_mask;
  endfunction
endclass

// Operation counts of a transparent grant, prediction and test passes
function automatic int unsigned transparent_ops(macro_geometry geo, session_cfg session);
  int unsigned total;
  word_list_t  elements;
  pair_cfg_t   pair;
  total = 0;
  foreach (session.pairs[p]) begin
    pair = session.pairs[p];
    if (pair.main_b && geo.port_type == PORT_SP) continue;
    if (flip_mask(pair.bg, 4'(pair.intra_k), WIDTH_W'(geo.width)) == '0) continue;
    elements = transparent_source(pair.alg, session.user_program);
    total += (form_reads_per_word(elements) + form_ops_per_word(elements)) * geo.depth;
  end
  return total;
endfunction

// ============================================================================
// CAM match-line test
// ============================================================================

typedef struct {
  bit            we;
  int unsigned   addr;
  word_t         word;
  bit            valid;
  sno_cam_mode_e mode;
  bit            flip;
  word_t         key;
  int unsigned   element;
  int unsigned   op_index;
  int unsigned   run;
  sno_bg_e       bg;
} cam_step_t;

// Stored word W of a background run: 0101... (bit 0 clear), 1010..., all
// zeros, all ones, cut to the width. C is its complement.
function automatic word_t cam_ml_word(int unsigned run, int unsigned width, bit complement);
  word_t word;
  word = '0;
  for (int b = 0; b < int'(width); b++) begin
    case (run)
      0:       word[b] = b % 2;
      1:       word[b] = !(b % 2);
      2:       word[b] = 1'b0;
      default: word[b] = 1'b1;
    endcase
    word[b] = word[b] ^ complement;
  end
  return word;
endfunction

function automatic sno_bg_e cam_ml_bg(int unsigned run);
  return run < 2 ? BG_INTRA : BG_SOLID;
endfunction

// Operations of CAM-ML: M1 to M3 for each alternating word, M1 to M6 for
// each solid word
function automatic int unsigned cam_ml_length(int unsigned entries, int unsigned width);
  return 20 * entries + 4 * width + 4;
endfunction

// Response word of a search result, laid out as the collar drives it
function automatic word_t cam_response(sno_cam_rsp_t rsp, int unsigned entries);
  word_t       word;
  int unsigned abits;
  abits = cam_addr_bits(entries);
  word  = '0;
  for (int e = 0; e < int'(entries); e++) word[e] = rsp.match[e];
  for (int b = 0; b < int'(abits); b++) word[entries+b] = rsp.addr[b];
  word[entries+abits]   = rsp.hit;
  word[entries+abits+1] = rsp.multi;
  return word;
endfunction

// Walks CAM-ML of one collar in issue order
class cam_gen;
  int unsigned entries;
  int unsigned width;
  int unsigned issued;
  bit          done;
  cam_step_t     list [$];

  function new(int unsigned entries, int unsigned width);
    this.entries = entries;
    this.width   = width;
    build();
    restart();
  endfunction

  function void restart();
    issued = 0;
    done   = list.size() == 0;
  endfunction

  function void add_write(int unsigned run, int unsigned element, int unsigned op_index,
                          int unsigned entry, bit complement, bit valid);
    cam_step_t op;
    op.we       = 1'b1;
    op.addr     = entry;
    op.word     = cam_ml_word(run, width, complement);
    op.valid    = valid;
    op.mode     = CAM_ALL;
    op.flip     = 1'b0;
    op.key      = '0;
    op.element  = element;
    op.op_index = op_index;
    op.run      = run;
    op.bg       = cam_ml_bg(run);
    list.push_back(op);
  endfunction

  // LOW(-1) and HIGH(n) go out as NONE with the index of the operation
  function void add_search(int unsigned run, int unsigned element, int unsigned op_index,
                           bit complement, sno_cam_mode_e mode, int index, int unsigned at,
                           bit flip = 1'b0);
    cam_step_t op;
    op.we       = 1'b0;
    op.word     = '0;
    op.valid    = 1'b0;
    op.mode     = mode;
    op.addr     = index;
    if ((mode == CAM_LOW && index < 0) || (mode == CAM_HIGH && index >= int'(entries))) begin
      op.mode = CAM_NONE;
      op.addr = at;
    end
    op.flip     = flip;
    op.key      = cam_ml_word(run, width, complement);
    if (flip) op.key[op.addr] = ~op.key[op.addr];
    op.element  = element;
    op.op_index = op_index;
    op.run      = run;
    op.bg       = cam_ml_bg(run);
    list.push_back(op);
  endfunction

  function void build();
    list.delete();
    for (int run = 0; run < 4; run++) begin
      for (int i = 0; i < int'(entries); i++) add_write(run, 0, 0, i, 1'b0, 1'b1);
      add_search(run, 1, 0, 1'b0, CAM_ALL, 0, 0);
      for (int b = 0; b < int'(width); b++) add_search(run, 2, 0, 1'b0, CAM_NONE, b, b, 1'b1);
      if (run < 2) continue;
      for (int i = 0; i < int'(entries); i++) begin
        add_write(run, 3, 0, i, 1'b1, 1'b1);
        add_search(run, 3, 1, 1'b1, CAM_LOW, i, i);
        add_search(run, 3, 2, 1'b0, CAM_HIGH, i + 1, i);
      end
      for (int i = int'(entries) - 1; i >= 0; i--) begin
        add_write(run, 4, 0, i, 1'b0, 1'b1);
        add_search(run, 4, 1, 1'b0, CAM_HIGH, i, i);
        add_search(run, 4, 2, 1'b1, CAM_LOW, i - 1, i);
      end
      for (int i = 0; i < int'(entries); i++) begin
        add_write(run, 5, 0, i, 1'b0, 1'b0);
        add_search(run, 5, 1, 1'b0, CAM_HIGH, i + 1, i);
      end
    end
  endfunction

  function bit peek_next(output cam_step_t op);
    if (done) return 1'b0;
    op = list[issued];
    return 1'b1;
  endfunction

  function bit next(output cam_step_t op);
    if (done) return 1'b0;
    op = list[issued];
    issued++;
    done = issued >= list.size();
    return 1'b1;
  endfunction
endclass
