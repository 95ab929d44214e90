// ============================================================================
// tb_cam_pkg.sv : CAM core model with fault injection
// ============================================================================

package tb_cam_pkg;
  import sno_pkg::*;

  typedef bit [DATA_W-1:0] cam_word_t;

  // ==========================================================================
  // Fault classes
  // ==========================================================================

  // Listed in plan order. Entry faults come first, then the shared ones.
  typedef enum int unsigned {
    CAM_CELL_SA0,
    CAM_CELL_SA1,
    CAM_CMP_NEVER,
    CAM_CMP_ALWAYS,
    CAM_ML_SA0,
    CAM_ML_SA1,
    CAM_ML_AND,
    CAM_ML_OR,
    CAM_VALID_SA0,
    CAM_VALID_SA1,
    CAM_WDEC_NONE,
    CAM_WDEC_WRONG,
    CAM_WDEC_SECOND,
    CAM_SL_SA0,
    CAM_SL_SA1,
    CAM_SL_AND,
    CAM_SL_OR,
    CAM_ENC_SA0,
    CAM_ENC_SA1,
    CAM_MULTI_SA0,
    CAM_MULTI_SA1
  } cam_fault_kind_e;

  localparam int unsigned CAM_KINDS = 21;

  function automatic string cam_kind_name(cam_fault_kind_e kind);
    case (kind)
      CAM_CELL_SA0:    return "cell SA0";
      CAM_CELL_SA1:    return "cell SA1";
      CAM_CMP_NEVER:   return "compare never";
      CAM_CMP_ALWAYS:  return "compare always";
      CAM_ML_SA0:      return "match line SA0";
      CAM_ML_SA1:      return "match line SA1";
      CAM_ML_AND:      return "match AND bridge";
      CAM_ML_OR:       return "match OR bridge";
      CAM_VALID_SA0:   return "valid SA0";
      CAM_VALID_SA1:   return "valid SA1";
      CAM_WDEC_NONE:   return "decoder none";
      CAM_WDEC_WRONG:  return "decoder wrong";
      CAM_WDEC_SECOND: return "decoder second";
      CAM_SL_SA0:      return "search SA0";
      CAM_SL_SA1:      return "search SA1";
      CAM_SL_AND:      return "search AND bridge";
      CAM_SL_OR:       return "search OR bridge";
      CAM_ENC_SA0:     return "encoder SA0";
      CAM_ENC_SA1:     return "encoder SA1";
      CAM_MULTI_SA0:   return "multi-hit SA0";
      CAM_MULTI_SA1:   return "multi-hit SA1";
      default:         return "unknown";
    endcase
  endfunction

  // Search lines in key-bit order (true 0, complement 0, true 1, ...) as
  // the macro lays them out, or all true lines before all complement lines
  typedef enum bit {
    CAM_INTERLEAVED = 1'b0,
    CAM_SPLIT       = 1'b1
  } cam_layout_e;

  function automatic void cam_line_bit(int unsigned line, int unsigned width, cam_layout_e layout,
                                       output int unsigned key_bit, output bit complement);
    if (layout == CAM_INTERLEAVED) begin
      key_bit    = line / 2;
      complement = line % 2;
    end else begin
      key_bit    = line % width;
      complement = line >= width;
    end
  endfunction

  function automatic string cam_line_name(int unsigned line, int unsigned width,
                                          cam_layout_e layout);
    int unsigned key_bit;
    bit          complement;
    cam_line_bit(line, width, layout, key_bit, complement);
    return $sformatf("%s %0d", complement ? "complement" : "true", key_bit);
  endfunction

  class cam_fault;
    cam_fault_kind_e kind;
    int unsigned     entry;
    // Bridged or decoded entry, or the second bridged search line
    int unsigned     other;
    // Cell bit, search line or address bit
    int unsigned     index;
    // Key width and search-line order, for search-line faults
    int unsigned     width;
    cam_layout_e     layout;

    function new(cam_fault_kind_e kind, int unsigned entry = 0, int unsigned index = 0,
                 int unsigned other = 0, int unsigned width = 0,
                 cam_layout_e layout = CAM_INTERLEAVED);
      this.kind   = kind;
      this.entry  = entry;
      this.index  = index;
      this.other  = other;
      this.width  = width;
      this.layout = layout;
    endfunction

    // Search lines, the encoder and multi-hit serve every entry
    function bit shared();
      return kind inside {CAM_SL_SA0, CAM_SL_SA1, CAM_SL_AND, CAM_SL_OR, CAM_ENC_SA0, CAM_ENC_SA1,
                          CAM_MULTI_SA0, CAM_MULTI_SA1};
    endfunction

    // Entries whose records credit the fault
    function bit names(int unsigned e);
      if (shared()) return 1'b0;
      if (kind inside {CAM_ML_AND, CAM_ML_OR, CAM_WDEC_WRONG, CAM_WDEC_SECOND})
        return e == entry || e == other;
      return e == entry;
    endfunction

    function string describe();
      case (kind)
        CAM_CELL_SA0, CAM_CELL_SA1, CAM_CMP_NEVER, CAM_CMP_ALWAYS:
          return $sformatf("%s entry %0d bit %0d", cam_kind_name(kind), entry, index);
        CAM_ML_SA0, CAM_ML_SA1, CAM_VALID_SA0, CAM_VALID_SA1, CAM_WDEC_NONE:
          return $sformatf("%s entry %0d", cam_kind_name(kind), entry);
        CAM_ML_AND, CAM_ML_OR:
          return $sformatf("%s entries %0d and %0d", cam_kind_name(kind), entry, other);
        CAM_WDEC_WRONG:
          return $sformatf("%s entry %0d writes %0d", cam_kind_name(kind), entry, other);
        CAM_WDEC_SECOND:
          return $sformatf("%s entry %0d also writes %0d", cam_kind_name(kind), entry, other);
        CAM_SL_SA0, CAM_SL_SA1:
          return $sformatf("%s line %0d (%s)", cam_kind_name(kind), index,
                           cam_line_name(index, width, layout));
        CAM_SL_AND, CAM_SL_OR:
          return $sformatf("%s lines %0d and %0d (%s, %s)", cam_kind_name(kind), index, other,
                           cam_line_name(index, width, layout), cam_line_name(other, width, layout));
        CAM_ENC_SA0, CAM_ENC_SA1:
          return $sformatf("%s address bit %0d", cam_kind_name(kind), index);
        default: return cam_kind_name(kind);
      endcase
    endfunction

    // One fault of the class, placed at random on a CAM of the given size
    static function cam_fault draw(int unsigned entries, int unsigned width, cam_fault_kind_e kind,
                                   cam_layout_e layout = CAM_INTERLEAVED);
      cam_fault fault;
      int unsigned entry;
      int unsigned other;
      entry = $urandom_range(entries - 1);
      other = $urandom_range(entries - 2);
      if (other >= entry) other++;
      case (kind)
        CAM_CELL_SA0, CAM_CELL_SA1, CAM_CMP_NEVER, CAM_CMP_ALWAYS:
          fault = new(kind, entry, $urandom_range(width - 1));
        CAM_ML_AND, CAM_ML_OR: begin
          entry = $urandom_range(entries - 2);
          fault = new(kind, entry, 0, entry + 1);
        end
        CAM_WDEC_WRONG, CAM_WDEC_SECOND: fault = new(kind, entry, 0, other);
        CAM_SL_SA0, CAM_SL_SA1:
          fault = new(kind, 0, $urandom_range(2 * width - 1), 0, width, layout);
        CAM_SL_AND, CAM_SL_OR: begin
          other = $urandom_range(2 * width - 2);
          fault = new(kind, 0, other, other + 1, width, layout);
        end
        CAM_ENC_SA0, CAM_ENC_SA1: fault = new(kind, 0, $urandom_range(cam_addr_bits(entries) - 1));
        default: fault = new(kind, entry);
      endcase
      return fault;
    endfunction
  endclass

  // ==========================================================================
  // CAM core
  // ==========================================================================

  class cam_model;
    int unsigned entries;
    int unsigned width;
    int unsigned address_bits;
    cam_word_t   width_mask;

    cam_word_t   words [];
    bit          valid [];
    cam_fault    faults[$];

    // Faults folded into masks, rebuilt by add_fault and clear_faults
    protected cam_word_t cell_zero   [];
    protected cam_word_t cell_one    [];
    protected cam_word_t never_discharge  [];
    protected cam_word_t always_discharge [];
    protected bit        valid_zero  [];
    protected bit        valid_one   [];
    protected bit        line_zero   [];
    protected bit        line_one    [];
    protected int        write_first [];
    protected int        write_second[];
    protected int        ml_and      [$];
    protected int        ml_or       [$];
    protected bit        search_faulty;
    protected bit        [CAM_ADDR_W-1:0] encoder_zero;
    protected bit        [CAM_ADDR_W-1:0] encoder_one;
    protected bit        multi_zero;
    protected bit        multi_one;

    function new(int entries, int width);
      this.entries = entries;
      this.width   = width;
      address_bits = cam_addr_bits(entries);
      width_mask   = '0;
      for (int b = 0; b < width; b++) width_mask[b] = 1'b1;
      words = new[entries];
      valid = new[entries];
      foreach (words[e]) begin
        words[e] = '0;
        valid[e] = 1'b0;
      end
      clear_faults();
    endfunction

    // Power-up content: random words and valid bits
    function void randomize_contents();
      foreach (words[e]) begin
        for (int b = 0; b < int'(DATA_W); b += 32) words[e][b+:32] = $urandom();
        words[e] &= width_mask;
        valid[e] = $urandom_range(1);
      end
    endfunction

    // Same content and faults, for a run that must leave this one alone
    function cam_model copy();
      cam_model twin;
      twin       = new(entries, width);
      twin.words = words;
      twin.valid = valid;
      foreach (faults[i]) twin.faults.push_back(faults[i]);
      twin.rebuild();
      return twin;
    endfunction

    // ------------------------------------------------------------------------
    // Ports
    // ------------------------------------------------------------------------

    function void write(int entry, cam_word_t word, bit valid);
      if (entry < 0 || entry >= int'(entries)) return;
      if (write_first[entry] >= 0) store(write_first[entry], word, valid);
      if (write_second[entry] >= 0) store(write_second[entry], word, valid);
    endfunction

    protected function void store(int entry, cam_word_t word, bit valid);
      words[entry]      = word & width_mask;
      this.valid[entry] = valid;
    endfunction

    // What the cells hold, stuck cells and valid bits included
    function void peek(int entry, output cam_word_t word, output bit valid);
      word  = ((words[entry] & ~cell_zero[entry]) | cell_one[entry]) & width_mask;
      valid = (this.valid[entry] | valid_one[entry]) & ~valid_zero[entry];
    endfunction

    function sno_cam_rsp_t search(cam_word_t key);
      sno_cam_rsp_t rsp;
      cam_word_t    high_lines;
      cam_word_t    low_lines;
      cam_word_t    stored;
      cam_word_t    discharge;
      bit           stored_valid;
      bit           [MAX_CAM_ENTRIES-1:0] lines;
      int unsigned  count;

      // Search lines: true line carries the key bit, complement its inverse
      high_lines = key & width_mask;
      low_lines  = ~key & width_mask;
      if (search_faulty) drive_lines(high_lines, low_lines);

      // Match lines precharge and discharge through any mismatching cell
      lines = '0;
      for (int e = 0; e < int'(entries); e++) begin
        peek(e, stored, stored_valid);
        discharge = (stored & low_lines) | (~stored & high_lines);
        discharge = ((discharge & ~never_discharge[e]) | always_discharge[e]) & width_mask;
        lines[e]  = stored_valid && discharge == '0;
      end

      // Bridges see both lines before either is pulled
      begin
        bit [MAX_CAM_ENTRIES-1:0] sensed;
        sensed = lines;
        foreach (ml_and[i]) begin
          lines[ml_and[i]]   = sensed[ml_and[i]] & sensed[ml_and[i]+1];
          lines[ml_and[i]+1] = sensed[ml_and[i]] & sensed[ml_and[i]+1];
        end
        foreach (ml_or[i]) begin
          lines[ml_or[i]]   = sensed[ml_or[i]] | sensed[ml_or[i]+1];
          lines[ml_or[i]+1] = sensed[ml_or[i]] | sensed[ml_or[i]+1];
        end
      end
      for (int e = 0; e < int'(entries); e++) lines[e] = (lines[e] | line_one[e]) & ~line_zero[e];

      // Priority encoder and multi-hit
      rsp       = '0;
      rsp.match = lines;
      count     = 0;
      for (int e = int'(entries) - 1; e >= 0; e--) begin
        if (lines[e]) begin
          rsp.addr = CAM_ADDR_W'(e);
          count++;
        end
      end
      rsp.hit   = count != 0;
      rsp.multi = count > 1;
      rsp.addr  = (rsp.addr | encoder_one) & ~encoder_zero;
      rsp.multi = (rsp.multi | multi_one) & ~multi_zero;
      return rsp;
    endfunction

    // ------------------------------------------------------------------------
    // Faults
    // ------------------------------------------------------------------------

    function void clear_faults();
      faults.delete();
      rebuild();
    endfunction

    function void add_fault(cam_fault fault);
      faults.push_back(fault);
      rebuild();
    endfunction

    // Each search-line fault names its lines in its own layout. Bridges
    // and stuck lines act on what the drivers put out, so two faults on one
    // line do not see each other.
    protected function void drive_lines(ref cam_word_t high_lines, ref cam_word_t low_lines);
      cam_word_t   driven_high;
      cam_word_t   driven_low;
      int unsigned first_bit;
      int unsigned second_bit;
      bit          first_low;
      bit          second_low;
      bit          first;
      bit          second;
      bit          value;
      driven_high = high_lines;
      driven_low  = low_lines;
      foreach (faults[i]) begin
        if (!(faults[i].kind inside {CAM_SL_SA0, CAM_SL_SA1, CAM_SL_AND, CAM_SL_OR})) continue;
        cam_line_bit(faults[i].index, width, faults[i].layout, first_bit, first_low);
        cam_line_bit(faults[i].other, width, faults[i].layout, second_bit, second_low);
        first  = first_low ? driven_low[first_bit] : driven_high[first_bit];
        second = second_low ? driven_low[second_bit] : driven_high[second_bit];
        case (faults[i].kind)
          CAM_SL_SA0: value = 1'b0;
          CAM_SL_SA1: value = 1'b1;
          CAM_SL_AND: value = first & second;
          default:    value = first | second;
        endcase
        if (first_low) low_lines[first_bit] = value;
        else high_lines[first_bit] = value;
        if (faults[i].kind inside {CAM_SL_AND, CAM_SL_OR}) begin
          if (second_low) low_lines[second_bit] = value;
          else high_lines[second_bit] = value;
        end
      end
    endfunction

    protected function void rebuild();
      cell_zero    = new[entries];
      cell_one     = new[entries];
      never_discharge  = new[entries];
      always_discharge = new[entries];
      valid_zero   = new[entries];
      valid_one    = new[entries];
      line_zero    = new[entries];
      line_one     = new[entries];
      write_first  = new[entries];
      write_second = new[entries];
      foreach (write_first[e]) begin
        cell_zero[e]    = '0;
        cell_one[e]     = '0;
        never_discharge[e]  = '0;
        always_discharge[e] = '0;
        valid_zero[e]   = 1'b0;
        valid_one[e]    = 1'b0;
        line_zero[e]    = 1'b0;
        line_one[e]     = 1'b0;
        write_first[e]  = e;
        write_second[e] = -1;
      end
      ml_and.delete();
      ml_or.delete();
      search_faulty = 1'b0;
      encoder_zero  = '0;
      encoder_one   = '0;
      multi_zero    = 1'b0;
      multi_one     = 1'b0;
      foreach (faults[i]) begin
        cam_fault f;
        f = faults[i];
        case (f.kind)
          CAM_CELL_SA0:    cell_zero[f.entry][f.index] = 1'b1;
          CAM_CELL_SA1:    cell_one[f.entry][f.index] = 1'b1;
          CAM_CMP_NEVER:   never_discharge[f.entry][f.index] = 1'b1;
          CAM_CMP_ALWAYS:  always_discharge[f.entry][f.index] = 1'b1;
          CAM_ML_SA0:      line_zero[f.entry] = 1'b1;
          CAM_ML_SA1:      line_one[f.entry] = 1'b1;
          CAM_ML_AND:      ml_and.push_back(f.entry);
          CAM_ML_OR:       ml_or.push_back(f.entry);
          CAM_VALID_SA0:   valid_zero[f.entry] = 1'b1;
          CAM_VALID_SA1:   valid_one[f.entry] = 1'b1;
          CAM_WDEC_NONE:   write_first[f.entry] = -1;
          CAM_WDEC_WRONG:  write_first[f.entry] = f.other;
          CAM_WDEC_SECOND: write_second[f.entry] = f.other;
          CAM_SL_SA0, CAM_SL_SA1, CAM_SL_AND, CAM_SL_OR: search_faulty = 1'b1;
          CAM_ENC_SA0:     encoder_zero[f.index] = 1'b1;
          CAM_ENC_SA1:     encoder_one[f.index] = 1'b1;
          CAM_MULTI_SA0:   multi_zero = 1'b1;
          CAM_MULTI_SA1:   multi_one = 1'b1;
          default: ;
        endcase
      end
    endfunction
  endclass

  // ==========================================================================
  // CAM-ML
  // ==========================================================================

  typedef struct {
    bit            search;
    int unsigned   element;
    int unsigned   op;
    int unsigned   run;
    sno_bg_e       bg;
    bit            invert;
    int unsigned   addr;
    // Write data, or the search key
    cam_word_t     word;
    bit            valid;
    sno_cam_mode_e mode;
    bit            flip;
  } cam_op_t;

  localparam int unsigned CAM_RUNS = 4;

  // Word W of a run (0101..., 1010..., zeros, ones), or its complement C
  function automatic cam_word_t cam_background(int unsigned run, int unsigned width, bit invert);
    cam_word_t word;
    word = '0;
    for (int b = 0; b < int'(width); b++) begin
      case (run)
        0:       word[b] = b % 2;
        1:       word[b] = !(b % 2);
        2:       word[b] = 1'b0;
        default: word[b] = 1'b1;
      endcase
      word[b] ^= invert;
    end
    return word;
  endfunction

  function automatic int unsigned cam_ml_cost(int unsigned entries, int unsigned width);
    return 20 * entries + 4 * width + 4;
  endfunction

  // Operations of CAM-ML in issue order. With solid_only the two alternating
  // runs are left out, which the model check uses to show what they catch.
  function automatic void cam_ml_ops(int unsigned entries, int unsigned width, ref cam_op_t ops[$],
                                     input bit solid_only = 1'b0);
    cam_op_t   op;
    int        n;
    n = int'(entries);
    ops.delete();
    for (int run = solid_only ? 2 : 0; run < int'(CAM_RUNS); run++) begin
      op.run    = run;
      op.bg     = run < 2 ? BG_INTRA : BG_SOLID;

      // M1 and M2
      for (int i = 0; i < n; i++) ops.push_back(cam_write(op, 0, 0, i, width, 1'b0, 1'b1));
      ops.push_back(cam_search(op, 1, 0, 0, width, 1'b0, CAM_ALL));

      // M3, one key bit inverted at a time
      for (int b = 0; b < int'(width); b++) begin
        op = cam_search(op, 2, 0, b, width, 1'b0, CAM_NONE);
        op.flip = 1'b1;
        op.word[b] ^= 1'b1;
        ops.push_back(op);
        op.flip = 1'b0;
      end
      if (run < 2) continue;

      // M4 up
      for (int i = 0; i < n; i++) begin
        ops.push_back(cam_write(op, 3, 0, i, width, 1'b1, 1'b1));
        ops.push_back(cam_search(op, 3, 1, i, width, 1'b1, CAM_LOW));
        if (i == n - 1) ops.push_back(cam_search(op, 3, 2, i, width, 1'b0, CAM_NONE));
        else ops.push_back(cam_search(op, 3, 2, i + 1, width, 1'b0, CAM_HIGH));
      end

      // M5 down
      for (int i = n - 1; i >= 0; i--) begin
        ops.push_back(cam_write(op, 4, 0, i, width, 1'b0, 1'b1));
        ops.push_back(cam_search(op, 4, 1, i, width, 1'b0, CAM_HIGH));
        if (i == 0) ops.push_back(cam_search(op, 4, 2, i, width, 1'b1, CAM_NONE));
        else ops.push_back(cam_search(op, 4, 2, i - 1, width, 1'b1, CAM_LOW));
      end

      // M6 up, invalidating
      for (int i = 0; i < n; i++) begin
        ops.push_back(cam_write(op, 5, 0, i, width, 1'b0, 1'b0));
        if (i == n - 1) ops.push_back(cam_search(op, 5, 1, i, width, 1'b0, CAM_NONE));
        else ops.push_back(cam_search(op, 5, 1, i + 1, width, 1'b0, CAM_HIGH));
      end
    end
  endfunction

  function automatic cam_op_t cam_write(cam_op_t base, int unsigned element, int unsigned op_index,
                                        int unsigned entry, int unsigned width, bit invert,
                                        bit valid);
    cam_op_t op;
    op         = base;
    op.search  = 1'b0;
    op.element = element;
    op.op      = op_index;
    op.addr    = entry;
    op.invert  = invert ^ (base.run == 1 || base.run == 3);
    op.word    = cam_background(base.run, width, invert);
    op.valid   = valid;
    op.mode    = CAM_ALL;
    op.flip    = 1'b0;
    return op;
  endfunction

  function automatic cam_op_t cam_search(cam_op_t base, int unsigned element, int unsigned op_index,
                                         int unsigned index, int unsigned width, bit invert,
                                         sno_cam_mode_e mode);
    cam_op_t op;
    op         = cam_write(base, element, op_index, index, width, invert, 1'b0);
    op.search  = 1'b1;
    op.mode    = mode;
    return op;
  endfunction

  // Response word as the collar returns it: match lines, lowest matching
  // entry, hit and multi-hit
  function automatic cam_word_t cam_rsp_word(sno_cam_rsp_t rsp, int unsigned entries);
    cam_word_t   word;
    int unsigned bits;
    bits = cam_addr_bits(entries);
    word = '0;
    for (int e = 0; e < int'(entries); e++) word[e] = rsp.match[e];
    for (int b = 0; b < int'(bits); b++) word[entries+b] = rsp.addr[b];
    word[entries+bits]   = rsp.hit;
    word[entries+bits+1] = rsp.multi;
    return word;
  endfunction

  function automatic cam_word_t cam_expect_word(cam_op_t op, int unsigned entries);
    return cam_word_t'(cam_expect(op.mode, ADDR_W'(op.addr), DEPTH_W'(entries)));
  endfunction

  // Record fields of a failing search: lowest and highest wrong bit and the
  // number of wrong bits of the response word
  typedef struct {
    int unsigned first_bit;
    int unsigned last_bit;
    int unsigned bit_count;
  } cam_diff_t;

  function automatic cam_diff_t cam_diff(cam_word_t diff);
    cam_diff_t result;
    result = '{default: 0};
    for (int b = int'(DATA_W) - 1; b >= 0; b--) begin
      if (!diff[b]) continue;
      if (result.bit_count == 0) result.last_bit = b;
      result.first_bit = b;
      result.bit_count++;
    end
    return result;
  endfunction

  // ==========================================================================
  // Invalidate sweep
  // ==========================================================================

  localparam int unsigned CAM_SWEEP_ELEMENT = 6;

  // Write of one entry in the sweep after an abort in run `run`: the
  // all-zero word (solid background, not inverted) with the valid bit clear
  function automatic cam_op_t cam_sweep_write(int unsigned run, int unsigned entry,
                                              int unsigned width);
    cam_op_t op;
    op.search  = 1'b0;
    op.element = CAM_SWEEP_ELEMENT;
    op.op      = 0;
    op.run     = run;
    op.bg      = BG_SOLID;
    op.invert  = 1'b0;
    op.addr    = entry;
    op.word    = cam_background(2, width, 1'b0);
    op.valid   = 1'b0;
    op.mode    = CAM_ALL;
    op.flip    = 1'b0;
    return op;
  endfunction

  // Entries 0 to n - 1 in ascending order, one write a cycle
  function automatic void cam_sweep_ops(int unsigned entries, int unsigned width, int unsigned run,
                                        ref cam_op_t ops[$]);
    ops.delete();
    for (int unsigned e = 0; e < entries; e++) ops.push_back(cam_sweep_write(run, e, width));
  endfunction

  // Cycles from the abort taken to the ABORTED RESULT
  function automatic int unsigned cam_sweep_bound(int unsigned entries);
    return entries + 8;
  endfunction

  // ==========================================================================
  // Running CAM-ML on the model
  // ==========================================================================

  typedef struct {
    cam_op_t   op;
    cam_diff_t diff;
  } cam_record_t;

  // Every failing search of one CAM-ML run, in issue order
  function automatic void cam_ml_run(cam_model cam, ref cam_record_t records[$],
                                     input bit solid_only = 1'b0);
    cam_op_t     ops[$];
    cam_word_t   diff;
    cam_record_t record;
    cam_ml_ops(cam.entries, cam.width, ops, solid_only);
    records.delete();
    foreach (ops[i]) begin
      if (!ops[i].search) begin
        cam.write(ops[i].addr, ops[i].word, ops[i].valid);
        continue;
      end
      diff = cam_rsp_word(cam.search(ops[i].word), cam.entries) ^
          cam_expect_word(ops[i], cam.entries);
      if (diff == '0) continue;
      record.op   = ops[i];
      record.diff = cam_diff(diff);
      records.push_back(record);
    end
  endfunction

  // A record names an entry through its lowest or highest wrong match line
  function automatic bit cam_names(cam_fault fault, cam_record_t record, int unsigned entries);
    return (record.diff.first_bit < entries && fault.names(record.diff.first_bit)) ||
        (record.diff.last_bit < entries && fault.names(record.diff.last_bit));
  endfunction

endpackage
