// ============================================================================
// tb_macro_model.svh : behavioural SRAM macro with physical faults
// ============================================================================

typedef bit [DATA_W-1:0] word_t;

typedef class macro_model;

// ============================================================================
// Geometry and scrambling
// ============================================================================

class macro_geometry;
  sno_collar_cfg_t cfg;
  sno_port_type_e  port_type;
  int unsigned     depth;
  int unsigned     width;
  int unsigned     latency;
  int unsigned     mux;
  int unsigned     mux_bits;
  int unsigned     rows;
  bit              mirror;
  int unsigned     perm        [ROW_W];
  word_t           width_mask;

  function new(sno_collar_cfg_t cfg);
    this.cfg  = cfg;
    port_type = cfg.port_type;
    depth     = int'(cfg.depth);
    width     = int'(cfg.width);
    latency   = int'(cfg.latency);
    // A CAM has MUX_NONE, one entry a row
    mux       = cfg.mux == MUX_NONE ? 1 : int'(cfg.mux);
    mux_bits  = clog2(mux);
    rows      = depth / mux;
    mirror    = cfg.mirror;
    for (int j = 0; j < ROW_W; j++) perm[j] = int'(cfg.row_perm[j]);
    width_mask = '0;
    for (int b = 0; b < width; b++) width_mask[b] = 1'b1;
  endfunction

  // Logical row bit j is physical row bit perm[j]
  function int unsigned logical_row(int unsigned row, bit scramble);
    int unsigned logical;
    if (!scramble) return row;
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

  function int unsigned physical_column(int unsigned b, int unsigned position, bit scramble);
    if (scramble && mirror && b < width / 2) return b * mux + (mux - 1 - position);
    return b * mux + position;
  endfunction

  // Word address and bit of a physical cell of the real macro
  function void cell_of(int unsigned row, int unsigned column, output int unsigned addr,
                        output int unsigned bit_index);
    int unsigned position;
    bit_index = column / mux;
    position  = column % mux;
    if (mirror && bit_index < width / 2) position = mux - 1 - position;
    addr = logical_row(row, 1'b1) * mux + position;
  endfunction

  // Physical row and column of a word bit in the real macro
  function void locate(int unsigned addr, int unsigned bit_index, output int unsigned row,
                       output int unsigned column);
    int unsigned position;
    position = addr % mux;
    row      = physical_row(addr / mux);
    column   = physical_column(bit_index, position, 1'b1);
  endfunction

  function word_t background(sno_bg_e bg, int unsigned intra_k, int unsigned row,
                             int unsigned position, bit scramble, bit invert);
    word_t word;
    bit    p;
    bit    q;
    word = '0;
    q    = row[0];
    for (int b = 0; b < width; b++) begin
      p = physical_column(b, position, scramble) & 1;
      case (bg)
        BG_SOLID:       word[b] = 1'b0;
        BG_CHECKER:     word[b] = q ^ p;
        BG_INV_CHECKER: word[b] = ~(q ^ p);
        BG_ROW_STRIPE:  word[b] = q;
        BG_COL_STRIPE:  word[b] = p;
        default:        word[b] = (intra_k == 0) ? 1'b0 : ((b >> (intra_k - 1)) & 1);
      endcase
    end
    if (invert) word = ~word & width_mask;
    return word;
  endfunction

  // Bits a test write enables, below the width
  function word_t wmask_bits(sno_wmask_e wmask);
    word_t bits;
    bits = '0;
    for (int b = 0; b < width; b++) begin
      case (wmask)
        WMASK_EVEN: bits[b] = (b % 2) == 0;
        WMASK_ODD:  bits[b] = (b % 2) == 1;
        default:    bits[b] = 1'b1;
      endcase
    end
    return bits;
  endfunction
endclass

// ============================================================================
// Fault classes
// ============================================================================

typedef enum {
  FAULT_SA0,
  FAULT_SA1,
  FAULT_TF_UP,
  FAULT_TF_DOWN,
  FAULT_CFID,
  FAULT_RDF,
  FAULT_SOF,
  FAULT_CFIN,
  FAULT_CFST,
  FAULT_BRIDGE_AND,
  FAULT_BRIDGE_OR,
  FAULT_AF_NONE,
  FAULT_AF_MULTI,
  FAULT_AF_SHARED,
  FAULT_AF_REMAP,
  FAULT_DRDF,
  FAULT_WDF,
  FAULT_INTERMITTENT,
  FAULT_BITLINE_AND,
  FAULT_BITLINE_OR,
  FAULT_BITLINE_OPEN
} fault_kind_e;

// A fault sits on a physical victim cell. Coupling faults, bridges and
// decoder faults also name a physical aggressor cell. rising and value are
// the aggressor transition or state and the forced or sensitive value.
typedef struct {
  fault_kind_e kind;
  int unsigned row;
  int unsigned column;
  int unsigned aggressor_row;
  int unsigned aggressor_column;
  bit          rising;
  bit          value;
} fault_desc_t;

// Where the victim cell is. In a spare row the victim is column of that
// row. In a spare column the victim is row at mux position column.
typedef enum {
  SITE_MAIN,
  SITE_SPARE_ROW,
  SITE_SPARE_COL
} fault_site_e;

typedef struct {
  fault_site_e site;
  int unsigned spare;
} fault_place_t;

virtual class mem_fault;
  fault_desc_t  desc;
  fault_place_t where;
  int unsigned  addr;
  int unsigned  bit_index;
  int unsigned  position;
  int unsigned  key;

  function new(fault_desc_t desc);
    this.desc  = desc;
    where.site = SITE_MAIN;
    where.spare = 0;
  endfunction

  virtual function void place(macro_model mem);
    int unsigned logical;
    case (where.site)
      SITE_SPARE_ROW: begin
        mem.geo.cell_of(0, desc.column, addr, bit_index);
        position = addr % mem.geo.mux;
      end
      SITE_SPARE_COL: begin
        position  = desc.column % mem.geo.mux;
        logical   = mem.geo.logical_row(desc.row, 1'b1);
        key       = logical * mem.geo.mux + position;
        addr      = key;
        bit_index = 0;
      end
      default: mem.geo.cell_of(desc.row, desc.column, addr, bit_index);
    endcase
  endfunction

  // Bit of the word at waddr that the victim cell drives, or -1
  function int site_bit(macro_model mem, int unsigned waddr);
    int spare;
    case (where.site)
      SITE_SPARE_ROW: begin
        spare = mem.spare_row_of(waddr);
        if (spare != int'(where.spare) || waddr % mem.geo.mux != position) return -1;
        if (mem.column_spare_of(bit_index) >= 0) return -1;
        return int'(bit_index);
      end
      SITE_SPARE_COL: begin
        if (!mem.red.col_en[where.spare] || mem.red.col_io[where.spare] >= mem.geo.width) return -1;
        if (mem.spare_key(waddr) != key) return -1;
        return int'(mem.red.col_io[where.spare]);
      end
      default: begin
        if (waddr != addr || !mem.in_main(addr, bit_index)) return -1;
        return int'(bit_index);
      end
    endcase
  endfunction

  function bit stored(macro_model mem);
    case (where.site)
      SITE_SPARE_ROW: return mem.spare_words[where.spare][position][bit_index];
      SITE_SPARE_COL: return mem.spare_bits[where.spare][key];
      default:        return mem.words[addr][bit_index];
    endcase
  endfunction

  function void store(macro_model mem, bit value);
    case (where.site)
      SITE_SPARE_ROW: mem.spare_words[where.spare][position][bit_index] = value;
      SITE_SPARE_COL: mem.spare_bits[where.spare][key] = value;
      default:        mem.words[addr][bit_index] = value;
    endcase
  endfunction

  // Word at waddr about to be stored
  virtual function void on_write(macro_model mem, int unsigned waddr, word_t old_word,
                                 ref word_t new_word);
  endfunction

  // Word at raddr read, before the sense amplifier latches it
  virtual function void on_read(macro_model mem, int unsigned raddr, bit port_b, ref word_t data);
  endfunction

  // Any word written, for coupling faults
  virtual function void after_write(macro_model mem, int unsigned waddr, word_t old_word,
                                    word_t new_word);
  endfunction

  // Words that address raddr selects. Returns 0 when the decoder is fault-free there.
  virtual function bit decode(macro_model mem, int unsigned raddr, ref int unsigned targets[$],
                              ref bit wired_or);
    return 1'b0;
  endfunction

  virtual function void copy_state(mem_fault other);
  endfunction
endclass

// ============================================================================
// Single-cell faults
// ============================================================================

class stuck_at_fault extends mem_fault;
  function new(fault_desc_t desc);
    super.new(desc);
  endfunction

  virtual function void place(macro_model mem);
    super.place(mem);
    store(mem, desc.value);
  endfunction

  virtual function void on_write(macro_model mem, int unsigned waddr, word_t old_word,
                                 ref word_t new_word);
    int b;
    b = site_bit(mem, waddr);
    if (b >= 0) new_word[b] = desc.value;
  endfunction

  virtual function void on_read(macro_model mem, int unsigned raddr, bit port_b, ref word_t data);
    int b;
    b = site_bit(mem, raddr);
    if (b >= 0) data[b] = desc.value;
  endfunction
endclass

// rising set: the cell cannot make the 0 to 1 transition
class transition_fault extends mem_fault;
  function new(fault_desc_t desc);
    super.new(desc);
  endfunction

  virtual function void on_write(macro_model mem, int unsigned waddr, word_t old_word,
                                 ref word_t new_word);
    int b;
    b = site_bit(mem, waddr);
    if (b < 0) return;
    if (desc.rising && !old_word[b] && new_word[b]) new_word[b] = 1'b0;
    if (!desc.rising && old_word[b] && !new_word[b]) new_word[b] = 1'b1;
  endfunction
endclass

// The open cell leaves the bit line floating, so the read gives what the
// sense amplifier of its IO latched on the previous read of that port
class stuck_open_fault extends mem_fault;
  function new(fault_desc_t desc);
    super.new(desc);
  endfunction

  virtual function void on_read(macro_model mem, int unsigned raddr, bit port_b, ref word_t data);
    int b;
    b = site_bit(mem, raddr);
    if (b >= 0) data[b] = mem.sense[port_b][b];
  endfunction
endclass

// Read-destructive: a read flips the cell and returns the flipped value
class read_destructive_fault extends mem_fault;
  function new(fault_desc_t desc);
    super.new(desc);
  endfunction

  virtual function void on_read(macro_model mem, int unsigned raddr, bit port_b, ref word_t data);
    int b;
    b = site_bit(mem, raddr);
    if (b < 0) return;
    data[b] = ~data[b];
    store(mem, data[b]);
  endfunction
endclass

// Deceptive read-destructive: the read returns the right value but leaves
// the cell flipped
class deceptive_read_fault extends mem_fault;
  function new(fault_desc_t desc);
    super.new(desc);
  endfunction

  virtual function void on_read(macro_model mem, int unsigned raddr, bit port_b, ref word_t data);
    int b;
    b = site_bit(mem, raddr);
    if (b >= 0) store(mem, ~data[b]);
  endfunction
endclass

// Write-destructive: a non-transition write of value flips the cell
class write_destructive_fault extends mem_fault;
  function new(fault_desc_t desc);
    super.new(desc);
  endfunction

  virtual function void on_write(macro_model mem, int unsigned waddr, word_t old_word,
                                 ref word_t new_word);
    int b;
    b = site_bit(mem, waddr);
    if (b < 0) return;
    if (old_word[b] == desc.value && new_word[b] == desc.value) new_word[b] = ~desc.value;
  endfunction
endclass

// Every third read of the cell returns the inverse of what it holds
class intermittent_fault extends mem_fault;
  int unsigned reads;

  function new(fault_desc_t desc);
    super.new(desc);
    reads = 0;
  endfunction

  virtual function void on_read(macro_model mem, int unsigned raddr, bit port_b, ref word_t data);
    int b;
    b = site_bit(mem, raddr);
    if (b < 0) return;
    reads++;
    if (reads % 3 == 0) data[b] = ~data[b];
  endfunction

  virtual function void copy_state(mem_fault other);
    intermittent_fault source;
    if ($cast(source, other)) reads = source.reads;
  endfunction
endclass

// ============================================================================
// Two-cell faults
// ============================================================================

// The aggressor is always a main-array cell
virtual class pair_fault extends mem_fault;
  int unsigned aggressor_addr;
  int unsigned aggressor_bit;

  function new(fault_desc_t desc);
    super.new(desc);
  endfunction

  virtual function void place(macro_model mem);
    super.place(mem);
    mem.geo.cell_of(desc.aggressor_row, desc.aggressor_column, aggressor_addr, aggressor_bit);
  endfunction

  function bit aggressor_live(macro_model mem);
    return mem.in_main(aggressor_addr, aggressor_bit);
  endfunction

  function bit aggressor_transition(macro_model mem, int unsigned waddr, word_t old_word,
                                    word_t new_word);
    if (waddr != aggressor_addr || !aggressor_live(mem)) return 1'b0;
    if (old_word[aggressor_bit] == new_word[aggressor_bit]) return 1'b0;
    return new_word[aggressor_bit] == desc.rising;
  endfunction
endclass

// Idempotent coupling: an aggressor transition in the rising or falling
// direction forces the victim to value
class coupling_idempotent_fault extends pair_fault;
  function new(fault_desc_t desc);
    super.new(desc);
  endfunction

  virtual function void after_write(macro_model mem, int unsigned waddr, word_t old_word,
                                    word_t new_word);
    if (aggressor_transition(mem, waddr, old_word, new_word)) store(mem, desc.value);
  endfunction
endclass

// Inversion coupling: an aggressor transition in the rising or falling
// direction inverts the victim
class coupling_inversion_fault extends pair_fault;
  function new(fault_desc_t desc);
    super.new(desc);
  endfunction

  virtual function void after_write(macro_model mem, int unsigned waddr, word_t old_word,
                                    word_t new_word);
    if (aggressor_transition(mem, waddr, old_word, new_word)) store(mem, ~stored(mem));
  endfunction
endclass

// State coupling: while the aggressor holds rising, the victim holds value
class coupling_state_fault extends pair_fault;
  function new(fault_desc_t desc);
    super.new(desc);
  endfunction

  virtual function void after_write(macro_model mem, int unsigned waddr, word_t old_word,
                                    word_t new_word);
    if (waddr != aggressor_addr && site_bit(mem, waddr) < 0) return;
    if (aggressor_live(mem) && mem.words[aggressor_addr][aggressor_bit] == desc.rising) begin
      store(mem, desc.value);
    end
  endfunction
endclass

// Bridge: a read of either cell gives the AND (value 0) or OR (value 1) of
// the two stored values
class bridge_fault extends pair_fault;
  function new(fault_desc_t desc);
    super.new(desc);
  endfunction

  function bit level(macro_model mem);
    bit victim;
    bit aggressor;
    victim    = stored(mem);
    aggressor = mem.words[aggressor_addr][aggressor_bit];
    return desc.value ? (victim | aggressor) : (victim & aggressor);
  endfunction

  virtual function void on_read(macro_model mem, int unsigned raddr, bit port_b, ref word_t data);
    int b;
    if (!aggressor_live(mem)) return;
    b = site_bit(mem, raddr);
    if (b >= 0) data[b] = level(mem);
    if (raddr == aggressor_addr) data[aggressor_bit] = level(mem);
  endfunction
endclass

// ============================================================================
// Bit line faults
// ============================================================================

// A bit line fault acts on every row of its physical column. A read senses
// one column per IO, so only the reads whose mux position puts that IO's
// bit on the faulty column see it.
virtual class bitline_fault extends mem_fault;
  function new(fault_desc_t desc);
    super.new(desc);
  endfunction

  virtual function void place(macro_model mem);
  endfunction

  // Bit of the word at raddr sensed on the column, or -1
  function int bit_on(macro_model mem, int unsigned raddr, int unsigned column);
    int unsigned position;
    int unsigned bit_index;
    position  = raddr % mem.geo.mux;
    bit_index = column / mem.geo.mux;
    if (bit_index >= mem.geo.width) return -1;
    if (mem.geo.physical_column(bit_index, position, 1'b1) != column) return -1;
    return int'(bit_index);
  endfunction

  // Stored bit of the physical cell in the row of raddr on a column
  function bit cell_bit(macro_model mem, int unsigned raddr, int unsigned column);
    int unsigned addr;
    int unsigned bit_index;
    mem.geo.cell_of(mem.geo.physical_row(raddr / mem.geo.mux), column, addr, bit_index);
    return mem.words[addr][bit_index];
  endfunction
endclass

// Two neighbor bit lines shorted: a read of a cell on either line gives the
// AND (value 0) or OR (value 1) of the two cells of its row
class bitline_bridge_fault extends bitline_fault;
  function new(fault_desc_t desc);
    super.new(desc);
  endfunction

  virtual function void on_read(macro_model mem, int unsigned raddr, bit port_b, ref word_t data);
    int b;
    bit level;
    level = desc.value ? (cell_bit(mem, raddr, desc.column) | cell_bit(mem, raddr, desc.aggressor_column))
                       : (cell_bit(mem, raddr, desc.column) & cell_bit(mem, raddr, desc.aggressor_column));
    b = bit_on(mem, raddr, desc.column);
    if (b >= 0) data[b] = level;
    b = bit_on(mem, raddr, desc.aggressor_column);
    if (b >= 0) data[b] = level;
  endfunction
endclass

// Open bit line: the sense amplifier of its IO keeps the previous read's bit
class bitline_open_fault extends bitline_fault;
  function new(fault_desc_t desc);
    super.new(desc);
  endfunction

  virtual function void on_read(macro_model mem, int unsigned raddr, bit port_b, ref word_t data);
    int b;
    b = bit_on(mem, raddr, desc.column);
    if (b >= 0) data[b] = mem.sense[port_b][b];
  endfunction
endclass

// ============================================================================
// Address decoder faults
// ============================================================================

// x is the word of the victim cell and y the word of the aggressor cell.
//   AF_NONE    x selects no word and reads the floating level value
//   AF_MULTI   x selects x and y, y selects y
//   AF_SHARED  x and y both select x and y
//   AF_REMAP   x selects y, so cell x is never reached
// A read of two words is wired AND (value 0) or wired OR (value 1). A word
// replaced by a spare row is decoded by the spare and escapes the fault.
class decoder_fault extends pair_fault;
  function new(fault_desc_t desc);
    super.new(desc);
  endfunction

  virtual function bit decode(macro_model mem, int unsigned raddr, ref int unsigned targets[$],
                              ref bit wired_or);
    if (raddr != addr && raddr != aggressor_addr) return 1'b0;
    if (mem.spare_row_of(raddr) >= 0) return 1'b0;
    wired_or = desc.value;
    targets.delete();
    case (desc.kind)
      FAULT_AF_NONE: begin
        if (raddr != addr) return 1'b0;
      end
      FAULT_AF_MULTI: begin
        if (raddr != addr) return 1'b0;
        targets.push_back(addr);
        targets.push_back(aggressor_addr);
      end
      FAULT_AF_SHARED: begin
        targets.push_back(addr);
        targets.push_back(aggressor_addr);
      end
      default: begin
        if (raddr != addr) return 1'b0;
        targets.push_back(aggressor_addr);
      end
    endcase
    return 1'b1;
  endfunction
endclass

function automatic mem_fault make_fault(fault_desc_t desc);
  stuck_at_fault            stuck;
  transition_fault          transition;
  stuck_open_fault          stuck_open;
  read_destructive_fault    destructive;
  deceptive_read_fault      deceptive;
  write_destructive_fault   write_destructive;
  intermittent_fault        intermittent;
  coupling_idempotent_fault idempotent;
  coupling_inversion_fault  inversion;
  coupling_state_fault      state;
  bridge_fault              bridge;
  decoder_fault             decoder;
  bitline_bridge_fault      bitline_bridge;
  bitline_open_fault        bitline_open;
  case (desc.kind)
    FAULT_SA0, FAULT_SA1: begin
      desc.value = (desc.kind == FAULT_SA1);
      stuck      = new(desc);
      return stuck;
    end
    FAULT_TF_UP, FAULT_TF_DOWN: begin
      desc.rising = (desc.kind == FAULT_TF_UP);
      transition  = new(desc);
      return transition;
    end
    FAULT_SOF: begin
      stuck_open = new(desc);
      return stuck_open;
    end
    FAULT_CFID: begin
      idempotent = new(desc);
      return idempotent;
    end
    FAULT_CFIN: begin
      inversion = new(desc);
      return inversion;
    end
    FAULT_CFST: begin
      state = new(desc);
      return state;
    end
    FAULT_BRIDGE_AND, FAULT_BRIDGE_OR: begin
      desc.value = (desc.kind == FAULT_BRIDGE_OR);
      bridge     = new(desc);
      return bridge;
    end
    FAULT_AF_NONE, FAULT_AF_MULTI, FAULT_AF_SHARED, FAULT_AF_REMAP: begin
      decoder = new(desc);
      return decoder;
    end
    FAULT_BITLINE_AND, FAULT_BITLINE_OR: begin
      desc.value     = (desc.kind == FAULT_BITLINE_OR);
      bitline_bridge = new(desc);
      return bitline_bridge;
    end
    FAULT_BITLINE_OPEN: begin
      bitline_open = new(desc);
      return bitline_open;
    end
    FAULT_DRDF: begin
      deceptive = new(desc);
      return deceptive;
    end
    FAULT_WDF: begin
      write_destructive = new(desc);
      return write_destructive;
    end
    FAULT_INTERMITTENT: begin
      intermittent = new(desc);
      return intermittent;
    end
    default: begin
      destructive = new(desc);
      return destructive;
    end
  endcase
endfunction

// ============================================================================
// ROM images
// ============================================================================

function automatic string rom_image_path(int unsigned depth, int unsigned width);
  return $sformatf("dv/tests/cases/rom_d%0d_w%0d.hex", depth, width);
endfunction

function automatic bit hex_digit(byte c);
  return (c >= "0" && c <= "9") || (c >= "a" && c <= "f") || (c >= "A" && c <= "F");
endfunction

// Reads an image as $readmemh would: one hexadecimal word a line, blank
// lines and // comments ignored. Returns 0 with the reason in error when the
// file is missing, a line does not parse, a word is wider than the collar
// or the word count is not depth.
function automatic bit rom_image_read(string path, int unsigned depth, int unsigned width,
                                      ref word_t image[], output string error);
  int          fd;
  int          line_no;
  int          cut;
  string       line;
  string       text;
  word_t       word;
  word_t       upper;
  int unsigned count;
  error = "";
  image = new[depth];
  upper = {DATA_W{1'b1}} << width;
  fd    = $fopen(path, "r");
  if (fd == 0) begin
    error = $sformatf("%s: cannot open", path);
    return 1'b0;
  end
  count   = 0;
  line_no = 0;
  while ($fgets(line, fd) != 0) begin
    line_no++;
    cut = -1;
    for (int i = 0; i + 1 < line.len(); i++) begin
      if (line[i] == "/" && line[i+1] == "/") begin
        cut = i;
        break;
      end
    end
    if (cut >= 0) line = line.substr(0, cut - 1);
    text = "";
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] inside {" ", "\t", "\n", "\r"}) continue;
      if (!hex_digit(line[i])) begin
        error = $sformatf("%s line %0d: not a hexadecimal word", path, line_no);
        $fclose(fd);
        return 1'b0;
      end
      text = {text, line.substr(i, i)};
    end
    if (text.len() == 0) continue;
    if (text.len() > (DATA_W + 3) / 4 || $sscanf(text, "%h", word) != 1) begin
      error = $sformatf("%s line %0d: word %s does not parse", path, line_no, text);
      $fclose(fd);
      return 1'b0;
    end
    if ((word & upper) != '0) begin
      error = $sformatf("%s line %0d: word %s is wider than %0d bits", path, line_no, text, width);
      $fclose(fd);
      return 1'b0;
    end
    if (count >= depth) begin
      error = $sformatf("%s: more than %0d words", path, depth);
      $fclose(fd);
      return 1'b0;
    end
    image[count] = word;
    count++;
  end
  $fclose(fd);
  if (count != depth) begin
    error = $sformatf("%s: %0d words, the collar has %0d", path, count, depth);
    return 1'b0;
  end
  return 1'b1;
endfunction

// ============================================================================
// Macro
// ============================================================================

class macro_model;
  macro_geometry geo;
  word_t         words        [];
  word_t         spare_words  [MAX_SPARE_ROWS][];
  bit            spare_bits   [MAX_SPARE_COLS][];
  sno_red_t      red;
  word_t         sense        [2];
  mem_fault      faults       [$];
  fault_desc_t   fault_list   [$];
  fault_place_t  place_list   [$];
  word_t         enable_low   [2];
  word_t         enable_high  [2];

  function new(macro_geometry geo);
    this.geo = geo;
    words    = new[geo.depth];
    foreach (spare_words[s]) spare_words[s] = new[geo.mux];
    foreach (spare_bits[s]) spare_bits[s] = new[geo.depth + MAX_SPARE_ROWS * geo.mux];
    red      = '0;
    sense[0] = '0;
    sense[1] = '0;
    clear_faults();
  endfunction

  // A ROM holds its image from time zero and is never written
  function bit read_only();
    return geo.port_type == PORT_ROM;
  endfunction

  function void load_words(word_t image[]);
    foreach (words[i]) words[i] = (i < image.size()) ? (image[i] & geo.width_mask) : '0;
  endfunction

  // Loads the image at path, by default the one of the collar's geometry
  function bit load_image(output string error, input string path = "");
    word_t image[];
    if (path == "") path = rom_image_path(geo.depth, geo.width);
    if (!rom_image_read(path, geo.depth, geo.width, image, error)) return 1'b0;
    load_words(image);
    return 1'b1;
  endfunction

  // Wrong content of one physical cell
  function void flip_cell(int unsigned row, int unsigned column);
    int unsigned addr;
    int unsigned bit_index;
    geo.cell_of(row, column, addr, bit_index);
    words[addr][bit_index] = ~words[addr][bit_index];
  endfunction

  // Contents are random before the first write
  function void randomize_contents();
    foreach (words[i]) words[i] = random_word();
    foreach (spare_words[s, i]) spare_words[s][i] = random_word();
    foreach (spare_bits[s, i]) spare_bits[s][i] = $urandom_range(1);
  endfunction

  function word_t random_word();
    word_t word;
    for (int i = 0; i < DATA_W; i += 32) word = {word, $urandom()};
    return word & geo.width_mask;
  endfunction

  // Fault state such as the intermittent read count is copied too
  function void copy_from(macro_model other);
    words       = other.words;
    spare_words = other.spare_words;
    spare_bits  = other.spare_bits;
    red         = other.red;
    sense       = other.sense;
    clear_faults();
    enable_low  = other.enable_low;
    enable_high = other.enable_high;
    foreach (other.fault_list[i]) begin
      add_fault_at(other.fault_list[i], other.place_list[i]);
      faults[i].copy_state(other.faults[i]);
    end
  endfunction

  // Stored cells and pins only, for a snapshot of the content
  function void copy_contents(macro_model other);
    words       = other.words;
    spare_words = other.spare_words;
    spare_bits  = other.spare_bits;
    red         = other.red;
  endfunction

  function bit faulty();
    return faults.size() != 0 || has_mask_fault();
  endfunction

  // Words that differ from another model as the ports see them, then spare
  // row words and spare column cells counted once per cell. A main or spare
  // row cell behind an enabled spare column is left out, because writes
  // still reach it and no read returns it.
  function int unsigned content_diffs(macro_model other, output string first);
    int unsigned total;
    word_t       hidden;
    total  = 0;
    first  = "";
    hidden = '0;
    for (int s = 0; s < MAX_SPARE_COLS; s++) begin
      if (red.col_en[s] && red.col_io[s] < geo.width) hidden[red.col_io[s]] = 1'b1;
    end
    foreach (words[i]) begin
      if (peek(i) != other.peek(i)) begin
        if (total == 0) first = $sformatf("word %0d is %h, was %h", i, peek(i), other.peek(i));
        total++;
      end
    end
    foreach (spare_words[s, i]) begin
      if ((spare_words[s][i] & ~hidden) != (other.spare_words[s][i] & ~hidden)) begin
        if (total == 0) begin
          first = $sformatf("spare row %0d position %0d is %h, was %h", s, i, spare_words[s][i],
                            other.spare_words[s][i]);
        end
        total++;
      end
    end
    foreach (spare_bits[s, i]) begin
      if (spare_bits[s][i] != other.spare_bits[s][i]) begin
        if (total == 0) begin
          first = $sformatf("spare column %0d cell %0d is %b, was %b", s, i, spare_bits[s][i],
                            other.spare_bits[s][i]);
        end
        total++;
      end
    end
    return total;
  endfunction

  function void add_fault(fault_desc_t desc);
    fault_place_t where;
    where.site  = SITE_MAIN;
    where.spare = 0;
    add_fault_at(desc, where);
  endfunction

  function void add_fault_at(fault_desc_t desc, fault_place_t where);
    mem_fault fault;
    fault       = make_fault(desc);
    fault.where = where;
    fault.place(this);
    faults.push_back(fault);
    fault_list.push_back(desc);
    place_list.push_back(where);
  endfunction

  function void clear_faults();
    faults.delete();
    fault_list.delete();
    place_list.delete();
    enable_low  = '{default: '0};
    enable_high = '{default: '0};
  endfunction

  // Write-mask fault on bit_index of one port. Stuck at 0, the bit is never
  // written through that port. Stuck at 1, it is written whatever its enable.
  function void add_mask_fault(bit port_b, int unsigned bit_index, bit value);
    if (value) enable_high[port_b][bit_index] = 1'b1;
    else enable_low[port_b][bit_index] = 1'b1;
  endfunction

  function bit has_mask_fault();
    return (enable_low[0] | enable_low[1] | enable_high[0] | enable_high[1]) != '0;
  endfunction

  // Spare row that replaces the word, or -1
  function int spare_row_of(int unsigned addr);
    int unsigned logical;
    logical = addr >> geo.mux_bits;
    for (int s = 0; s < MAX_SPARE_ROWS; s++) begin
      if (red.row_en[s] && int'(red.row_addr[s]) == int'(logical)) return s;
    end
    return -1;
  endfunction

  // Spare column that replaces the IO, or -1
  function int column_spare_of(int unsigned bit_index);
    for (int s = 0; s < MAX_SPARE_COLS; s++) begin
      if (red.col_en[s] && int'(red.col_io[s]) == int'(bit_index)) return s;
    end
    return -1;
  endfunction

  // Cell of a spare column that serves the word
  function int unsigned spare_key(int unsigned addr);
    int spare;
    spare = spare_row_of(addr);
    if (spare >= 0) return geo.depth + spare * geo.mux + addr % geo.mux;
    return addr;
  endfunction

  function bit in_main(int unsigned addr, int unsigned bit_index);
    return spare_row_of(addr) < 0 && column_spare_of(bit_index) < 0;
  endfunction

  function void set_main_bit(int unsigned addr, int unsigned bit_index, bit value);
    words[addr][bit_index] = value;
  endfunction

  // Stored word as the ports see it, through the redundancy
  function word_t peek(int unsigned addr);
    word_t       word;
    int          spare;
    int unsigned key;
    spare = spare_row_of(addr);
    key   = spare_key(addr);
    word  = (spare >= 0) ? spare_words[spare][addr % geo.mux] : words[addr];
    for (int s = 0; s < MAX_SPARE_COLS; s++) begin
      if (red.col_en[s] && red.col_io[s] < geo.width) word[red.col_io[s]] = spare_bits[s][key];
    end
    return word;
  endfunction

  function void poke(int unsigned addr, word_t word);
    int          spare;
    int unsigned key;
    spare = spare_row_of(addr);
    key   = spare_key(addr);
    for (int s = 0; s < MAX_SPARE_COLS; s++) begin
      if (red.col_en[s] && red.col_io[s] < geo.width) spare_bits[s][key] = word[red.col_io[s]];
    end
    if (spare >= 0) spare_words[spare][addr % geo.mux] = word;
    else words[addr] = word;
  endfunction

  // Words that the decoder selects for an address
  function void decode(int unsigned addr, ref int unsigned targets[$], ref bit wired_or);
    wired_or = 1'b0;
    targets.delete();
    foreach (faults[i]) if (faults[i].decode(this, addr, targets, wired_or)) return;
    targets.push_back(addr);
  endfunction

  function word_t read_word(int unsigned addr, bit port_b);
    word_t data;
    data = peek(addr);
    foreach (faults[i]) faults[i].on_read(this, addr, port_b, data);
    return data;
  endfunction

  function word_t read(int unsigned addr, bit port_b = 1'b0);
    word_t       data;
    word_t       word;
    int unsigned targets [$];
    bit          wired_or;
    if (addr >= geo.depth) return '0;
    decode(addr, targets, wired_or);
    if (targets.size() == 0) data = wired_or ? geo.width_mask : '0;
    foreach (targets[i]) begin
      word = read_word(targets[i], port_b);
      if (i == 0) data = word;
      else data = wired_or ? (data | word) : (data & word);
    end
    data          = data & geo.width_mask;
    sense[port_b] = data;
    return data;
  endfunction

  function void write_word(int unsigned addr, word_t data, word_t enables);
    word_t old_word;
    word_t new_word;
    old_word = peek(addr);
    new_word = ((old_word & ~enables) | (data & enables)) & geo.width_mask;
    foreach (faults[i]) faults[i].on_write(this, addr, old_word, new_word);
    poke(addr, new_word);
    foreach (faults[i]) faults[i].after_write(this, addr, old_word, new_word);
  endfunction

  function void write(int unsigned addr, word_t data, word_t enables, bit port_b = 1'b0);
    int unsigned targets [$];
    bit          wired_or;
    if (addr >= geo.depth || read_only()) return;
    enables = (enables & ~enable_low[port_b]) | enable_high[port_b];
    decode(addr, targets, wired_or);
    foreach (targets[i]) write_word(targets[i], data, enables);
  endfunction
endclass
