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
    mux       = int'(cfg.mux);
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
  FAULT_RDF
} fault_kind_e;

// A fault sits on a physical victim cell. Coupling faults also name a
// physical aggressor cell. value is the forced or coupled value.
typedef struct {
  fault_kind_e kind;
  int unsigned row;
  int unsigned column;
  int unsigned aggressor_row;
  int unsigned aggressor_column;
  bit          rising;
  bit          value;
} fault_desc_t;

virtual class mem_fault;
  fault_desc_t desc;
  int unsigned addr;
  int unsigned bit_index;

  function new(fault_desc_t desc);
    this.desc = desc;
  endfunction

  virtual function void place(macro_model mem);
    mem.geo.cell_of(desc.row, desc.column, addr, bit_index);
  endfunction

  // Own word written: may change what is stored
  virtual function void on_write(macro_model mem, word_t old_word, ref word_t new_word);
  endfunction

  // Own word read: may change the data and the cell
  virtual function void on_read(macro_model mem, ref word_t data);
  endfunction

  // Any word written, for coupling faults
  virtual function void after_write(macro_model mem, int unsigned waddr, word_t old_word,
                                    word_t new_word);
  endfunction
endclass

class stuck_at_fault extends mem_fault;
  function new(fault_desc_t desc);
    super.new(desc);
  endfunction

  virtual function void place(macro_model mem);
    super.place(mem);
    mem.set_main_bit(addr, bit_index, desc.value);
  endfunction

  virtual function void on_write(macro_model mem, word_t old_word, ref word_t new_word);
    new_word[bit_index] = desc.value;
  endfunction

  virtual function void on_read(macro_model mem, ref word_t data);
    data[bit_index] = desc.value;
  endfunction
endclass

// rising set: the cell cannot make the 0 to 1 transition
class transition_fault extends mem_fault;
  function new(fault_desc_t desc);
    super.new(desc);
  endfunction

  virtual function void on_write(macro_model mem, word_t old_word, ref word_t new_word);
    if (desc.rising && !old_word[bit_index] && new_word[bit_index]) new_word[bit_index] = 1'b0;
    if (!desc.rising && old_word[bit_index] && !new_word[bit_index]) new_word[bit_index] = 1'b1;
  endfunction
endclass

// Idempotent coupling: an aggressor transition in the rising or falling
// direction forces the victim to value
class coupling_idempotent_fault extends mem_fault;
  int unsigned aggressor_addr;
  int unsigned aggressor_bit;

  function new(fault_desc_t desc);
    super.new(desc);
  endfunction

  virtual function void place(macro_model mem);
    super.place(mem);
    mem.geo.cell_of(desc.aggressor_row, desc.aggressor_column, aggressor_addr, aggressor_bit);
  endfunction

  virtual function void after_write(macro_model mem, int unsigned waddr, word_t old_word,
                                    word_t new_word);
    if (waddr != aggressor_addr || !mem.in_main(aggressor_addr, aggressor_bit)) return;
    if (old_word[aggressor_bit] == new_word[aggressor_bit]) return;
    if (new_word[aggressor_bit] != desc.rising) return;
    mem.set_main_bit(addr, bit_index, desc.value);
  endfunction
endclass

// Read-destructive: a read flips the cell and returns the flipped value
class read_destructive_fault extends mem_fault;
  function new(fault_desc_t desc);
    super.new(desc);
  endfunction

  virtual function void on_read(macro_model mem, ref word_t data);
    data[bit_index] = ~data[bit_index];
    mem.set_main_bit(addr, bit_index, data[bit_index]);
  endfunction
endclass

function automatic mem_fault make_fault(fault_desc_t desc);
  stuck_at_fault            stuck;
  transition_fault          transition;
  coupling_idempotent_fault coupling;
  read_destructive_fault    destructive;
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
    FAULT_CFID: begin
      coupling = new(desc);
      return coupling;
    end
    default: begin
      destructive = new(desc);
      return destructive;
    end
  endcase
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
  mem_fault      faults       [$];
  fault_desc_t   fault_list   [$];

  function new(macro_geometry geo);
    this.geo = geo;
    words    = new[geo.depth];
    foreach (spare_words[s]) spare_words[s] = new[geo.mux];
    foreach (spare_bits[s]) spare_bits[s] = new[geo.depth + MAX_SPARE_ROWS * geo.mux];
    red = '0;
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

  function void copy_from(macro_model other);
    words       = other.words;
    spare_words = other.spare_words;
    spare_bits  = other.spare_bits;
    red         = other.red;
    faults.delete();
    fault_list.delete();
    foreach (other.fault_list[i]) add_fault(other.fault_list[i]);
  endfunction

  function void add_fault(fault_desc_t desc);
    mem_fault fault;
    fault = make_fault(desc);
    fault.place(this);
    faults.push_back(fault);
    fault_list.push_back(desc);
  endfunction

  function void clear_faults();
    faults.delete();
    fault_list.delete();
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

  function bit in_main(int unsigned addr, int unsigned bit_index);
    if (spare_row_of(addr) >= 0) return 1'b0;
    for (int s = 0; s < MAX_SPARE_COLS; s++) begin
      if (red.col_en[s] && int'(red.col_io[s]) == int'(bit_index)) return 1'b0;
    end
    return 1'b1;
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
    if (spare >= 0) begin
      word = spare_words[spare][addr % geo.mux];
      key  = geo.depth + spare * geo.mux + addr % geo.mux;
    end else begin
      word = words[addr];
      key  = addr;
    end
    for (int s = 0; s < MAX_SPARE_COLS; s++) begin
      if (red.col_en[s] && red.col_io[s] < geo.width) word[red.col_io[s]] = spare_bits[s][key];
    end
    return word;
  endfunction

  function void poke(int unsigned addr, word_t word);
    int          spare;
    int unsigned key;
    spare = spare_row_of(addr);
    key   = (spare >= 0) ? geo.depth + spare * geo.mux + addr % geo.mux : addr;
    for (int s = 0; s < MAX_SPARE_COLS; s++) begin
      if (red.col_en[s] && red.col_io[s] < geo.width) spare_bits[s][key] = word[red.col_io[s]];
    end
    if (spare >= 0) spare_words[spare][addr % geo.mux] = word;
    else words[addr] = word;
  endfunction

  function word_t read(int unsigned addr);
    word_t data;
    if (addr >= geo.depth) return '0;
    data = peek(addr);
    foreach (faults[i]) begin
      if (faults[i].addr == addr && in_main(addr, faults[i].bit_index)) faults[i].on_read(this, data);
    end
    return data & geo.width_mask;
  endfunction

  function void write(int unsigned addr, word_t data, word_t enables);
    word_t old_word;
    word_t new_word;
    if (addr >= geo.depth) return;
    old_word = peek(addr);
    new_word = ((old_word & ~enables) | (data & enables)) & geo.width_mask;
    foreach (faults[i]) begin
      if (faults[i].addr == addr && in_main(addr, faults[i].bit_index)) begin
        faults[i].on_write(this, old_word, new_word);
      end
    end
    poke(addr, new_word);
    foreach (faults[i]) faults[i].after_write(this, addr, old_word, new_word);
  endfunction
endclass
