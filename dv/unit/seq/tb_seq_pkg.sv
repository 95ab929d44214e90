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

endpackage
