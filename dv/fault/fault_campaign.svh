// ============================================================================
// fault_campaign.svh : fault placement, credit table and detection tally
// ============================================================================

// ============================================================================
// Pairs and element words
// ============================================================================

typedef struct {
  sno_alg_e    alg;
  sno_bg_e     bg;
  int unsigned intra_k;
  bit          col_fast;
} run_pair_t;

typedef run_pair_t pair_list_t[$];

typedef logic [31:0] element_list_t[$];

function automatic run_pair_t make_run(sno_alg_e alg, sno_bg_e bg, bit col_fast = 1'b0,
                                       int unsigned intra_k = 0);
  run_pair_t pair;
  pair.alg      = alg;
  pair.bg       = bg;
  pair.intra_k  = intra_k;
  pair.col_fast = col_fast;
  return pair;
endfunction

function automatic logic [31:0] run_pair_word(run_pair_t pair);
  logic [31:0] word;
  word       = '0;
  word[2:0]  = pair.alg;
  word[6:4]  = pair.bg;
  word[11:8] = 4'(pair.intra_k);
  word[12]   = pair.col_fast;
  return word;
endfunction

function automatic logic [31:0] element_word(sno_dir_e dir, sno_op_e ops[$]);
  logic [31:0] word;
  word        = '0;
  word[31:30] = ELEM_MARCH;
  word[29:28] = dir;
  word[22:20] = 3'(ops.size() - 1);
  foreach (ops[i]) word[2*i+:2] = ops[i];
  return word;
endfunction

// ============================================================================
// Algorithms and credit
// ============================================================================

typedef enum {
  ALGO_MATS_PLUS,
  ALGO_MATS_PLUS_SIX,
  ALGO_MARCH_CM,
  ALGO_MARCH_SS
} algo_e;

localparam int unsigned NUM_ALGOS = 4;
localparam int unsigned NUM_KINDS = 18;

// Bridge runs: 0 March C- solid, 1 March C- checkerboard, 2 checkerboard test
localparam int unsigned BRIDGE_RUNS = 3;

function automatic string algo_name(algo_e algo);
  case (algo)
    ALGO_MATS_PLUS:     return "MATS+";
    ALGO_MATS_PLUS_SIX: return "MATS+ six-op";
    ALGO_MARCH_CM:      return "March C-";
    default:            return "March SS";
  endcase
endfunction

function automatic string kind_name(fault_kind_e kind);
  case (kind)
    FAULT_SA0:          return "SA0";
    FAULT_SA1:          return "SA1";
    FAULT_TF_UP:        return "TF up";
    FAULT_TF_DOWN:      return "TF down";
    FAULT_CFID:         return "CFid";
    FAULT_RDF:          return "RDF";
    FAULT_SOF:          return "SOF";
    FAULT_CFIN:         return "CFin";
    FAULT_CFST:         return "CFst";
    FAULT_BRIDGE_AND:   return "AND bridge";
    FAULT_BRIDGE_OR:    return "OR bridge";
    FAULT_AF_NONE:      return "AF no cell";
    FAULT_AF_MULTI:     return "AF two cells";
    FAULT_AF_SHARED:    return "AF shared cell";
    FAULT_AF_REMAP:     return "AF other cell";
    FAULT_DRDF:         return "DRDF";
    FAULT_WDF:          return "WDF";
    default:            return "intermittent";
  endcase
endfunction

function automatic string bg_name(sno_bg_e bg, int unsigned intra_k = 0);
  case (bg)
    BG_SOLID:       return "solid";
    BG_CHECKER:     return "checkerboard";
    BG_INV_CHECKER: return "inverse checkerboard";
    BG_ROW_STRIPE:  return "row stripe";
    BG_COL_STRIPE:  return "column stripe";
    default:        return $sformatf("intra-word %0d", intra_k);
  endcase
endfunction

function automatic string pad(string text, int unsigned width);
  string padded;
  padded = text;
  while (padded.len() < width) padded = {padded, " "};
  return padded;
endfunction

function automatic bit is_saf(fault_kind_e kind);
  return kind == FAULT_SA0 || kind == FAULT_SA1;
endfunction

function automatic bit is_tf(fault_kind_e kind);
  return kind == FAULT_TF_UP || kind == FAULT_TF_DOWN;
endfunction

