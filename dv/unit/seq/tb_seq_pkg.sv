// ============================================================================
// tb_seq_pkg.sv : sequencer reference model and program generator
// ============================================================================

package tb_seq_pkg;

  import sno_pkg::*;

  // ==========================================================================
  // Geometry of one collar
  // ==========================================================================

  class seq_geometry;
    int unsigned    depth;
    int unsigned    width;
    int unsigned    mux;
    int unsigned    rows;
    int unsigned    perm      [ROW_W];
    bit             mirror;
    sno_port_type_e port_type;

    function new(sno_collar_cfg_t entry);
      depth     = int'(entry.depth);
      width     = int'(entry.width);
      mux       = int'(entry.mux);
      rows      = depth / mux;
      mirror    = entry.mirror;
      port_type = entry.port_type;
      for (int j = 0; j < int'(ROW_W); j++) perm[j] = int'(entry.row_perm[j]);
    endfunction

    // Row and position of sweep index i, from the address sweep table
    function void position(int unsigned i, bit col_fast, output int unsigned r,
                           output int unsigned c);
      if (!col_fast) begin
        r = i % rows;
        c = i / rows;
      end else begin
        r = i / mux;
        c = i % mux;
      end
    endfunction

    function int unsigned logical_row(int unsigned r, bit scramble);
      int unsigned l;
      if (!scramble) return r;
      l = 0;
      for (int j = 0; j < int'(ROW_W); j++) if ((r >> perm[j]) & 1) l |= 1 << j;
      return l;
    endfunction

    function int unsigned address(int unsigned r, int unsigned c, bit scramble);
      return logical_row(r, scramble) * mux + c;
    endfunction
  endclass

  // ==========================================================================
  // Expected item: one operation or one pause cycle
  // ==========================================================================

  typedef struct {
    bit          gap;
    sno_seq_op_t op;
    int unsigned repeat_index;
    int unsigned sweep;
  } seq_item_t;

  // Decoded element, taken from the bit table of the element words
  typedef struct {
    bit          pause;
    int unsigned pause_cycles;
    int unsigned dir;
    bit          interact;
    int unsigned passes;
    int unsigned ops[$];
    int unsigned masks[$];
  } seq_element_t;

  function automatic seq_element_t decode_word(logic [31:0] word);
    seq_element_t element;
    element.pause        = word[31:30] == 2'd2;
    element.pause_cycles = int'(word[23:0]) + 1;
    element.dir          = int'(word[29:28]);
    element.interact     = word[27];
    element.passes       = int'(word[26:23]) + 1;
    element.ops          = {};
    element.masks        = {};
    if (!element.pause) begin
      for (int i = 0; i <= int'(word[22:20]); i++) begin
        element.ops.push_back(int'(word[2*i+:2]));
        element.masks.push_back(0);
      end
    end
    return element;
  endfunction

  // Built-in algorithms in ASCII March notation: U up, D down, E either. A
  // suffix /E or /O gives the write mask EVEN or ODD, none gives ALL.
  function automatic string builtin_text(int unsigned alg);
    case (alg)
      1: return "E(w0);U(r0,w1);D(r1,w0)";
      2: return "E(w0);U(r0,w1);U(r1,w0);D(r0,w1);D(r1,w0);E(r0)";
      3:
      return {
        "E(w0);U(r0,r0,w0,r0,w1);U(r1,r1,w1,r1,w0);", "D(r0,r0,w0,r0,w1);D(r1,r1,w1,r1,w0);E(r0)"
      };
      4: return "E(w0);U(w1/E,r1/E,w0/O,r1/E,w1/O,w0/E,r1/O,w0)";
      default: return "";
    endcase
  endfunction

  function automatic int unsigned builtin_cost(int unsigned alg);
    case (alg)
      1:       return 5;
      2:       return 10;
      3:       return 22;
      4:       return 9;
      default: return 0;
    endcase
  endfunction

  // Parse March notation into elements
  function automatic void parse_march(string text, ref seq_element_t elements[$]);
    seq_element_t element;
    int unsigned  i;
    elements = {};
    i        = 0;
    while (i < text.len()) begin
      element.pause    = 1'b0;
      element.interact = 1'b0;
      element.passes   = 1;
      element.ops      = {};
      element.masks    = {};
      case (text[i])
        "U":     element.dir = 0;
        "D":     element.dir = 1;
        default: element.dir = 2;
      endcase
      i += 2;
      while (text[i] != ")") begin
        if (text[i] == "r" || text[i] == "w") begin
          element.ops.push_back((text[i] == "w" ? 2 : 0) + (text[i+1] == "1" ? 1 : 0));
          i += 2;
          if (text[i] == "/") begin
            element.masks.push_back(text[i+1] == "E" ? 1 : 2);
            i += 2;
          end else begin
            element.masks.push_back(0);
          end
        end else begin
          i++;
        end
      end
      elements.push_back(element);
      i += 2;
    end
  endfunction

  // ==========================================================================
  // Reference sequence of one collar
  // ==========================================================================

  class seq_reference;
    seq_item_t   items       [        $];
    bit          pair_na;
    bit          interact_na;
    int unsigned op_count    [MAX_PAIRS];

    function void build(seq_geometry geometry, bit scramble, logic [31:0] pairs[MAX_PAIRS],
                        int unsigned pair_count, logic [31:0] prog[MAX_ELEMENTS],
                        int unsigned prog_len);
      int unsigned pairs_used[$];
      items       = {};
      pair_na     = 1'b0;
      interact_na = 1'b0;
      for (int p = 0; p < int'(MAX_PAIRS); p++) op_count[p] = 0;
      for (int p = 0; p < int'(pair_count) && p < int'(MAX_PAIRS); p++) begin
        if (pairs[p][13] && geometry.port_type == PORT_SP) pair_na = 1'b1;
        else pairs_used.push_back(p);
      end
      foreach (pairs_used[n]) begin
        build_pair(geometry, scramble, pairs_used[n], pairs[pairs_used[n]], prog, prog_len);
      end
      for (int n = items.size() - 1; n >= 0; n--) begin
        if (!items[n].gap) begin
          items[n].op.last = 1'b1;
          break;
        end
      end
    endfunction

    function void build_pair(seq_geometry geometry, bit scramble, int unsigned pair,
                             logic [31:0] entry, logic [31:0] prog[MAX_ELEMENTS],
                             int unsigned prog_len);
      seq_element_t elements   [$];
      int unsigned  alg;
      int unsigned  last_march;
      bit           value;
      sno_desc_t    desc;
      alg = int'(entry[2:0]);
      if (alg == 0) begin
        elements = {};
        for (int e = 0; e < int'(prog_len); e++) elements.push_back(decode_word(prog[e]));
      end else begin
        parse_march(builtin_text(alg), elements);
      end

      // A pause after the last March element is not run.
      last_march = 0;
      foreach (elements[e]) if (!elements[e].pause) last_march = e;

      desc           = '0;
      desc.bg        = sno_bg_e'(entry[6:4]);
      desc.intra_k   = entry[11:8];
      desc.mirror_en = scramble;
      value          = 1'b0;

      for (int e = 0; e <= int'(last_march); e++) begin
        if (elements[e].pause) begin
          for (int k = 0; k < int'(elements[e].pause_cycles); k++) push_gap();
          continue;
        end
        value = run_element(geometry, scramble, pair, entry, e, elements[e], value, desc);
      end
    endfunction

    function void push_gap();
      seq_item_t item;
      item.gap          = 1'b1;
      item.op           = '0;
      item.repeat_index = 0;
      item.sweep        = 0;
      items.push_back(item);
    endfunction

    // Runs one March element and returns the value it leaves in every cell.
    function bit run_element(seq_geometry geometry, bit scramble, int unsigned pair,
                             logic [31:0] entry, int unsigned element_index, seq_element_t element,
                             bit value_in, sno_desc_t desc);
      bit          col_fast;
      bit          down;
      bit          value_out;
      int unsigned i;
      int unsigned r;
      int unsigned c;
      int unsigned pr;
      int unsigned pc;
      bit          neighbor;
      seq_item_t   item;
      col_fast  = entry[12];
      down      = element.dir == 1;

      // Value left: the last write, or the value before the element
      value_out = value_in;
      foreach (element.ops[k]) if (element.ops[k] >= 2) value_out = element.ops[k][0];
      if (element.interact && geometry.port_type == PORT_SP) interact_na = 1'b1;

      for (int n = 0; n < int'(geometry.depth); n++) begin
        i = down ? geometry.depth - 1 - n : n;
        geometry.position(i, col_fast, r, c);
        neighbor = 1'b0;
        pr       = 0;
        pc       = 0;
        if (n > 0) begin
          geometry.position(down ? i + 1 : i - 1, col_fast, pr, pc);
          neighbor = (pr == r && (pc + 1 == c || c + 1 == pc)) ||
              (pc == c && (pr + 1 == r || r + 1 == pr));
        end
        for (int pass = 0; pass < int'(element.passes); pass++) begin
          foreach (element.ops[k]) begin
            item.gap = 1'b0;
            item.repeat_index = pass;
            item.sweep = i;
            item.op = '0;
            item.op.valid = 1'b1;
            item.op.we = element.ops[k] >= 2;
            item.op.addr = ADDR_W'(geometry.address(r, c, scramble));
            item.op.row = ROW_W'(r);
            item.op.col = COL_W'(c);
            item.op.desc = desc;
            item.op.desc.row_parity = r[0];
            item.op.desc.col_parity = c[0];
            item.op.desc.invert = element.ops[k][0];
            item.op.desc.wmask = sno_wmask_e'(element.masks[k]);
            item.op.pair_en        = element.interact && element.ops[k] < 2 && neighbor &&
                geometry.port_type != PORT_SP;
            if (item.op.pair_en) begin
              item.op.pair_addr            = ADDR_W'(geometry.address(pr, pc, scramble));
              item.op.pair_desc            = desc;
              item.op.pair_desc.row_parity = pr[0];
              item.op.pair_desc.col_parity = pc[0];
              item.op.pair_desc.invert     = value_out;
            end
            item.op.main_b  = entry[13] && geometry.port_type == PORT_DP;
            item.op.element = ELEM_W'(element_index);
            item.op.op      = OPIDX_W'(k);
            item.op.pair    = PAIR_W'(pair);
            item.op.bg      = sno_bg_e'(entry[6:4]);
            items.push_back(item);
            op_count[pair]++;
          end
        end
      end
      return value_out;
    endfunction
  endclass

  // ==========================================================================
  // Field comparison
  // ==========================================================================

  // Pair fields are compared only when a paired write is expected.
  function automatic string op_mismatch(sno_seq_op_t seen, sno_seq_op_t expected);
    string text;
    text = "";
    if (seen.valid !== expected.valid) text = {text, " valid"};
    if (seen.we !== expected.we) text = {text, " we"};
    if (seen.addr !== expected.addr) text = {text, " addr"};
    if (seen.row !== expected.row) text = {text, " row"};
    if (seen.col !== expected.col) text = {text, " col"};
    if (seen.desc !== expected.desc) text = {text, " desc"};
    if (seen.pair_en !== expected.pair_en) text = {text, " pair_en"};
    if (expected.pair_en && seen.pair_addr !== expected.pair_addr) text = {text, " pair_addr"};
    if (expected.pair_en && seen.pair_desc !== expected.pair_desc) text = {text, " pair_desc"};
    if (seen.main_b !== expected.main_b) text = {text, " main_b"};
    if (seen.element !== expected.element) text = {text, " element"};
    if (seen.op !== expected.op) text = {text, " op"};
    if (seen.pair !== expected.pair) text = {text, " pair"};
    if (seen.bg !== expected.bg) text = {text, " bg"};
    if (seen.last !== expected.last) text = {text, " last"};
    if (seen.pass !== expected.pass) text = {text, " pass"};
    if (seen.pass_first !== expected.pass_first) text = {text, " pass_first"};
    if (seen.pass_last !== expected.pass_last) text = {text, " pass_last"};
    if (seen.signature !== expected.signature) text = {text, " signature"};
    return text;
  endfunction

  // ==========================================================================
  // Program generator
  // ==========================================================================

  // Builds legal programs by tracking the cell value while ops are drawn.
  class seq_program;
    logic [31:0] words[MAX_ELEMENTS];
    int unsigned length;

    function logic [31:0] march_word(int unsigned dir, bit interact, int unsigned passes,
                                     int unsigned ops[$]);
      logic [31:0] word;
      word        = '0;
      word[31:30] = 2'd1;
      word[29:28] = 2'(dir);
      word[27]    = interact;
      word[26:23] = 4'(passes - 1);
      word[22:20] = 3'(ops.size() - 1);
      foreach (ops[i]) word[2*i+:2] = 2'(ops[i]);
      return word;
    endfunction

    function logic [31:0] pause_word(int unsigned cycles);
      logic [31:0] word;
      word        = '0;
      word[31:30] = 2'd2;
      word[23:0]  = 24'(cycles - 1);
      return word;
    endfunction

    // Operation list that starts and ends at the same cell value, so any
    // number of passes stays legal, or a single pass otherwise.
    function void random_ops(ref bit value, ref int unsigned ops[$], ref int unsigned passes,
                             input bit first);
      int unsigned count;
      bit          start;
      ops   = {};
      count = 1 + $urandom_range(0, MAX_OPS - 1);
      start = value;
      for (int i = 0; i < int'(count); i++) begin
        if ((first && i == 0) || $urandom_range(0, 1)) begin
          value = 1'($urandom_range(0, 1));
          ops.push_back(2 + value);
        end else begin
          ops.push_back(value);
        end
      end
      passes = 1;
      if (value == start || ops[0] >= 2) begin
        passes = 1 + ($urandom_range(0, 3) == 0 ? $urandom_range(0, 15) : $urandom_range(0, 2));
      end
    endfunction

    function void randomize_program(int unsigned max_length, bit allow_interact);
      bit          value;
      int unsigned ops    [$];
      int unsigned passes;
      length = 1 + $urandom_range(0, max_length - 1);
      foreach (words[e]) words[e] = '0;
      value = 1'b0;
      for (int e = 0; e < int'(length); e++) begin
        if (e > 0 && $urandom_range(0, 4) == 0) begin
          words[e] = pause_word($urandom_range(0, 3) == 0 ? 1 : 1 + $urandom_range(0, 6));
          continue;
        end
        random_ops(value, ops, passes, e == 0);
        words[e] =
            march_word($urandom_range(0, 2), allow_interact && $urandom_range(0, 1), passes, ops);
      end
    endfunction
  endclass

  // Reference READ_VALUE rule: walks every pass of every element
  function automatic bit read_value_ok(logic [31:0] words[MAX_ELEMENTS], int unsigned length);
    seq_element_t element;
    bit           value;
    value = 1'b0;
    for (int e = 0; e < int'(length); e++) begin
      element = decode_word(words[e]);
      if (element.pause) continue;
      for (int pass = 0; pass < int'(element.passes); pass++) begin
        foreach (element.ops[k]) begin
          if (element.ops[k] >= 2) value = element.ops[k][0];
          else if (element.ops[k][0] != value) return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // Transparent form
  // ==========================================================================

  // Bit b of the flip mask F from the table of the transparent form
  function automatic bit flip_bit(int unsigned bg, int unsigned k, int unsigned width,
                                  int unsigned b);
    if (b >= width) return 1'b0;
    if (bg == 0) return 1'b1;
    if (bg == 5 && k >= 1 && k <= 8) return 1'((b >> (k - 1)) & 1);
    return 1'b0;
  endfunction

  function automatic bit flip_zero(int unsigned bg, int unsigned k, int unsigned width);
    for (int unsigned b = 0; b < MAX_WIDTH; b++) if (flip_bit(bg, k, width, b)) return 1'b0;
    return 1'b1;
  endfunction

  // MATS+ runs with its trailing read in a transparent session.
  function automatic string transp_text(int unsigned alg);
    if (alg == 1) return "E(w0);U(r0,w1);D(r1,w0);E(r0)";
    return builtin_text(alg);
  endfunction

  // Value of the last write of an operation list, or the value given
  function automatic bit last_write(seq_element_t element, bit value);
    foreach (element.ops[k]) if (element.ops[k] >= 2) value = element.ops[k][0];
    return value;
  endfunction

  // First transparent rule a committed program breaks, 1 to 6 for T1 to T6,
  // or 0 when it has a transparent form
  function automatic int unsigned form_rule(logic [31:0] words[MAX_ELEMENTS], int unsigned length);
    seq_element_t elements    [$];
    bit           p0;
    bit           value;
    bit           reads_after;
    int           last_march;
    for (int e = 0; e < int'(length); e++) elements.push_back(decode_word(words[e]));
    if (elements[0].pause) return 1;
    foreach (elements[0].ops[k]) if (elements[0].ops[k] < 2) return 1;
    for (int e = 1; e < int'(length); e++) begin
      if (!elements[e].pause && elements[e].ops[0] >= 2) return 2;
    end
    foreach (elements[e]) if (!elements[e].pause && elements[e].interact) return 3;
    p0    = last_write(elements[0], 1'b0);
    value = p0;
    for (int e = 1; e < int'(length); e++) begin
      if (!elements[e].pause) value = last_write(elements[e], value);
    end
    if (value != p0) return 4;
    reads_after = 1'b0;
    last_march  = 0;
    for (int e = 1; e < int'(length); e++) begin
      if (elements[e].pause) continue;
      last_march = e;
      foreach (elements[e].ops[k]) if (elements[e].ops[k] < 2) reads_after = 1'b1;
    end
    if (!reads_after) return 5;
    foreach (elements[last_march].ops[k]) if (elements[last_march].ops[k] >= 2) return 6;
    return 0;
  endfunction

  // Session refusal cause from the pair list: 1 ALGORITHM, 2 BACKGROUND, 0 none.
  // A SIGNATURE pair (5) is refused by neither rule.
  function automatic int unsigned refusal_cause(logic [31:0] pairs[MAX_PAIRS],
                                                int unsigned pair_count, bit has_form);
    for (int p = 0; p < int'(pair_count); p++) begin
      if (pairs[p][2:0] == 5) continue;
      if (pairs[p][2:0] >= 4 || (pairs[p][2:0] == 0 && !has_form)) return 1;
    end
    for (int p = 0; p < int'(pair_count); p++) begin
      if (pairs[p][2:0] == 5) continue;
      if (!(pairs[p][6:4] == 0 || (pairs[p][6:4] == 5 && pairs[p][11:8] >= 1 &&
                                   pairs[p][11:8] <= 8)))
        return 2;
    end
    return 0;
  endfunction

  // One expected cycle of a transparent run: an operation, a pause cycle or
  // an idle cycle of the spacing rule
  typedef struct {
    bit          gap;
    bit          spacing;
    bit          pause;
    sno_seq_op_t op;
    int unsigned sweep;
    int unsigned element;
    int unsigned dir;
    int unsigned position;
    bit          address_first;
    bit          address_last;
    bit          find_flip;
    bit          leave_flip;
  } transp_item_t;

  class transp_reference;
    transp_item_t        items        [        $];
    bit                  pair_na;
    int unsigned         latency;
    int unsigned         predict_count[MAX_PAIRS];
    int unsigned         test_cycles  [MAX_PAIRS];
    seq_geometry         geometry;
    bit                  scramble;
    logic         [31:0] entries      [MAX_PAIRS];

    function void build(seq_geometry geometry_in, int unsigned latency_in, bit scramble_in,
                        logic [31:0] pairs[MAX_PAIRS], int unsigned pair_count,
                        logic [31:0] prog[MAX_ELEMENTS], int unsigned prog_len);
      geometry = geometry_in;
      latency  = latency_in;
      scramble = scramble_in;
      entries  = pairs;
      items    = {};
      pair_na  = 1'b0;
      for (int p = 0; p < int'(MAX_PAIRS); p++) begin
        predict_count[p] = 0;
        test_cycles[p]   = 0;
      end
      for (int p = 0; p < int'(pair_count); p++) begin
        if ((pairs[p][13] && geometry.port_type == PORT_SP) || flip_zero(
                pairs[p][6:4], pairs[p][11:8], geometry.width
            )) begin
          pair_na = 1'b1;
          continue;
        end
        build_pair(p, pairs[p], prog, prog_len);
      end
      for (int n = items.size() - 1; n >= 0; n--) begin
        if (!items[n].gap) begin
          items[n].op.last = 1'b1;
          break;
        end
      end
    endfunction

    // Operation at sweep index i of a pair, with every field the pass sets
    // left at zero
    function transp_item_t make_op(int unsigned pair, int unsigned i);
      transp_item_t item;
      int unsigned r;
      int unsigned c;
      logic [31:0] entry;
      entry = entries[pair];
      geometry.position(i, entry[12], r, c);
      item                    = '{default: 0};
      item.op                 = '0;
      item.op.valid           = 1'b1;
      item.op.addr            = ADDR_W'(geometry.address(r, c, scramble));
      item.op.row             = ROW_W'(r);
      item.op.col             = COL_W'(c);
      item.op.desc.bg         = sno_bg_e'(entry[6:4]);
      item.op.desc.intra_k    = entry[11:8];
      item.op.desc.row_parity = r[0];
      item.op.desc.col_parity = c[0];
      item.op.desc.wmask      = WMASK_ALL;
      item.op.desc.mirror_en  = scramble;
      item.op.desc.transp     = 1'b1;
      item.op.main_b          = entry[13] && geometry.port_type == PORT_DP;
      item.op.pair            = PAIR_W'(pair);
      item.op.bg              = sno_bg_e'(entry[6:4]);
      item.sweep              = i;
      return item;
    endfunction

    function transp_item_t gap_item(bit spacing);
      transp_item_t item;
      item         = '{default: 0};
      item.op      = '0;
      item.gap     = 1'b1;
      item.spacing = spacing;
      return item;
    endfunction

    function void push_gap(bit spacing, bit pause, int unsigned element, bit flip);
      transp_item_t item;
      item            = gap_item(spacing);
      item.pause      = pause;
      item.element    = element;
      item.find_flip  = flip;
      item.leave_flip = flip;
      items.push_back(item);
    endfunction

    function void build_pair(int unsigned pair, logic [31:0] entry, logic [31:0] prog[MAX_ELEMENTS],
                             int unsigned prog_len);
      seq_element_t elements    [$];
      transp_item_t item;
      int unsigned  last_march;
      int unsigned  first;
      int unsigned  i;
      int           first_write;
      bit           p0;
      bit           value;
      bit           value_left;
      if (entry[2:0] == 0) begin
        for (int e = 0; e < int'(prog_len); e++) elements.push_back(decode_word(prog[e]));
      end else begin
        parse_march(transp_text(entry[2:0]), elements);
      end
      last_march = 0;
      foreach (elements[e]) if (!elements[e].pause) last_march = e;
      p0 = last_write(elements[0], 1'b0);

      // Prediction pass: the reads of the form, in test-pass order
      first = items.size();
      for (int e = 1; e <= int'(last_march); e++) begin
        if (elements[e].pause) continue;
        for (int n = 0; n < int'(geometry.depth); n++) begin
          i = elements[e].dir == 1 ? geometry.depth - 1 - n : n;
          for (int pass = 0; pass < int'(elements[e].passes); pass++) begin
            foreach (elements[e].ops[k]) begin
              if (elements[e].ops[k] >= 2) continue;
              item            = make_op(pair, i);
              item.op.element = ELEM_W'(e);
              item.op.op      = OPIDX_W'(k);
              item.op.pass    = PASS_PREDICT;
              items.push_back(item);
              predict_count[pair]++;
            end
          end
        end
      end
      items[first].op.pass_first = 1'b1;
      items[$].op.pass_last      = 1'b1;

      // Test pass: flips against p0, origin marks and the spacing rule
      first                      = items.size();
      value                      = p0;
      for (int e = 1; e <= int'(last_march); e++) begin
        if (elements[e].pause) begin
          for (int k = 0; k < int'(elements[e].pause_cycles); k++) push_gap(0, 1, e, value ^ p0);
          continue;
        end
        value_left  = last_write(elements[e], value);
        first_write = -1;
        foreach (elements[e].ops[k]) begin
          if (elements[e].ops[k] >= 2 && first_write < 0) first_write = k;
        end
        for (int n = 0; n < int'(geometry.depth); n++) begin
          i = elements[e].dir == 1 ? geometry.depth - 1 - n : n;
          for (int pass = 0; pass < int'(elements[e].passes); pass++) begin
            foreach (elements[e].ops[k]) begin
              if (pass == 0 && k == first_write) begin
                for (int g = k; g < int'(latency) + 1; g++) push_gap(1, 0, e, 0);
              end
              item = make_op(pair, i);
              item.op.we = elements[e].ops[k] >= 2;
              item.op.desc.invert = elements[e].ops[k][0] ^ p0;
              item.op.desc.origin = item.op.we || (pass == 0 && k == 0);
              item.op.element = ELEM_W'(e);
              item.op.op = OPIDX_W'(k);
              item.op.pass = PASS_TEST;
              item.element = e;
              item.dir = elements[e].dir;
              item.position = n;
              item.address_first = pass == 0 && k == 0;
              item.address_last  = pass == int'(elements[e].passes) - 1 &&
                  k == elements[e].ops.size() - 1;
              item.find_flip = value ^ p0;
              item.leave_flip = value_left ^ p0;
              items.push_back(item);
            end
          end
        end
        value = value_left;
      end
      test_cycles[pair] = items.size() - first;
      for (int n = int'(first); n < items.size(); n++) begin
        if (!items[n].gap) begin
          items[n].op.pass_first = 1'b1;
          break;
        end
      end
      items[$].op.pass_last = 1'b1;
    endfunction

    // Expected cycles after an abort taken while items[position] is next.
    // Returns 0 when the abort needs no restore sweep.
    function bit abort_items(int unsigned position, ref transp_item_t tail[$]);
      transp_item_t next;
      transp_item_t item;
      int unsigned  q;
      int unsigned  pair;
      int unsigned  stop;
      int unsigned  i;
      bit           stopped_inside;
      bit           down;
      bit           find;
      bit           leave;
      tail = {};
      q    = position;
      while (q < items.size() && items[q].gap) q++;
      if (q >= items.size()) return 1'b0;
      next = items[q];
      if (next.op.pass != PASS_TEST || next.op.pass_first) return 1'b0;
      pair = next.op.pair;

      if (items[position].pause) begin
        // A pause finds and leaves the value of the March element before it
        find           = items[position].find_flip;
        leave          = find;
        down           = 1'b0;
        stop           = 0;
        stopped_inside = 1'b0;
        next.element   = items[position].element;
        tail.push_back(gap_item(0));
      end else begin
        find           = next.find_flip;
        leave          = next.leave_flip;
        down           = next.dir == 1;
        stop           = next.position;
        stopped_inside = !next.address_first;
        if (next.address_first) begin
          tail.push_back(gap_item(0));
        end else begin
          // The cut pass makes no signature compare, so its last operation
          // carries no pass-last mark when the interrupted address ends it
          for (int unsigned r = position; r < items.size(); r++) begin
            tail.push_back(items[r]);
            tail[$].op.last      = 1'b0;
            tail[$].op.pass_last = 1'b0;
            if (!items[r].gap && items[r].address_last) break;
          end
        end
      end

      // Restore sweep
      for (int unsigned n = 0; n < geometry.depth; n++) begin
        i                   = down ? geometry.depth - 1 - n : n;
        item                = make_op(pair, i);
        item.op.desc.invert = (n < stop || (n == stop && stopped_inside)) ? leave : find;
        item.op.desc.origin = 1'b1;
        item.op.element     = ELEM_W'(next.element);
        item.op.pass        = PASS_RESTORE;
        item.op.pass_first  = n == 0;
        tail.push_back(item);
        for (int g = 0; g < int'(latency); g++) tail.push_back(gap_item(1));
        item.op.we          = 1'b1;
        item.op.desc.invert = 1'b0;
        item.op.pass_first  = 1'b0;
        item.op.pass_last   = n == geometry.depth - 1;
        tail.push_back(item);
      end
      return 1'b1;
    endfunction
  endclass

  // Programs that have a transparent form: element 0 only writes, every later
  // March element starts with a read, the last only reads and the cell ends
  // at p0. Pauses go anywhere after element 0.
  function automatic void transp_program(ref logic [31:0] words[MAX_ELEMENTS],
                                         ref int unsigned length);
    seq_program  generator;
    int unsigned ops       [$];
    int unsigned count;
    bit          p0;
    bit          value;
    bit          start;
    int unsigned passes;
    generator = new();
    foreach (words[e]) words[e] = '0;
    ops   = {};
    count = $urandom_range(1, 3);
    for (int k = 0; k < int'(count); k++) ops.push_back(2 + $urandom_range(0, 1));
    p0       = ops[$] == 3;
    words[0] = generator.march_word($urandom_range(0, 2), 1'b0, $urandom_range(1, 2), ops);
    length   = 1;
    value    = p0;
    for (int middle = $urandom_range(0, 3); middle >= 0 && length < 13; middle--) begin
      if ($urandom_range(0, 3) == 0) begin
        words[length] = generator.pause_word($urandom_range(1, 6));
        length++;
      end
      start = value;
      ops   = {};
      ops.push_back(0 + value);
      count = $urandom_range(1, 6);
      for (int k = 0; k < int'(count); k++) begin
        if ($urandom_range(0, 1)) begin
          value = 1'($urandom_range(0, 1));
          ops.push_back(2 + value);
        end else begin
          ops.push_back(0 + value);
        end
      end
      // The cell returns to p0 before the last element
      if (middle == 0 && value != p0) begin
        value = p0;
        ops.push_back(2 + value);
      end
      passes = value == start ? $urandom_range(1, 3) : 1;
      words[length] = generator.march_word($urandom_range(0, 2), 1'b0, passes, ops);
      length++;
    end
    if (value != p0) begin
      words[length] = generator.march_word($urandom_range(0, 2), 1'b0, 1, '{0 + value, 2 + p0});
      length++;
    end
    if ($urandom_range(0, 2) == 0) begin
      words[length] = generator.pause_word($urandom_range(1, 4));
      length++;
    end
    ops   = {};
    count = $urandom_range(1, 3);
    for (int k = 0; k < int'(count); k++) ops.push_back(0 + p0);
    words[length] = generator.march_word($urandom_range(0, 2), 1'b0, $urandom_range(1, 2), ops);
    length++;
    if ($urandom_range(0, 3) == 0) begin
      words[length] = generator.pause_word($urandom_range(1, 4));
      length++;
    end
  endfunction

endpackage
