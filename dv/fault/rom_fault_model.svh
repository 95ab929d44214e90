// ============================================================================
// rom_fault_model.svh : ROM faults, read model and signature pass
// ============================================================================

typedef bit [DATA_W-1:0] word_t;
typedef bit [MISR_MAX_W-1:0] sig_t;

// ============================================================================
// MISR
// ============================================================================

// Feedback taps of the interface specification, x^M term left out
function automatic sig_t misr_poly(int unsigned m);
  sig_t poly;
  int   taps[$];
  case (m)
    32:      taps = '{22, 2, 1, 0};
    48:      taps = '{28, 3, 1, 0};
    64:      taps = '{11, 2, 1, 0};
    80:      taps = '{54, 2, 1, 0};
    96:      taps = '{19, 2, 1, 0};
    112:     taps = '{63, 2, 1, 0};
    128:     taps = '{7, 2, 1, 0};
    default: taps = '{11, 2, 1, 0};
  endcase
  poly = '0;
  foreach (taps[i]) poly[taps[i]] = 1'b1;
  return poly;
endfunction

class misr_model;
  int unsigned m;
  sig_t        poly;
  sig_t        mask;
  sig_t        state;

  function new(int unsigned m);
    this.m = m;
    poly   = misr_poly(m);
    mask   = '0;
    for (int i = 0; i < int'(m); i++) mask[i] = 1'b1;
    state = '0;
  endfunction

  function void step(word_t data);
    bit top;
    top   = state[m-1];
    state = ((state << 1) & mask) ^ (top ? poly : '0) ^ (sig_t'(data) & mask);
  endfunction
endclass

// ============================================================================
// Geometry
// ============================================================================

// Physical rows, bit lines and the scramble of one collar. The layout is a
// property of the macro, so it applies whatever the SESSION scramble bit says.
class rom_geometry;
  sno_collar_cfg_t cfg;
  int unsigned     depth;
  int unsigned     width;
  int unsigned     mux;
  int unsigned     rows;
  int unsigned     columns;
  bit              mirror;
  int unsigned     perm     [ROW_W];
  word_t           width_mask;

  function new(sno_collar_cfg_t cfg);
    this.cfg = cfg;
    depth    = int'(cfg.depth);
    width    = int'(cfg.width);
    mux      = int'(cfg.mux);
    rows     = depth / mux;
    columns  = width * mux;
    mirror   = cfg.mirror;
    for (int j = 0; j < ROW_W; j++) perm[j] = int'(cfg.row_perm[j]);
    width_mask = '0;
    for (int b = 0; b < int'(width); b++) width_mask[b] = 1'b1;
  endfunction

  function bit is_rom();
    return cfg.port_type == PORT_ROM;
  endfunction

  // Logical row bit j is physical row bit perm[j]
  function int unsigned logical_row(int unsigned row);
    int unsigned logical;
    logical = 0;
    for (int j = 0; j < ROW_W; j++) if ((row >> perm[j]) & 1) logical |= 1 << j;
    return logical;
  endfunction

  function int unsigned physical_row(int unsigned logical);
    int unsigned row;
    row = 0;
    for (int j = 0; j < ROW_W; j++) if ((logical >> j) & 1) row |= 1 << perm[j];
    return row;
  endfunction

  function int unsigned address(int unsigned row, int unsigned position);
    return logical_row(row) * mux + position;
  endfunction

  function int unsigned row_of(int unsigned addr);
    return physical_row(addr / mux);
  endfunction

  function int unsigned position_of(int unsigned addr);
    return addr % mux;
  endfunction

  function int unsigned column(int unsigned bit_index, int unsigned position);
    if (mirror && bit_index < width / 2) return bit_index * mux + (mux - 1 - position);
    return bit_index * mux + position;
  endfunction

  // IO and mux position of a bit line
  function void line_of(int unsigned line, output int unsigned bit_index,
                        output int unsigned position);
    bit_index = line / mux;
    position  = line % mux;
    if (mirror && bit_index < width / 2) position = mux - 1 - position;
  endfunction
endclass

// ============================================================================
// Fault classes
// ============================================================================

// A decoder fault sits on the word line of physical row x, or on the column
// select of mux position x, and meets line y, which differs from x in one
// address bit. Reads of two words are wired AND, or wired OR when wired_or.
//   ROM_CELL        the cell at (row, line) holds the wrong bit
//   ROM_BRIDGE_*    bit lines line and line + 1 both read the AND (OR) of
//                   their cells in the selected row
//   ROM_AF_NONE     x selects nothing and reads the floating level
//   ROM_AF_MULTI    x selects x and y, y selects y
//   ROM_AF_SHARED   x and y both select x and y
//   ROM_AF_REMAP    x selects y
//   ROM_OPEN        bit line line is open, and its IO gives the bit that its
//                   sense amplifier latched on the previous read
typedef enum {
  ROM_CELL,
  ROM_BRIDGE_AND,
  ROM_BRIDGE_OR,
  ROM_AF_NONE,
  ROM_AF_MULTI,
  ROM_AF_SHARED,
  ROM_AF_REMAP,
  ROM_OPEN
} rom_kind_e;

localparam int unsigned ROM_KINDS = 8;

function automatic string rom_kind_name(rom_kind_e kind);
  case (kind)
    ROM_CELL:       return "wrong cell";
    ROM_BRIDGE_AND: return "AND bridge";
    ROM_BRIDGE_OR:  return "OR bridge";
    ROM_AF_NONE:    return "AF no word";
    ROM_AF_MULTI:   return "AF two words";
    ROM_AF_SHARED:  return "AF shared";
    ROM_AF_REMAP:   return "AF other word";
    default:        return "open bit line";
  endcase
endfunction

class rom_fault;
  rom_kind_e   kind;
  int unsigned row;
  int unsigned line;
  int unsigned other;
  bit          column_select;
  bit          wired_or;

  function bit is_decoder();
    return kind inside {ROM_AF_NONE, ROM_AF_MULTI, ROM_AF_SHARED, ROM_AF_REMAP};
  endfunction

  function string describe();
    case (kind)
      ROM_CELL: return $sformatf("%s at row %0d bit line %0d", rom_kind_name(kind), row, line);
      ROM_BRIDGE_AND, ROM_BRIDGE_OR:
      return $sformatf("%s of bit lines %0d and %0d", rom_kind_name(kind), line, other);
      ROM_OPEN: return $sformatf("%s %0d", rom_kind_name(kind), line);
      default:
      return $sformatf("%s, %s %0d with %0d, wired %s", rom_kind_name(kind),
                       column_select ? "mux position" : "row", line, other,
                       wired_or ? "OR" : "AND");
    endcase
  endfunction

  // Drawn over the physical array of the collar
  static function rom_fault draw(rom_geometry geo, rom_kind_e kind);
    rom_fault    fault;
    int unsigned lines;
    int unsigned bits;
    fault       = new();
    fault.kind  = kind;
    fault.row   = $urandom_range(geo.rows - 1);
    fault.line  = $urandom_range(geo.columns - 1);
    fault.other = fault.line;
    fault.column_select = 1'b0;
    fault.wired_or      = $urandom_range(1);
    case (kind)
      ROM_BRIDGE_AND, ROM_BRIDGE_OR: begin
        fault.line  = $urandom_range(geo.columns - 2);
        fault.other = fault.line + 1;
      end
      ROM_AF_NONE, ROM_AF_MULTI, ROM_AF_SHARED, ROM_AF_REMAP: begin
        fault.column_select = $urandom_range(1);
        lines      = fault.column_select ? geo.mux : geo.rows;
        bits       = clog2(lines);
        fault.line = $urandom_range(lines - 1);
        do fault.other = fault.line ^ (1 << $urandom_range(bits - 1));
        while (fault.other >= lines);
      end
      default: ;
    endcase
    return fault;
  endfunction
endclass

// ============================================================================
// Memory
// ============================================================================

// One macro: its words, at most one fault, the sense latch of port a and the
// read order of the session under watch
class rom_memory;
  rom_geometry geo;
  word_t       words       [];
  rom_fault    fault;
  word_t       sense;

  bit          watch;
  int unsigned reads;
  int unsigned writes;
  int unsigned order_errors;
  longint      first_cycle;
  string       first_error;

  function new(rom_geometry geo);
    this.geo = geo;
    words    = new[geo.depth];
    foreach (words[i]) words[i] = '0;
    fault = null;
    sense = '0;
    watch = 1'b0;
  endfunction

  function void randomize_contents();
    foreach (words[i]) words[i] = random_word();
  endfunction

  function word_t random_word();
    word_t word;
    for (int i = 0; i < DATA_W; i += 32) word = {word, $urandom()};
    return word & geo.width_mask;
  endfunction

  function bit cell_bit(int unsigned row, int unsigned line);
    int unsigned bit_index;
    int unsigned position;
    geo.line_of(line, bit_index, position);
    return words[geo.address(row, position)][bit_index];
  endfunction

  function word_t wired(word_t a, word_t b);
    return fault.wired_or ? (a | b) : (a & b);
  endfunction

  // Word that the decoder gives for a row and position on decoder line x of
  // a faulty decoder
  function word_t line_word(int unsigned row, int unsigned position, int unsigned line);
    if (fault.column_select) return words[geo.address(row, line)];
    return words[geo.address(line, position)];
  endfunction

  // Read of one address through the fault, with the sense latch given
  function word_t faulty_read(int unsigned addr, ref word_t latch);
    word_t       data;
    int unsigned row;
    int unsigned position;
    int unsigned selected;
    int unsigned bit_index;
    int unsigned line_position;
    bit          level;
    if (addr >= geo.depth) return '0;
    row      = geo.row_of(addr);
    position = geo.position_of(addr);
    data     = words[addr];
    if (fault != null) begin
      selected = fault.column_select ? position : row;
      case (fault.kind)
        ROM_CELL: begin
          geo.line_of(fault.line, bit_index, line_position);
          if (row == fault.row && position == line_position) data[bit_index] = ~data[bit_index];
        end
        ROM_BRIDGE_AND, ROM_BRIDGE_OR: begin
          level = fault.kind == ROM_BRIDGE_OR ?
              (cell_bit(row, fault.line) | cell_bit(row, fault.other)) :
              (cell_bit(row, fault.line) & cell_bit(row, fault.other));
          geo.line_of(fault.line, bit_index, line_position);
          if (position == line_position) data[bit_index] = level;
          geo.line_of(fault.other, bit_index, line_position);
          if (position == line_position) data[bit_index] = level;
        end
        ROM_AF_NONE: if (selected == fault.line) data = fault.wired_or ? geo.width_mask : '0;
        ROM_AF_MULTI: begin
          if (selected == fault.line) begin
            data = wired(line_word(row, position, fault.line), line_word(row, position, fault.other));
          end
        end
        ROM_AF_SHARED: begin
          if (selected == fault.line || selected == fault.other) begin
            data = wired(line_word(row, position, fault.line), line_word(row, position, fault.other));
          end
        end
        ROM_AF_REMAP: if (selected == fault.line) data = line_word(row, position, fault.other);
        default: begin
          geo.line_of(fault.line, bit_index, line_position);
          if (position == line_position) data[bit_index] = latch[bit_index];
        end
      endcase
    end
    data  = data & geo.width_mask;
    latch = data;
    return data;
  endfunction

  // ==========================================================================
  // Macro port
  // ==========================================================================

  function word_t read(int unsigned addr);
    return faulty_read(addr, sense);
  endfunction

  function void write(int unsigned addr, word_t data, word_t enables);
    if (addr >= geo.depth) return;
    words[addr] = ((words[addr] & ~enables) | (data & enables)) & geo.width_mask;
  endfunction

  function void start_watch();
    watch        = 1'b1;
    reads        = 0;
    writes       = 0;
    order_errors = 0;
    first_cycle  = 0;
    first_error  = "";
  endfunction

  function void order_error(string message);
    if (order_errors == 0) first_error = message;
    order_errors++;
  endfunction

  // Read k of a signature pass is address k, then 2n - 1 - k, on
  // consecutive cycles
  function void note_read(int unsigned addr, longint cycle);
    int unsigned expected;
    if (!watch) return;
    if (reads == 0) first_cycle = cycle;
    if (reads >= 2 * geo.depth) begin
      order_error($sformatf("read %0d of address %0d after the 2n reads of the pass", reads, addr));
    end else begin
      expected = reads < geo.depth ? reads : 2 * geo.depth - 1 - reads;
      if (addr != expected) begin
        order_error($sformatf("read %0d is of address %0d, expected %0d", reads, addr, expected));
      end else if (cycle != first_cycle + longint'(reads)) begin
        order_error($sformatf("read %0d in cycle %0d of the pass, expected %0d", reads,
                              cycle - first_cycle, reads));
      end
    end
    reads++;
  endfunction

  function void note_write(int unsigned addr);
    if (!watch) return;
    writes++;
    order_error($sformatf("write of address %0d during the session", addr));
  endfunction

  // ==========================================================================
  // Model of the signature pass
  // ==========================================================================

  // The 2n reads of the pass from the present sense latch on, their
  // signature, and whether any read differs from the fault-free word
  function void pass_model(int unsigned m, output sig_t signature, output bit changed);
    misr_model   misr;
    word_t       latch;
    word_t       data;
    int unsigned addr;
    misr    = new(m);
    latch   = sense;
    changed = 1'b0;
    for (int unsigned k = 0; k < 2 * geo.depth; k++) begin
      addr = k < geo.depth ? k : 2 * geo.depth - 1 - k;
      data = faulty_read(addr, latch);
      if (data != (words[addr] & geo.width_mask)) changed = 1'b1;
      misr.step(data);
    end
    signature = misr.state;
  endfunction

  // Signature of the stored words alone: a[0] to a[n-1], then back down
  function sig_t content_signature(int unsigned m);
    misr_model misr;
    misr = new(m);
    for (int k = 0; k < int'(geo.depth); k++) misr.step(words[k] & geo.width_mask);
    for (int k = int'(geo.depth) - 1; k >= 0; k--) misr.step(words[k] & geo.width_mask);
    return misr.state;
  endfunction
endclass