function automatic bit is_af(fault_kind_e kind);
  return kind == FAULT_AF_NONE || kind == FAULT_AF_MULTI || kind == FAULT_AF_SHARED ||
      kind == FAULT_AF_REMAP;
endfunction

// Classes credited to each algorithm, as doc/fault_coverage.rst gives them
function automatic bit credited(algo_e algo, fault_kind_e kind);
  bit march_cm;
  march_cm = is_saf(kind) || is_tf(kind) || is_af(kind) || kind == FAULT_SOF ||
      kind == FAULT_CFIN || kind == FAULT_CFST;
  case (algo)
    ALGO_MATS_PLUS:     return is_saf(kind);
    ALGO_MATS_PLUS_SIX: return is_saf(kind) || is_tf(kind);
    ALGO_MARCH_CM:      return march_cm;
    default: begin
      return march_cm || kind == FAULT_CFID || kind == FAULT_RDF || kind == FAULT_DRDF ||
          kind == FAULT_WDF;
    end
  endcase
endfunction

function automatic run_pair_t algo_run(algo_e algo, sno_bg_e bg, bit col_fast,
                                       int unsigned intra_k = 0);
  case (algo)
    ALGO_MATS_PLUS:     return make_run(ALG_MATS_PLUS, bg, col_fast, intra_k);
    ALGO_MATS_PLUS_SIX: return make_run(ALG_USER, bg, col_fast, intra_k);
    ALGO_MARCH_CM:      return make_run(ALG_MARCH_CM, bg, col_fast, intra_k);
    default:            return make_run(ALG_MARCH_SS, bg, col_fast, intra_k);
  endcase
endfunction

// ============================================================================
// Session pair lists
// ============================================================================

// Every algorithm runs the three array backgrounds. The one drawn for the
// single-background trial goes first, so that pair 0 of the session is that
// trial. March C- and March SS add the intra-word patterns 1 to
// clog2(width), because coupling inside one word needs two bits of unequal
// value and pattern 0 is the solid background.
function automatic pair_list_t session_pairs(algo_e algo, sno_bg_e first, bit col_fast,
                                             int unsigned width);
  pair_list_t pairs;
  sno_bg_e    array_bgs [3];
  array_bgs = '{BG_SOLID, BG_CHECKER, BG_INV_CHECKER};
  pairs.push_back(algo_run(algo, first, col_fast));
  foreach (array_bgs[i]) begin
    if (array_bgs[i] != first) pairs.push_back(algo_run(algo, array_bgs[i], col_fast));
  end
  if (algo == ALGO_MARCH_CM || algo == ALGO_MARCH_SS) begin
    for (int k = 1; k <= int'(clog2(width)); k++) begin
      pairs.push_back(algo_run(algo, BG_INTRA, col_fast, k));
    end
  end
  return pairs;
endfunction

function automatic string list_name(pair_list_t pairs);
  string       text;
  int unsigned last_k;
  text   = "";
  last_k = 0;
  foreach (pairs[p]) begin
    if (pairs[p].bg == BG_INTRA) last_k = pairs[p].intra_k;
    else text = {text, p == 0 ? "" : ", ", bg_name(pairs[p].bg)};
  end
  if (last_k != 0) text = {text, $sformatf(", intra-word 1 to %0d", last_k)};
  return text;
endfunction

// Six-operation MATS+ of the reference listing, run as a user program
function automatic element_list_t mats_plus_six();
  element_list_t elements;
  elements.push_back(element_word(DIR_EITHER, '{OP_W0}));
  elements.push_back(element_word(DIR_UP, '{OP_R0, OP_W1}));
  elements.push_back(element_word(DIR_DOWN, '{OP_R1, OP_W0, OP_R0}));
  return elements;
endfunction

// Plain checkerboard test: write, read, invert, read
function automatic element_list_t checkerboard_test();
  element_list_t elements;
  elements.push_back(element_word(DIR_EITHER, '{OP_W0}));
  elements.push_back(element_word(DIR_EITHER, '{OP_R0}));
  elements.push_back(element_word(DIR_EITHER, '{OP_W1}));
  elements.push_back(element_word(DIR_EITHER, '{OP_R1}));
  return elements;
endfunction

// ============================================================================
// Placed fault
// ============================================================================

// A cell that can explain a fail record. bit_index -1 stands for any bit
// of the word.
typedef struct {
  int unsigned addr;
  int          bit_index;
} explain_t;

class placed_fault;
  fault_desc_t   desc;
  int unsigned   gidx;
  macro_geometry geo;
  explain_t      cells      [$];
  int unsigned   words      [$];
  int unsigned   rows       [$];
  bit            tried      [NUM_ALGOS];
  bit            detected   [NUM_ALGOS];
  bit            first_hit  [NUM_ALGOS];
  bit            by_count   [NUM_ALGOS];
  sno_bg_e       bg         [NUM_ALGOS];
  bit            col_fast   [NUM_ALGOS];
  string         pair_text  [NUM_ALGOS];
  string         caught_by  [NUM_ALGOS];
  bit            overflowed [NUM_ALGOS];
  bit            bridge_hit [2][BRIDGE_RUNS];

  function new(fault_desc_t desc, int unsigned gidx, macro_geometry geo);
    int unsigned addr;
    int unsigned bit_index;
    int unsigned aggressor_addr;
    int unsigned aggressor_bit;
    this.desc = desc;
    this.gidx = gidx;
    this.geo  = geo;
    foreach (tried[a]) begin
      tried[a]      = 1'b0;
      detected[a]   = 1'b0;
      first_hit[a]  = 1'b0;
      by_count[a]   = 1'b0;
      overflowed[a] = 1'b0;
    end
    foreach (bridge_hit[s, v]) bridge_hit[s][v] = 1'b0;
    geo.cell_of(desc.row, desc.column, addr, bit_index);
    geo.cell_of(desc.aggressor_row, desc.aggressor_column, aggressor_addr, aggressor_bit);
    words.push_back(addr);
    rows.push_back(desc.row);
    if (two_cell()) begin
      words.push_back(aggressor_addr);
      rows.push_back(desc.aggressor_row);
    end

    // Cells whose fail records the fault explains
    if (is_af(desc.kind)) begin
      cells.push_back('{addr: addr, bit_index: -1});
      cells.push_back('{addr: aggressor_addr, bit_index: -1});
    end else begin
      cells.push_back('{addr: addr, bit_index: int'(bit_index)});
      if (desc.kind == FAULT_BRIDGE_AND || desc.kind == FAULT_BRIDGE_OR) begin
        cells.push_back('{addr: aggressor_addr, bit_index: int'(aggressor_bit)});
      end
    end
  endfunction

  function bit two_cell();
    return desc.kind inside {FAULT_CFID, FAULT_CFIN, FAULT_CFST, FAULT_BRIDGE_AND,
                             FAULT_BRIDGE_OR, FAULT_AF_NONE, FAULT_AF_MULTI, FAULT_AF_SHARED,
                             FAULT_AF_REMAP};
  endfunction

  // Far enough from another fault that neither can change the other's reads
  function bit clear_of(placed_fault other);
    foreach (words[i]) foreach (other.words[j]) if (words[i] == other.words[j]) return 1'b0;
    foreach (rows[i]) begin
      foreach (other.rows[j]) begin
        if (rows[i] + 1 >= other.rows[j] && other.rows[j] + 1 >= rows[i]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Word 0 of a fail record: row, mux position and bit range
  function bit explains(logic [31:0] low, bit scramble);
    int unsigned row;
    int unsigned position;
    int unsigned first_bit;
    int unsigned last_bit;
    first_bit = int'(low[23:16]);
    last_bit  = int'(low[31:24]);
    foreach (cells[i]) begin
      position = cells[i].addr % geo.mux;
      row      = cells[i].addr >> geo.mux_bits;
      if (scramble) row = geo.physical_row(row);
      if (row != int'(low[11:0]) || position != int'(low[15:12])) continue;
      if (cells[i].bit_index < 0) return 1'b1;
      if (cells[i].bit_index >= int'(first_bit) && cells[i].bit_index <= int'(last_bit)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Hash of the placement, to compare plans of two runs
  function int unsigned signature();
    return ((((desc.kind * 31 + gidx) * 4099 + desc.row) * 4099 + desc.column) * 4099 +
            desc.aggressor_row) * 4099 + desc.aggressor_column + 2 * desc.rising + desc.value;
  endfunction

  function string describe();
    string text;
    text = $sformatf("%s at collar %0d row %0d column %0d", kind_name(desc.kind), gidx, desc.row,
                     desc.column);
    if (two_cell()) begin
      text = {text, $sformatf(" aggressor row %0d column %0d", desc.aggressor_row,
                              desc.aggressor_column)};
    end
    if (desc.kind inside {FAULT_CFID, FAULT_CFIN}) text = {text, desc.rising ? " rising" : " falling"};
    if (desc.kind == FAULT_CFST) text = {text, $sformatf(" state %0d", desc.rising)};
    if (desc.kind inside {FAULT_CFID, FAULT_CFST, FAULT_WDF}) begin
      text = {text, $sformatf(" value %0d", desc.value)};
    end
    if (is_af(desc.kind)) text = {text, desc.value ? " wired OR" : " wired AND"};
    return text;
  endfunction
endclass

// ============================================================================
// Placement
// ============================================================================

class fault_placer;
  macro_geometry geo;
  int unsigned   gidx;

  function new(macro_geometry geo, int unsigned gidx);
    this.geo  = geo;
    this.gidx = gidx;
  endfunction

  function int unsigned columns();
    return geo.width * geo.mux;
  endfunction

  // One of the up to four physical neighbors of a cell
  function void neighbor(int unsigned row, int unsigned column, output int unsigned near_row,
                         output int unsigned near_column);
    int unsigned direction;
    forever begin
      direction   = $urandom_range(3);
      near_row    = row;
      near_column = column;
      case (direction)
        0: near_column = column + 1;
        1: near_column = column - 1;
        2: near_row = row + 1;
        default: near_row = row - 1;
      endcase
      if (direction == 1 && column == 0) continue;
      if (direction == 3 && row == 0) continue;
      if (near_column >= columns() || near_row >= geo.rows) continue;
      return;
    end
  endfunction

  function placed_fault draw(fault_kind_e kind, bit adjacent);
    fault_desc_t desc;
    placed_fault fault;
    int unsigned addr;
    int unsigned bit_index;
    int unsigned other_addr;
    desc.kind             = kind;
    desc.row              = $urandom_range(geo.rows - 1);
    desc.column           = $urandom_range(columns() - 1);
    desc.rising           = $urandom_range(1);
    desc.value            = $urandom_range(1);
    desc.aggressor_row    = desc.row;
    desc.aggressor_column = desc.column;
    geo.cell_of(desc.row, desc.column, addr, bit_index);
    if (adjacent) begin
      neighbor(desc.row, desc.column, desc.aggressor_row, desc.aggressor_column);
    end else begin
      // Decoder faults need another word, coupling only another cell
      forever begin
        desc.aggressor_row    = $urandom_range(geo.rows - 1);
        desc.aggressor_column = $urandom_range(columns() - 1);
        geo.cell_of(desc.aggressor_row, desc.aggressor_column, other_addr, bit_index);
        if (is_af(kind) && other_addr == addr) continue;
        if (desc.aggressor_row == desc.row && desc.aggressor_column == desc.column) continue;
        break;
      end
    end
    fault = new(desc, gidx, geo);
    return fault;
  endfunction

  // Up to count faults that keep clear of each other
  function void batch(fault_kind_e pool[$], int unsigned count, ref placed_fault faults[$]);
    placed_fault candidate;
    fault_kind_e kind;
    bit          clear;
    bit          adjacent;
    faults.delete();
    for (int attempt = 0; attempt < 50 && faults.size() < count; attempt++) begin
      kind = pool[$urandom_range(pool.size() - 1)];
      adjacent = 1'($urandom_range(1));
      if (kind == FAULT_BRIDGE_AND || kind == FAULT_BRIDGE_OR) adjacent = 1'b1;
      if (is_af(kind)) adjacent = 1'b0;
      candidate = draw(kind, adjacent);
      clear     = 1'b1;
      foreach (faults[i]) if (!candidate.clear_of(faults[i])) clear = 1'b0;
      if (clear) faults.push_back(candidate);
    end
  endfunction
endclass

// ============================================================================
// Tally
// ============================================================================

class fault_tally;
  int unsigned tried        [NUM_KINDS][NUM_ALGOS];
  int unsigned detected     [NUM_KINDS][NUM_ALGOS];
  int unsigned first_found  [NUM_KINDS][NUM_ALGOS];
  int unsigned faults;
  string       misses       [$];
  string       trial_misses [$];

  function new();
    foreach (tried[k, a]) begin
      tried[k][a]       = 0;
      detected[k][a]    = 0;
      first_found[k][a] = 0;
    end
    faults = 0;
  endfunction

  function void add(placed_fault fault);
    string order;
    faults++;
    for (int a = 0; a < NUM_ALGOS; a++) begin
      if (!fault.tried[a]) continue;
      order = fault.col_fast[a] ? "column-fast" : "row-fast";
      tried[fault.desc.kind][a]++;
      if (fault.detected[a]) detected[fault.desc.kind][a]++;
      else begin
        misses.push_back($sformatf("%s, %s, pairs %s, %s", fault.describe(), algo_name(algo_e'(a)),
                                   fault.pair_text[a], order));
      end
      if (fault.first_hit[a]) first_found[fault.desc.kind][a]++;
      else begin
        trial_misses.push_back($sformatf("%s, %s, %s, %s%s", fault.describe(),
                                         algo_name(algo_e'(a)), bg_name(fault.bg[a]), order,
                                         fault.caught_by[a] == "" ? "" :
                                         {", caught in the session by ", fault.caught_by[a]}));
      end
    end
  endfunction

  function int unsigned total_tried();
    int unsigned total;
    total = 0;
    foreach (tried[k, a]) total += tried[k][a];
    return total;
  endfunction

  function int unsigned total_detected();
    int unsigned total;
    total = 0;
    foreach (detected[k, a]) total += detected[k][a];
    return total;
  endfunction

  function int unsigned total_first();
    int unsigned total;
    total = 0;
    foreach (first_found[k, a]) total += first_found[k][a];
    return total;
  endfunction

  // Sessions, or with first set the single-background trials of pair 0
  function void print_table(bit first);
    string       line;
    int unsigned hits;
    $display("INFO: detected / credited %s by class and algorithm",
             first ? "single-background trials" : "faults in sessions");
    line = {"INFO:   ", pad("class", 16)};
    for (int a = 0; a < NUM_ALGOS; a++) line = {line, pad(algo_name(algo_e'(a)), 14)};
    $display("%s", line);
    for (int k = 0; k < NUM_KINDS; k++) begin
      bit any;
      any  = 1'b0;
      line = {"INFO:   ", pad(kind_name(fault_kind_e'(k)), 16)};
      for (int a = 0; a < NUM_ALGOS; a++) begin
        hits = first ? first_found[k][a] : detected[k][a];
        if (tried[k][a] != 0) any = 1'b1;
        line = {line, pad(tried[k][a] == 0 ? "-" : $sformatf("%0d/%0d", hits, tried[k][a]), 14)};
      end
      if (any) $display("%s", line);
    end
  endfunction
endclass

// ============================================================================
// Plan
// ============================================================================

// Faults that share a collar in one session, with the leading background and
// address order of the session of each algorithm
class fault_batch;
  int unsigned gidx;
  bit          bridges;
  placed_fault faults   [$];
  sno_bg_e     first_bg [NUM_ALGOS];
  bit          col_fast [NUM_ALGOS];

  function new(int unsigned gidx, bit bridges);
    this.gidx    = gidx;
    this.bridges = bridges;
    foreach (first_bg[a]) begin
      first_bg[a] = sno_bg_e'($urandom_range(2));
      col_fast[a] = 1'($urandom_range(1));
    end
  endfunction

  function int unsigned signature();
    int unsigned value;
    value = gidx * 2 + bridges;
    foreach (first_bg[a]) value = value * 7 + first_bg[a] * 2 + col_fast[a];
    foreach (faults[i]) value = value * 16777619 ^ faults[i].signature();
    return value;
  endfunction
endclass

// ============================================================================
// Transparent sessions
// ============================================================================

typedef enum {
  TRANSP_MATS_PLUS,
  TRANSP_MARCH_CM,
  TRANSP_MARCH_SS
} transp_algo_e;

localparam int unsigned NUM_TRANSP = 3;

// Pairs of a transparent session whose signature fail credits a class.
// ON_SOLID_APART credits a coupling on the solid pair only when its
// aggressor lies in another word.
typedef enum {
  ON_NONE,
  ON_SOLID,
  ON_SOLID_APART,
  ON_ALL
} transp_credit_e;

// Credit of transparent sessions, doc/fault_coverage.rst section
// "Transparent sessions". Rows follow fault_kind_e.
localparam transp_credit_e TRANSP_CREDIT [NUM_KINDS][NUM_TRANSP] = '{
  //  MATS+     March C-        March SS
  '{ON_SOLID, ON_SOLID,       ON_SOLID      },  // SA0
  '{ON_SOLID, ON_SOLID,       ON_SOLID      },  // SA1
  '{ON_SOLID, ON_SOLID,       ON_SOLID      },  // TF up
  '{ON_SOLID, ON_SOLID,       ON_SOLID      },  // TF down
  '{ON_NONE,  ON_NONE,        ON_SOLID_APART},  // CFid
  '{ON_NONE,  ON_NONE,        ON_ALL        },  // RDF
  '{ON_NONE,  ON_NONE,        ON_NONE       },  // SOF
  '{ON_NONE,  ON_SOLID,       ON_SOLID      },  // CFin
  '{ON_NONE,  ON_SOLID_APART, ON_SOLID_APART},  // CFst
  '{ON_NONE,  ON_NONE,        ON_NONE       },  // AND bridge
  '{ON_NONE,  ON_NONE,        ON_NONE       },  // OR bridge
  '{ON_NONE,  ON_ALL,         ON_ALL        },  // AF no cell
  '{ON_NONE,  ON_ALL,         ON_ALL        },  // AF two cells
  '{ON_NONE,  ON_ALL,         ON_ALL        },  // AF shared cell
  '{ON_NONE,  ON_ALL,         ON_ALL        },  // AF other cell
  '{ON_NONE,  ON_NONE,        ON_ALL        },  // DRDF
  '{ON_NONE,  ON_NONE,        ON_SOLID      },  // WDF
  '{ON_NONE,  ON_NONE,        ON_NONE       }   // intermittent
};

function automatic string transp_name(transp_algo_e algo);
  case (algo)
    TRANSP_MATS_PLUS: return "MATS+";
    TRANSP_MARCH_CM:  return "March C-";
    default:          return "March SS";
  endcase
endfunction

function automatic sno_alg_e transp_alg(transp_algo_e algo);
  case (algo)
    TRANSP_MATS_PLUS: return ALG_MATS_PLUS;
    TRANSP_MARCH_CM:  return ALG_MARCH_CM;
    default:          return ALG_MARCH_SS;
  endcase
endfunction

// Credit of one placed fault, with the word of its aggressor resolved
function automatic transp_credit_e fault_credit(transp_algo_e algo, placed_fault fault);
  transp_credit_e credit;
  credit = TRANSP_CREDIT[fault.desc.kind][algo];
  if (credit != ON_SOLID_APART) return credit;
  return fault.words[0] == fault.words[1] ? ON_NONE : ON_SOLID;
endfunction

function automatic bit transp_credited(transp_algo_e algo, placed_fault fault);
  return fault_credit(algo, fault) != ON_NONE;
endfunction

// Whether a signature fail of pair p credits the fault
function automatic bit credit_pair(transp_algo_e algo, placed_fault fault, int unsigned pair);
  case (fault_credit(algo, fault))
    ON_SOLID: return pair == 0;
    ON_ALL:   return 1'b1;
    default:  return 1'b0;
  endcase
endfunction

// Solid, then intra-word 1 to clog2(width), one address order
function automatic pair_list_t transp_pairs(transp_algo_e algo, bit col_fast, int unsigned width);
  pair_list_t pairs;
  pairs.push_back(make_run(transp_alg(algo), BG_SOLID, col_fast));
  for (int k = 1; k <= int'(clog2(width)); k++) begin
    pairs.push_back(make_run(transp_alg(algo), BG_INTRA, col_fast, k));
  end
  return pairs;
endfunction

// Flip mask of a pair, bits at and above the width clear
function automatic word_t transp_flip(run_pair_t pair, int unsigned width);
  return word_t'(flip_mask(pair.bg, 4'(pair.intra_k), WIDTH_W'(width)));
endfunction

// Reads of the transparent form per word and element, with their flip. The
// reads of one element at one address share a flip in the built-ins.
function automatic void transp_form(transp_algo_e algo, output int unsigned reads[$],
                                    output bit flips[$]);
  case (algo)
    TRANSP_MATS_PLUS: begin
      reads = '{1, 1, 1};
      flips = '{0, 1, 0};
    end
    TRANSP_MARCH_CM: begin
      reads = '{1, 1, 1, 1, 1};
      flips = '{0, 1, 0, 1, 0};
    end
    default: begin
      reads = '{3, 3, 3, 3, 1};
      flips = '{0, 1, 0, 1, 0};
    end
  endcase
endfunction

function automatic int unsigned transp_reads(transp_algo_e algo);
  int unsigned reads [$];
  bit          flips [$];
  transp_form(algo, reads, flips);
  return reads.sum();
endfunction

// Cycles per word of one pair, prediction and test pass
function automatic int unsigned transp_cost(transp_algo_e algo, int unsigned latency);
  case (algo)
    TRANSP_MATS_PLUS: return 3 + 2 * (latency + 2) + 1;
    TRANSP_MARCH_CM:  return 5 + 4 * (latency + 2) + 1;
    default:          return 13 + 4 * (latency + 4) + 1;
  endcase
endfunction

// ============================================================================
// Signature
// ============================================================================

typedef logic [MISR_MAX_W-1:0] misr_t;

// Feedback polynomial without its x^M term
function automatic misr_t misr_poly(int unsigned width);
  int unsigned middle;
  misr_t       poly;
  case (width)
    32:      middle = 22;
    48:      middle = 28;
    64:      middle = 11;
    80:      middle = 54;
    96:      middle = 19;
    112:     middle = 63;
    128:     middle = 7;
    default: middle = 11;
  endcase
  poly         = '0;
  poly[0]      = 1'b1;
  poly[1]      = 1'b1;
  poly[middle] = 1'b1;
  if (width == 48) poly[3] = 1'b1;
  else poly[2] = 1'b1;
  return poly;
endfunction

// Low width bits set
function automatic misr_t misr_mask(int unsigned width);
  misr_t mask;
  mask = '0;
  for (int i = 0; i < int'(width); i++) mask[i] = 1'b1;
  return mask;
endfunction

function automatic misr_t misr_step(misr_t state, word_t data, int unsigned width, misr_t mask,
                                    misr_t poly);
  misr_t next;
  next = (state << 1) & mask;
  if (state[width-1]) next ^= poly;
  next ^= misr_t'(data);
  return next & mask;
endfunction

// One pair as the read streams show it. error is the prediction stream XOR
// the flip-corrected test stream, so difference is the predicted signature
// XOR the seen one.
typedef struct {
  bit    sensitized;
  misr_t predicted;
  misr_t difference;
} pair_stream_t;

// Splits the reads of a session into the two passes of each pair. complete
// is clear when the count is not exactly two passes per pair.
function automatic void split_streams(word_t reads[$], transp_algo_e algo, pair_list_t pairs,
                                      int unsigned depth, int unsigned width,
                                      int unsigned misr_bits, output bit complete,
                                      output pair_stream_t streams[$]);
  int unsigned element_reads [$];
  bit          flips         [$];
  int unsigned per_pass;
  int unsigned base;
  int unsigned index;
  misr_t       poly;
  misr_t       mask;
  word_t       flip;
  word_t       error;
  pair_stream_t stream;
  transp_form(algo, element_reads, flips);
  per_pass = element_reads.sum() * depth;
  poly     = misr_poly(misr_bits);
  mask     = misr_mask(misr_bits);
  streams.delete();
  complete = reads.size() == 2 * per_pass * pairs.size();
  if (!complete) return;
  foreach (pairs[p]) begin
    flip              = transp_flip(pairs[p], width);
    base              = 2 * per_pass * p;
    index             = 0;
    stream.sensitized = 1'b0;
    stream.predicted  = '0;
    stream.difference = '0;
    foreach (element_reads[e]) begin
      for (int i = 0; i < int'(element_reads[e] * depth); i++) begin
        error = reads[base+index] ^ reads[base+per_pass+index] ^ (flips[e] ? flip : '0);
        if (error != '0) stream.sensitized = 1'b1;
        stream.predicted  = misr_step(stream.predicted, reads[base+index], misr_bits, mask, poly);
        stream.difference = misr_step(stream.difference, error, misr_bits, mask, poly);
        index++;
      end
    end
    streams.push_back(stream);
  end
endfunction

// ============================================================================
// Transparent plan and tally
// ============================================================================

// Random content from a seed of the plan, independent of thread order
function automatic word_t content_word(ref int unsigned state, word_t mask);
  word_t word;
  word = '0;
  for (int i = 0; i < DATA_W; i += 32) begin
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    word = {word, state};
  end
  return word & mask;
endfunction

// One fault or bridge alone on its collar. Runs are indexed by algorithm
// for faults and by scramble setting for bridges.
class transp_case;
  placed_fault fault;
  bit          bridge;
  int unsigned content_seed [NUM_TRANSP];
  bit          col_fast     [NUM_TRANSP];
  bit          tried        [NUM_TRANSP];
  bit          detected     [NUM_TRANSP];
  bit          aliased      [NUM_TRANSP];
  bit          sensitized   [NUM_TRANSP];
  string       failed_pairs [NUM_TRANSP];
  bit          solid_hit    [2];
  bit          any_hit      [2];

  function new(placed_fault fault, bit bridge);
    this.fault  = fault;
    this.bridge = bridge;
    for (int a = 0; a < NUM_TRANSP; a++) begin
      content_seed[a] = $urandom() | 1;
      col_fast[a]     = 1'($urandom_range(1));
      tried[a]        = 1'b0;
      detected[a]     = 1'b0;
      aliased[a]      = 1'b0;
      sensitized[a]   = 1'b0;
      failed_pairs[a] = "";
    end
    solid_hit = '{0, 0};
    any_hit   = '{0, 0};
  endfunction

  function int unsigned signature();
    int unsigned value;
    value = fault.signature() + bridge;
    foreach (content_seed[a]) value = value * 16777619 ^ (content_seed[a] + col_fast[a]);
    return value;
  endfunction
endclass

class transp_tally;
  int unsigned tried        [NUM_KINDS][NUM_TRANSP];
  int unsigned detected     [NUM_KINDS][NUM_TRANSP];
  int unsigned aliased      [NUM_KINDS][NUM_TRANSP];
  int unsigned faults;
  string       misses       [$];

  function new();
    foreach (tried[k, a]) begin
      tried[k][a]    = 0;
      detected[k][a] = 0;
      aliased[k][a]  = 0;
    end
    faults = 0;
  endfunction

  function void add(transp_case run);
    string cause;
    faults++;
    for (int a = 0; a < NUM_TRANSP; a++) begin
      if (!run.tried[a]) continue;
      tried[run.fault.desc.kind][a]++;
      if (run.detected[a]) begin
        detected[run.fault.desc.kind][a]++;
        continue;
      end
      if (run.aliased[a]) aliased[run.fault.desc.kind][a]++;
      cause = run.aliased[a] ? "aliased in the MISR" :
          (run.sensitized[a] ? "signature fail on a pair not credited" : "not sensitized");
      misses.push_back($sformatf("%s, %s, %s, %s%s", run.fault.describe(),
                                 transp_name(transp_algo_e'(a)),
                                 run.col_fast[a] ? "column-fast" : "row-fast", cause,
                                 run.failed_pairs[a] == "" ? "" :
                                 {", failing pairs ", run.failed_pairs[a]}));
    end
  endfunction

  function int unsigned total(bit hits, int unsigned algo = NUM_TRANSP);
    int unsigned sum;
    sum = 0;
    foreach (tried[k, a]) begin
      if (algo != NUM_TRANSP && a != algo) continue;
      sum += hits ? detected[k][a] : tried[k][a];
    end
    return sum;
  endfunction

  function int unsigned total_aliased();
    int unsigned sum;
    sum = 0;
    foreach (aliased[k, a]) sum += aliased[k][a];
    return sum;
  endfunction

  function void print_table();
    string line;
    $display("INFO: transparent sessions, detected / credited faults by class and algorithm");
    line = {"INFO:   ", pad("class", 16)};
    for (int a = 0; a < NUM_TRANSP; a++) line = {line, pad(transp_name(transp_algo_e'(a)), 14)};
    $display("%s", line);
    for (int k = 0; k < NUM_KINDS; k++) begin
      bit any;
      any  = 1'b0;
      line = {"INFO:   ", pad(kind_name(fault_kind_e'(k)), 16)};
      for (int a = 0; a < NUM_TRANSP; a++) begin
        if (tried[k][a] != 0) any = 1'b1;
        line = {line, pad(tried[k][a] == 0 ? "-" : $sformatf("%0d/%0d", detected[k][a],
                                                             tried[k][a]), 14)};
      end
      if (any) $display("%s", line);
    end
  endfunction
endclass
