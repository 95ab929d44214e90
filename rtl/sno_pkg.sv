// ============================================================================
// sno_pkg.sv : shared types, configuration and register map
// ============================================================================

package sno_pkg;

  // ==========================================================================
  // Limits and widths
  // ==========================================================================

  localparam int unsigned MAX_CTRL = 8;
  localparam int unsigned MAX_COLLARS_PER_CTRL = 16;
  localparam int unsigned MAX_COLLARS = MAX_CTRL * MAX_COLLARS_PER_CTRL;
  localparam int unsigned MIN_WIDTH = 8;
  localparam int unsigned MAX_WIDTH = 144;
  localparam int unsigned MIN_DEPTH = 64;
  localparam int unsigned MAX_DEPTH = 16384;
  localparam int unsigned MAX_SPARE_ROWS = 4;
  localparam int unsigned MAX_SPARE_COLS = 2;
  localparam int unsigned MAX_ELEMENTS = 16;
  localparam int unsigned MAX_OPS = 8;
  localparam int unsigned MAX_PAIRS = 16;
  localparam int unsigned MAX_REPEAT = 16;
  localparam int unsigned FIFO_DEPTH = 32;
  localparam int unsigned MISR_MIN_W = 32;
  localparam int unsigned MISR_STEP = 16;
  localparam int unsigned MISR_MAX_W = MAX_WIDTH;
  localparam int unsigned SIG_WORDS = (MISR_MAX_W + 31) / 32;
  localparam int unsigned MIN_CAM_ENTRIES = 16;
  localparam int unsigned MAX_CAM_ENTRIES = 128;
  localparam int unsigned MAX_CAM_SL = 3;

  localparam int unsigned ADDR_W = 14;
  localparam int unsigned DEPTH_W = 15;
  localparam int unsigned DATA_W = MAX_WIDTH;
  localparam int unsigned BIT_W = 8;
  localparam int unsigned WIDTH_W = 8;
  localparam int unsigned ROW_W = 12;
  localparam int unsigned COL_W = 4;
  localparam int unsigned MUX_W = 5;
  localparam int unsigned PERM_W = 4;
  localparam int unsigned LAT_W = 2;
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned CTRL_W = 3;
  localparam int unsigned COLLAR_W = 4;
  localparam int unsigned GCOLLAR_W = 7;
  localparam int unsigned ELEM_W = 4;
  localparam int unsigned OPIDX_W = 3;
  localparam int unsigned PAIR_W = 4;
  localparam int unsigned REPEAT_W = 4;
  localparam int unsigned PAUSE_W = 24;
  localparam int unsigned BUDGET_W = 16;
  localparam int unsigned REG_ADDR_W = 16;
  localparam int unsigned REG_DATA_W = 32;
  localparam int unsigned FLIT_W = 16;
  localparam int unsigned SEQ_W = 4;
  localparam int unsigned LEN_W = 3;
  localparam int unsigned OTP_ADDR_W = 10;
  localparam int unsigned OTP_DATA_W = 32;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned CAM_ADDR_W = 7;
  // Widest CAM response word: match lines, encoded entry, hit and multi-hit
  localparam int unsigned CAM_RSP_MAX = MAX_CAM_ENTRIES + CAM_ADDR_W + 2;

  // ==========================================================================
  // Network timing
  // ==========================================================================

  // Longest round trip is 8 nodes x 4 register stages plus two packets and the
  // node service time, well under 128 cycles, so a resend never meets the
  // original packet on the ring.
  localparam int unsigned RING_TIMEOUT = 256;
  localparam int unsigned RING_RETRY_LIMIT = 3;
  localparam int unsigned RING_DOWN_LIMIT = 4;
  localparam int unsigned HDR_RETRY_BIT = 2;
  localparam logic [15:0] CRC_POLY = 16'h1021;
  localparam logic [15:0] CRC_INIT = 16'hFFFF;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  // Codes 5 to 7 are undefined and rejected by cfg_check.
  typedef enum logic [2:0] {
    PORT_SP  = 3'd0,
    PORT_2P  = 3'd1,
    PORT_DP  = 3'd2,
    PORT_ROM = 3'd3,
    PORT_CAM = 3'd4
  } sno_port_type_e;

  // A CAM entry holds these values in the fields that do not apply to it:
  // mux MUX_NONE, row_perm perm_none() and mirror MIRROR_NONE.
  localparam logic [MUX_W-1:0] MUX_NONE = '0;
  localparam logic MIRROR_NONE = 1'b0;

  // Logical row bit i is driven by physical row bit row_perm[i].
  typedef logic [ROW_W-1:0][PERM_W-1:0] sno_row_perm_t;

  typedef struct packed {
    sno_port_type_e        port_type;
    logic [DEPTH_W-1:0]    depth;
    logic [WIDTH_W-1:0]    width;
    logic [LAT_W-1:0]      latency;
    logic [MUX_W-1:0]      mux;
    sno_row_perm_t         row_perm;
    logic                  mirror;
    logic [WEIGHT_W-1:0]   weight;
    logic [MISR_MAX_W-1:0] rom_signature;
  } sno_collar_cfg_t;

  typedef struct packed {
    logic [3:0]                        num_ctrl;
    logic [4:0]                        collars_per_ctrl;
    logic [1:0]                        ring_stages;
    logic [2:0]                        spare_rows;
    logic [1:0]                        spare_cols;
    logic [4:0]                        fail_list;
    sno_collar_cfg_t [MAX_COLLARS-1:0] collar;
  } sno_cfg_t;

  // ==========================================================================
  // Configuration helpers
  // ==========================================================================

  function automatic sno_row_perm_t perm_identity();
    sno_row_perm_t perm;
    for (int i = 0; i < ROW_W; i++) perm[i] = PERM_W'(i);
    return perm;
  endfunction

  // The scramble value of a CAM entry: no row bit is moved
  function automatic sno_row_perm_t perm_none();
    return perm_identity();
  endfunction

  function automatic sno_row_perm_t perm_swap(int unsigned a, int unsigned b);
    sno_row_perm_t perm;
    perm    = perm_identity();
    perm[a] = PERM_W'(b);
    perm[b] = PERM_W'(a);
    return perm;
  endfunction

  function automatic sno_row_perm_t perm_reverse(int unsigned bits);
    sno_row_perm_t perm;
    perm = perm_identity();
    for (int i = 0; i < int'(bits); i++) perm[i] = PERM_W'(int'(bits) - 1 - i);
    return perm;
  endfunction

  function automatic int unsigned clog2(int unsigned value);
    int unsigned result;
    result = 0;
    while ((1 << result) < value) result++;
    return result;
  endfunction

  function automatic int unsigned trailing_zeros(int unsigned value);
    int unsigned result;
    result = 0;
    if (value == 0) return 32;
    while (((value >> result) & 1) == 0) result++;
    return result;
  endfunction

  function automatic sno_collar_cfg_t collar_entry(
      sno_port_type_e port_type, int unsigned depth, int unsigned width, int unsigned latency,
      int unsigned mux, sno_row_perm_t row_perm, bit mirror, int unsigned weight);
    sno_collar_cfg_t entry;
    entry.port_type     = port_type;
    entry.depth         = DEPTH_W'(depth);
    entry.width         = WIDTH_W'(width);
    entry.latency       = LAT_W'(latency);
    entry.mux           = MUX_W'(mux);
    entry.row_perm      = row_perm;
    entry.mirror        = mirror;
    entry.weight        = WEIGHT_W'(weight);
    entry.rom_signature = '0;
    return entry;
  endfunction

  // CAM collar of the given entries, word width and search latency
  function automatic sno_collar_cfg_t cam_entry(int unsigned entries, int unsigned width,
                                                int unsigned latency, int unsigned weight);
    return collar_entry(PORT_CAM, entries, width, latency, int'(MUX_NONE), perm_none(), MIRROR_NONE,
                        weight);
  endfunction

  // Physical rows; a CAM (mux none) has one row per entry.
  function automatic int unsigned collar_rows(sno_collar_cfg_t entry);
    return int'(entry.depth) >> clog2(int'(entry.mux));
  endfunction

  function automatic int unsigned collar_index(int unsigned ctrl, int unsigned local_index,
                                               sno_cfg_t cfg);
    return ctrl * int'(cfg.collars_per_ctrl) + local_index;
  endfunction

  // Collars of one port type in a build, bit i for collar i
  function automatic logic [MAX_COLLARS-1:0] type_collars(sno_cfg_t cfg, sno_port_type_e port_type);
    logic [MAX_COLLARS-1:0] mask;
    mask = '0;
    for (int i = 0; i < int'(cfg.num_ctrl) * int'(cfg.collars_per_ctrl); i++) begin
      mask[i] = cfg.collar[i].port_type == port_type;
    end
    return mask;
  endfunction

  function automatic logic [MAX_COLLARS-1:0] rom_collars(sno_cfg_t cfg);
    return type_collars(cfg, PORT_ROM);
  endfunction

  function automatic logic [MAX_COLLARS-1:0] cam_collars(sno_cfg_t cfg);
    return type_collars(cfg, PORT_CAM);
  endfunction

  // Collars without a repair register (ROM and CAM), bit i for collar i. The
  // repair chain passes them by, no fuse record is owed for them and their
  // repair table entry changes only by readbacks. Every unit takes this mask
  // from here.
  function automatic logic [MAX_COLLARS-1:0] norepair_collars(sno_cfg_t cfg);
    return rom_collars(cfg) | cam_collars(cfg);
  endfunction

  function automatic int unsigned mask_count(logic [MAX_COLLARS-1:0] mask);
    int unsigned count;
    count = 0;
    for (int i = 0; i < int'(MAX_COLLARS); i++) count += int'(mask[i]);
    return count;
  endfunction

  // Port slots. sno_top numbers the macro ports of RAM and ROM collars and
  // those of CAM collars apart, each kind in collar order, so that a collar
  // has the port bits of its own kind only.
  function automatic int unsigned cam_count(sno_cfg_t cfg);
    return mask_count(cam_collars(cfg));
  endfunction

  function automatic int unsigned mem_count(sno_cfg_t cfg);
    return int'(cfg.num_ctrl) * int'(cfg.collars_per_ctrl) - cam_count(cfg);
  endfunction

  // Slot of collar gidx among the collars of its own kind
  function automatic int unsigned port_slot(sno_cfg_t cfg, int unsigned gidx);
    logic        [MAX_COLLARS-1:0] kind;
    int unsigned                   slot;
    kind = cam_collars(cfg);
    if (!kind[gidx]) kind = ~kind;
    slot = 0;
    for (int i = 0; i < int'(gidx); i++) slot += int'(kind[i]);
    return slot;
  endfunction

  // ==========================================================================
  // CAM response word
  // ==========================================================================

  // A search returns, as read data of latency SL, match line e in bit e for
  // e < n, then the encoded lowest matching entry (cam_addr_bits(n) bits, zero
  // without a hit), then hit, then multi-hit.
  function automatic int unsigned cam_addr_bits(int unsigned entries);
    return clog2(entries);
  endfunction

  function automatic int unsigned cam_rsp_width(int unsigned entries);
    return entries + cam_addr_bits(entries) + 2;
  endfunction

  // Bits a read or search of the collar is compared over
  function automatic int unsigned cmp_width(sno_collar_cfg_t entry);
    if (entry.port_type == PORT_CAM) return cam_rsp_width(int'(entry.depth));
    return int'(entry.width);
  endfunction

  // Expected match pattern of a search, with the index i in the address field
  typedef enum logic [1:0] {
    CAM_ALL  = 2'd0,
    CAM_NONE = 2'd1,
    CAM_LOW  = 2'd2,
    CAM_HIGH = 2'd3
  } sno_cam_mode_e;

  // Response word of a good CAM of the given entries for a pattern:
  // ALL entries 0 to n-1, NONE no entry, LOW(i) entries 0 to i, HIGH(i)
  // entries i to n-1
  function automatic logic [DATA_W-1:0] cam_expect(sno_cam_mode_e mode, logic [ADDR_W-1:0] index,
                                                   logic [DEPTH_W-1:0] entries);
    logic        [MAX_CAM_ENTRIES-1:0] lines;
    logic        [     CAM_ADDR_W-1:0] lowest;
    logic        [         DATA_W-1:0] word;
    int unsigned                       count;
    int unsigned                       abits;
    lines  = '0;
    lowest = '0;
    count  = 0;
    for (int e = 0; e < int'(MAX_CAM_ENTRIES); e++) begin
      if (DEPTH_W'(e) < entries) begin
        unique case (mode)
          CAM_ALL:  lines[e] = 1'b1;
          CAM_LOW:  lines[e] = ADDR_W'(e) <= index;
          CAM_HIGH: lines[e] = ADDR_W'(e) >= index;
          default:  lines[e] = 1'b0;
        endcase
      end
    end
    for (int e = int'(MAX_CAM_ENTRIES) - 1; e >= 0; e--) begin
      if (lines[e]) lowest = CAM_ADDR_W'(e);
      count += int'(lines[e]);
    end
    abits = cam_addr_bits(int'(entries));
    word  = '0;
    for (int b = 0; b < int'(DATA_W); b++) begin
      if (b < int'(entries)) word[b] = lines[b];
      else if (b < int'(entries) + int'(abits)) word[b] = lowest[b-int'(entries)];
      else if (b == int'(entries) + int'(abits)) word[b] = count != 0;
      else if (b == int'(entries) + int'(abits) + 1) word[b] = count > 1;
    end
    return word;
  endfunction

  // ==========================================================================
  // Default build: 4 controllers of 16 collars
  // ==========================================================================

  // Line buffers, reference caches, entropy tables and die-to-die buffers.
  function automatic sno_collar_cfg_t default_collar(int unsigned ctrl, int unsigned index);
    case (ctrl)
      0: begin
        case (index)
          0:       return collar_entry(PORT_2P, 1536, 64, 1, 4, perm_swap(0, 1), 1'b1, 6);
          1:       return collar_entry(PORT_2P, 1920, 80, 2, 8, perm_reverse(4), 1'b0, 6);
          2:       return collar_entry(PORT_SP, 512, 32, 1, 4, perm_identity(), 1'b0, 3);
          3:       return collar_entry(PORT_SP, 256, 16, 1, 8, perm_swap(0, 2), 1'b1, 2);
          4:       return collar_entry(PORT_2P, 960, 96, 2, 16, perm_swap(0, 1), 1'b1, 5);
          5:       return collar_entry(PORT_DP, 1024, 32, 1, 8, perm_reverse(3), 1'b0, 4);
          6:       return collar_entry(PORT_SP, 128, 8, 1, 4, perm_identity(), 1'b0, 1);
          7:       return collar_entry(PORT_2P, 768, 72, 3, 4, perm_swap(1, 2), 1'b1, 5);
          8:       return collar_entry(PORT_SP, 64, 144, 1, 4, perm_identity(), 1'b0, 2);
          9:       return collar_entry(PORT_DP, 512, 64, 2, 16, perm_swap(0, 1), 1'b1, 4);
          10:      return collar_entry(PORT_2P, 640, 40, 1, 8, perm_reverse(2), 1'b0, 3);
          11:      return collar_entry(PORT_SP, 2048, 24, 2, 16, perm_reverse(4), 1'b1, 3);
          12:      return collar_entry(PORT_SP, 320, 12, 1, 4, perm_identity(), 1'b0, 1);
          13:      return collar_entry(PORT_2P, 384, 136, 2, 8, perm_swap(0, 3), 1'b1, 6);
          14:      return collar_entry(PORT_DP, 256, 48, 3, 4, perm_reverse(6), 1'b0, 3);
          default: return collar_entry(PORT_SP, 96, 20, 1, 8, perm_swap(0, 1), 1'b1, 1);
        endcase
      end
      1: begin
        case (index)
          0:       return collar_entry(PORT_SP, 16384, 64, 2, 16, perm_swap(0, 1), 1'b1, 16);
          1:       return collar_entry(PORT_DP, 4096, 128, 2, 8, perm_reverse(5), 1'b1, 12);
          2:       return collar_entry(PORT_DP, 2048, 72, 3, 16, perm_swap(2, 3), 1'b0, 8);
          3:       return collar_entry(PORT_SP, 1024, 144, 2, 4, perm_reverse(8), 1'b1, 8);
          4:       return collar_entry(PORT_DP, 512, 96, 1, 8, perm_identity(), 1'b0, 5);
          5:       return collar_entry(PORT_SP, 8192, 32, 3, 16, perm_reverse(3), 1'b1, 10);
          6:       return collar_entry(PORT_2P, 256, 64, 1, 4, perm_swap(0, 1), 1'b0, 3);
          7:       return collar_entry(PORT_DP, 1536, 40, 2, 8, perm_swap(0, 5), 1'b1, 6);
          8:       return collar_entry(PORT_SP, 128, 112, 1, 16, perm_identity(), 1'b0, 2);
          9:       return collar_entry(PORT_DP, 192, 24, 3, 4, perm_reverse(4), 1'b1, 2);
          10:      return collar_entry(PORT_2P, 3072, 16, 2, 8, perm_swap(1, 6), 1'b0, 6);
          11:      return collar_entry(PORT_SP, 64, 8, 1, 16, perm_identity(), 1'b1, 1);
          12:      return collar_entry(PORT_DP, 1024, 64, 1, 4, perm_reverse(7), 1'b0, 6);
          13:      return collar_entry(PORT_SP, 448, 56, 2, 8, perm_swap(0, 2), 1'b1, 3);
          14:      return collar_entry(PORT_2P, 2560, 88, 3, 16, perm_reverse(5), 1'b0, 8);
          default: return collar_entry(PORT_SP, 160, 36, 1, 4, perm_identity(), 1'b0, 1);
        endcase
      end
      2: begin
        case (index)
          0:       return collar_entry(PORT_SP, 1024, 8, 1, 4, perm_swap(0, 1), 1'b0, 2);
          1:       return collar_entry(PORT_SP, 512, 10, 1, 8, perm_identity(), 1'b1, 1);
          2:       return collar_entry(PORT_SP, 256, 18, 2, 4, perm_reverse(3), 1'b0, 1);
          3:       return collar_entry(PORT_2P, 4096, 144, 3, 16, perm_swap(0, 4), 1'b1, 14);
          4:       return collar_entry(PORT_SP, 2048, 12, 1, 8, perm_reverse(8), 1'b0, 2);
          5:       return collar_entry(PORT_SP, 64, 16, 1, 4, perm_identity(), 1'b1, 1);
          6:       return collar_entry(PORT_DP, 128, 20, 2, 8, perm_swap(0, 3), 1'b0, 2);
          7:       return collar_entry(PORT_SP, 1536, 14, 2, 16, perm_swap(1, 2), 1'b1, 2);
          8:       return collar_entry(PORT_SP, 768, 9, 1, 4, perm_reverse(6), 1'b0, 1);
          9:       return collar_entry(PORT_2P, 384, 30, 1, 8, perm_swap(0, 2), 1'b1, 2);
          10:      return collar_entry(PORT_SP, 896, 22, 3, 16, perm_identity(), 1'b0, 2);
          11:      return collar_entry(PORT_SP, 192, 11, 1, 4, perm_swap(0, 1), 1'b1, 1);
          12:      return collar_entry(PORT_DP, 320, 26, 2, 4, perm_reverse(4), 1'b0, 2);
          13:      return collar_entry(PORT_SP, 4096, 8, 2, 8, perm_reverse(9), 1'b1, 3);
          14:      return collar_entry(PORT_SP, 96, 13, 1, 8, perm_identity(), 1'b0, 1);
          default: return collar_entry(PORT_2P, 1280, 17, 2, 16, perm_swap(0, 1), 1'b1, 2);
        endcase
      end
      default: begin
        case (index)
          0:       return collar_entry(PORT_2P, 512, 144, 2, 4, perm_swap(0, 1), 1'b1, 8);
          1:       return collar_entry(PORT_2P, 512, 144, 2, 4, perm_swap(0, 1), 1'b1, 8);
          2:       return collar_entry(PORT_2P, 256, 136, 1, 8, perm_reverse(5), 1'b0, 6);
          3:       return collar_entry(PORT_2P, 256, 136, 1, 8, perm_reverse(5), 1'b0, 6);
          4:       return collar_entry(PORT_DP, 1024, 72, 3, 16, perm_swap(0, 2), 1'b1, 7);
          5:       return collar_entry(PORT_DP, 1024, 72, 3, 16, perm_swap(0, 2), 1'b1, 7);
          6:       return collar_entry(PORT_2P, 128, 128, 1, 4, perm_identity(), 1'b0, 4);
          7:       return collar_entry(PORT_2P, 128, 128, 1, 4, perm_identity(), 1'b0, 4);
          8:       return collar_entry(PORT_SP, 2048, 64, 2, 8, perm_reverse(8), 1'b1, 6);
          9:       return collar_entry(PORT_SP, 640, 104, 1, 16, perm_swap(0, 1), 1'b0, 5);
          10:      return collar_entry(PORT_DP, 256, 80, 2, 4, perm_reverse(6), 1'b1, 4);
          11:      return collar_entry(PORT_2P, 96, 144, 3, 8, perm_identity(), 1'b0, 3);
          12:      return collar_entry(PORT_SP, 1152, 48, 1, 4, perm_swap(2, 4), 1'b1, 4);
          13:      return collar_entry(PORT_2P, 576, 120, 2, 16, perm_reverse(2), 1'b0, 6);
          14:      return collar_entry(PORT_DP, 64, 96, 1, 4, perm_identity(), 1'b1, 2);
          default: return collar_entry(PORT_SP, 3584, 40, 3, 8, perm_swap(0, 3), 1'b0, 5);
        endcase
      end
    endcase
  endfunction

  function automatic sno_cfg_t default_cfg();
    sno_cfg_t cfg;
    for (int i = 0; i < int'(MAX_COLLARS); i++) cfg.collar[i] = '0;
    cfg.num_ctrl         = 4'd4;
    cfg.collars_per_ctrl = 5'd16;
    cfg.ring_stages      = 2'd1;
    cfg.spare_rows       = 3'd2;
    cfg.spare_cols       = 2'd1;
    cfg.fail_list        = 5'd4;
    for (int ctrl = 0; ctrl < 4; ctrl++) begin
      for (int index = 0; index < 16; index++) begin
        cfg.collar[ctrl*16+index] = default_collar(ctrl, index);
      end
    end
    return cfg;
  endfunction

  localparam sno_cfg_t SNO_CFG_DEFAULT = default_cfg();

  // ==========================================================================
  // Sweep builds
  // ==========================================================================

  // Depth, width and latency extremes with the largest spare counts
  function automatic sno_cfg_t edge_cfg();
    sno_cfg_t cfg;
    for (int i = 0; i < int'(MAX_COLLARS); i++) cfg.collar[i] = '0;
    cfg.num_ctrl         = 4'd2;
    cfg.collars_per_ctrl = 5'd3;
    cfg.ring_stages      = 2'd0;
    cfg.spare_rows       = 3'd4;
    cfg.spare_cols       = 2'd2;
    cfg.fail_list        = 5'd16;
    cfg.collar[0]        = collar_entry(PORT_SP, 64, 8, 1, 4, perm_identity(), 1'b0, 1);
    cfg.collar[1]        = collar_entry(PORT_DP, 16384, 144, 3, 16, perm_reverse(10), 1'b1, 8);
    cfg.collar[2]        = collar_entry(PORT_2P, 1536, 72, 2, 8, perm_swap(0, 5), 1'b1, 4);
    cfg.collar[3]        = collar_entry(PORT_SP, 96, 9, 3, 8, perm_swap(0, 1), 1'b1, 1);
    cfg.collar[4]        = collar_entry(PORT_2P, 4096, 16, 1, 4, perm_reverse(10), 1'b0, 3);
    cfg.collar[5]        = collar_entry(PORT_DP, 640, 144, 2, 16, perm_reverse(3), 1'b0, 5);
    return cfg;
  endfunction

  // Eight controllers of one collar each, deep ring, no spares
  function automatic sno_cfg_t ring_cfg();
    sno_cfg_t cfg;
    for (int i = 0; i < int'(MAX_COLLARS); i++) cfg.collar[i] = '0;
    cfg.num_ctrl         = 4'd8;
    cfg.collars_per_ctrl = 5'd1;
    cfg.ring_stages      = 2'd3;
    cfg.spare_rows       = 3'd0;
    cfg.spare_cols       = 2'd0;
    cfg.fail_list        = 5'd0;
    for (int ctrl = 0; ctrl < 8; ctrl++) begin
      cfg.collar[ctrl] = default_collar(ctrl % 4, (5 * ctrl) % 16);
      if (cfg.collar[ctrl].depth > DEPTH_W'(2048)) begin
        cfg.collar[ctrl] =
            collar_entry(PORT_SP, 256, 40, 1 + (ctrl % 3), 8, perm_swap(0, 1), 1'b1, 2);
      end
    end
    return cfg;
  endfunction

  // Smallest build: one controller, one collar, one spare row
  function automatic sno_cfg_t min_cfg();
    sno_cfg_t cfg;
    for (int i = 0; i < int'(MAX_COLLARS); i++) cfg.collar[i] = '0;
    cfg.num_ctrl         = 4'd1;
    cfg.collars_per_ctrl = 5'd1;
    cfg.ring_stages      = 2'd0;
    cfg.spare_rows       = 3'd1;
    cfg.spare_cols       = 2'd0;
    cfg.fail_list        = 5'd0;
    cfg.collar[0]        = collar_entry(PORT_SP, 64, 8, 1, 4, perm_swap(0, 1), 1'b1, 1);
    return cfg;
  endfunction

  // Largest build: 8 controllers of 16 collars
  function automatic sno_cfg_t max_cfg();
    sno_cfg_t cfg;
    cfg             = default_cfg();
    cfg.num_ctrl    = 4'd8;
    cfg.ring_stages = 2'd3;
    cfg.spare_rows  = 3'd4;
    cfg.spare_cols  = 2'd2;
    cfg.fail_list   = 5'd16;
    for (int ctrl = 4; ctrl < 8; ctrl++) begin
      for (int index = 0; index < 16; index++) begin
        cfg.collar[ctrl*16+index] = default_collar(ctrl - 4, index);
      end
    end
    return cfg;
  endfunction

  // ROM collars at the ends of the ranges beside each RAM port type. The ROM
  // constants are generated from the test images (rtl/builds/rom_sig.py).
  function automatic sno_collar_cfg_t rom_entry(
      int unsigned depth, int unsigned width, int unsigned latency, int unsigned mux,
      sno_row_perm_t row_perm, bit mirror, logic [MISR_MAX_W-1:0] signature);
    sno_collar_cfg_t entry;
    entry               = collar_entry(PORT_ROM, depth, width, latency, mux, row_perm, mirror, 1);
    entry.rom_signature = signature;
    return entry;
  endfunction

  function automatic sno_cfg_t rom_cfg();
    sno_cfg_t cfg;
    for (int i = 0; i < int'(MAX_COLLARS); i++) cfg.collar[i] = '0;
    cfg.num_ctrl = 4'd2;
    cfg.collars_per_ctrl = 5'd3;
    cfg.ring_stages = 2'd1;
    cfg.spare_rows = 3'd2;
    cfg.spare_cols = 2'd1;
    cfg.fail_list = 5'd4;
    cfg.collar[0] =
        rom_entry(64, 8, 1, 4, perm_swap(0, 1), 1'b1, sno_rom_pkg::SNO_TOP_ROM_SIG_D64_W8);
    cfg.collar[1] = collar_entry(PORT_SP, 1536, 72, 2, 4, perm_reverse(7), 1'b0, 4);
    cfg.collar[2] =
        rom_entry(1536, 9, 3, 8, perm_swap(0, 5), 1'b0, sno_rom_pkg::SNO_TOP_ROM_SIG_D1536_W9);
    cfg.collar[3] = rom_entry(16384, 144, 2, 16, perm_reverse(10), 1'b1,
                              sno_rom_pkg::SNO_TOP_ROM_SIG_D16384_W144);
    cfg.collar[4] = collar_entry(PORT_DP, 1024, 32, 3, 8, perm_swap(0, 1), 1'b1, 3);
    cfg.collar[5] = collar_entry(PORT_2P, 256, 16, 1, 8, perm_identity(), 1'b0, 2);
    return cfg;
  endfunction

  // Reduced build for layout and gate-level simulation: the deepest
  // single-port and the widest dual-port memory of controller 1, a ROM and a
  // CAM. The CAM stays narrower than the dual-port memory, so M and the ROM
  // constant do not change.
  function automatic sno_cfg_t small_cfg();
    sno_cfg_t cfg;
    cfg                  = default_cfg();
    cfg.num_ctrl         = 4'd1;
    cfg.collars_per_ctrl = 5'd4;
    for (int i = 0; i < int'(MAX_COLLARS); i++) cfg.collar[i] = '0;
    cfg.collar[0] = default_collar(1, 0);
    cfg.collar[1] = default_collar(1, 1);
    cfg.collar[2] =
        rom_entry(1024, 32, 2, 8, perm_swap(0, 2), 1'b1, sno_rom_pkg::SNO_TOP_SMALL_SIG_D1024_W32);
    cfg.collar[3] = cam_entry(64, 32, 2, 2);
    return cfg;
  endfunction

  // CAM collars at the corners of their ranges beside RAM and ROM collars:
  // 16 x 8 at SL 1, 48 x 9 at SL 3 and 128 x 144 at SL 2
  function automatic sno_cfg_t cam_cfg();
    sno_cfg_t cfg;
    for (int i = 0; i < int'(MAX_COLLARS); i++) cfg.collar[i] = '0;
    cfg.num_ctrl = 4'd2;
    cfg.collars_per_ctrl = 5'd3;
    cfg.ring_stages = 2'd1;
    cfg.spare_rows = 3'd2;
    cfg.spare_cols = 2'd1;
    cfg.fail_list = 5'd4;
    cfg.collar[0] = cam_entry(16, 8, 1, 1);
    cfg.collar[1] = collar_entry(PORT_SP, 1536, 72, 2, 4, perm_reverse(7), 1'b0, 4);
    cfg.collar[2] =
        rom_entry(64, 8, 1, 4, perm_swap(0, 1), 1'b1, sno_rom_pkg::SNO_TOP_CAM_SIG_D64_W8);
    cfg.collar[3] = cam_entry(48, 9, 3, 1);
    cfg.collar[4] = cam_entry(128, 144, 2, 4);
    cfg.collar[5] = collar_entry(PORT_DP, 1024, 32, 3, 8, perm_swap(0, 1), 1'b1, 3);
    return cfg;
  endfunction

  localparam sno_cfg_t SNO_CFG_EDGE = edge_cfg();
  localparam sno_cfg_t SNO_CFG_RING = ring_cfg();
  localparam sno_cfg_t SNO_CFG_MIN = min_cfg();
  localparam sno_cfg_t SNO_CFG_MAX = max_cfg();
  localparam sno_cfg_t SNO_CFG_ROM = rom_cfg();
  localparam sno_cfg_t SNO_CFG_SMALL = small_cfg();
  localparam sno_cfg_t SNO_CFG_CAM = cam_cfg();

  // ==========================================================================
  // Signature width
  // ==========================================================================

  // Widest collar of a build rounded up to the MISR table's step, at least
  // MISR_MIN_W
  function automatic int unsigned misr_width(sno_cfg_t cfg);
    int unsigned widest;
    widest = MISR_MIN_W;
    for (int i = 0; i < int'(cfg.num_ctrl) * int'(cfg.collars_per_ctrl); i++) begin
      if (int'(cfg.collar[i].width) > widest) widest = int'(cfg.collar[i].width);
    end
    return ((widest + MISR_STEP - 1) / MISR_STEP) * MISR_STEP;
  endfunction

  // ==========================================================================
  // Configuration rules
  // ==========================================================================

  typedef enum int unsigned {
    CFG_OK               = 0,
    CFG_BAD_CTRL_COUNT   = 1,
    CFG_BAD_COLLAR_COUNT = 2,
    CFG_BAD_SPARES       = 3,
    CFG_BAD_PORT_TYPE    = 4,
    CFG_BAD_DEPTH        = 5,
    CFG_BAD_WIDTH        = 6,
    CFG_BAD_LATENCY      = 7,
    CFG_BAD_MUX          = 8,
    CFG_BAD_PERMUTATION  = 9,
    CFG_BAD_FAIL_LIST    = 10,
    CFG_STRAY_SIGNATURE  = 11,
    CFG_WIDE_SIGNATURE   = 12,
    CFG_NO_CHAIN         = 13,
    CFG_BAD_CAM_ENTRIES  = 14,
    CFG_CAM_MUX          = 15,
    CFG_CAM_SCRAMBLE     = 16,
    CFG_CAM_MIRROR       = 17
  } sno_cfg_check_e;

  // A CAM entry: entries, width and search latency in their ranges, mux,
  // scramble and mirror at none, no ROM constant
  function automatic sno_cfg_check_e cfg_check_cam(sno_collar_cfg_t entry);
    if (entry.depth < DEPTH_W'(MIN_CAM_ENTRIES) || entry.depth > DEPTH_W'(MAX_CAM_ENTRIES))
      return CFG_BAD_CAM_ENTRIES;
    if (entry.width < WIDTH_W'(MIN_WIDTH) || entry.width > WIDTH_W'(MAX_WIDTH))
      return CFG_BAD_WIDTH;
    if (entry.latency < 2'd1) return CFG_BAD_LATENCY;
    if (entry.mux != MUX_NONE) return CFG_CAM_MUX;
    if (entry.row_perm != perm_none()) return CFG_CAM_SCRAMBLE;
    if (entry.mirror != MIRROR_NONE) return CFG_CAM_MIRROR;
    if (entry.rom_signature != '0) return CFG_STRAY_SIGNATURE;
    return CFG_OK;
  endfunction

  function automatic sno_cfg_check_e cfg_check_collar(sno_collar_cfg_t entry);
    int unsigned rows;
    int unsigned free_bits;
    logic [ROW_W-1:0] seen;
    if (entry.port_type > PORT_CAM) return CFG_BAD_PORT_TYPE;
    if (entry.port_type == PORT_CAM) return cfg_check_cam(entry);
    if (entry.depth < DEPTH_W'(MIN_DEPTH) || entry.depth > DEPTH_W'(MAX_DEPTH))
      return CFG_BAD_DEPTH;
    if (entry.width < WIDTH_W'(MIN_WIDTH) || entry.width > WIDTH_W'(MAX_WIDTH))
      return CFG_BAD_WIDTH;
    if (entry.latency < 2'd1) return CFG_BAD_LATENCY;
    if (entry.mux != 5'd4 && entry.mux != 5'd8 && entry.mux != 5'd16) return CFG_BAD_MUX;
    if ((int'(entry.depth) % int'(entry.mux)) != 0) return CFG_BAD_DEPTH;
    rows      = collar_rows(entry);
    free_bits = trailing_zeros(rows);
    seen      = '0;
    for (int i = 0; i < ROW_W; i++) begin
      if (i >= int'(free_bits) && entry.row_perm[i] != PERM_W'(i)) return CFG_BAD_PERMUTATION;
      if (i < int'(free_bits)) begin
        if (int'(entry.row_perm[i]) >= int'(free_bits)) return CFG_BAD_PERMUTATION;
        if (seen[entry.row_perm[i]]) return CFG_BAD_PERMUTATION;
        seen[entry.row_perm[i]] = 1'b1;
      end
    end
    if (entry.port_type != PORT_ROM && entry.rom_signature != '0) return CFG_STRAY_SIGNATURE;
    return CFG_OK;
  endfunction

  function automatic sno_cfg_check_e cfg_check(sno_cfg_t cfg);
    sno_cfg_check_e result;
    int unsigned    misr_bits;
    int unsigned    chain_collars;
    if (cfg.num_ctrl < 4'd1 || cfg.num_ctrl > 4'(MAX_CTRL)) return CFG_BAD_CTRL_COUNT;
    if (cfg.collars_per_ctrl < 5'd1 || cfg.collars_per_ctrl > 5'(MAX_COLLARS_PER_CTRL)) begin
      return CFG_BAD_COLLAR_COUNT;
    end
    if (cfg.spare_rows > 3'(MAX_SPARE_ROWS) || cfg.spare_cols > 2'(MAX_SPARE_COLS)) begin
      return CFG_BAD_SPARES;
    end
    if (int'(cfg.fail_list) > 2 * int'(cfg.spare_rows) * int'(cfg.spare_cols)) begin
      return CFG_BAD_FAIL_LIST;
    end
    for (int i = 0; i < int'(cfg.num_ctrl) * int'(cfg.collars_per_ctrl); i++) begin
      result = cfg_check_collar(cfg.collar[i]);
      if (result != CFG_OK) return result;
    end

    // ROM constants within the MISR of the build
    misr_bits = misr_width(cfg);
    for (int i = 0; i < int'(cfg.num_ctrl) * int'(cfg.collars_per_ctrl); i++) begin
      if ((cfg.collar[i].rom_signature >> misr_bits) != '0) return CFG_WIDE_SIGNATURE;
    end

    // The repair chain needs at least one stage.
    chain_collars = int'(cfg.num_ctrl) * int'(cfg.collars_per_ctrl);
    for (int i = 0; i < int'(MAX_COLLARS); i++) chain_collars -= int'(norepair_collars(cfg) [i]);
    if (chain_collars == 0) return CFG_NO_CHAIN;
    return CFG_OK;
  endfunction

  // ==========================================================================
  // Register access
  // ==========================================================================

  typedef enum logic [3:0] {
    ST_OK        = 4'd0,
    ST_PENDING   = 4'd1,
    ST_NOT_READY = 4'd2,
    ST_DECODE    = 4'd3,
    ST_LOCK      = 4'd4,
    ST_BUSY      = 4'd5,
    ST_ILLEGAL   = 4'd6,
    ST_LINK      = 4'd7,
    ST_IDLE      = 4'd8
  } sno_status_e;

  typedef enum logic {
    SRC_JTAG = 1'b0,
    SRC_APB  = 1'b1
  } sno_src_e;

  typedef enum logic [1:0] {
    OWNER_FREE = 2'd0,
    OWNER_JTAG = 2'd1,
    OWNER_APB  = 2'd2
  } sno_owner_e;

  typedef struct packed {
    logic [REG_ADDR_W-1:0] addr;
    logic [REG_DATA_W-1:0] wdata;
    logic                  write;
    sno_src_e              source;
  } sno_acc_req_t;

  typedef struct packed {
    sno_status_e           status;
    logic [REG_DATA_W-1:0] rdata;
  } sno_acc_rsp_t;

  // APB4 slave
  typedef struct packed {
    logic                  psel;
    logic                  penable;
    logic                  pwrite;
    logic [REG_ADDR_W-1:0] paddr;
    logic [REG_DATA_W-1:0] pwdata;
    logic [3:0]            pstrb;
    logic [2:0]            pprot;
  } sno_apb_req_t;

  typedef struct packed {
    logic                  pready;
    logic [REG_DATA_W-1:0] prdata;
    logic                  pslverr;
  } sno_apb_rsp_t;

  // TAP
  localparam int unsigned IR_W = 4;
  localparam logic [IR_W-1:0] IR_IDCODE = 4'h1;
  localparam logic [IR_W-1:0] IR_ACCESS = 4'h8;
  localparam logic [IR_W-1:0] IR_BYPASS = 4'hF;
  localparam logic [31:0] IDCODE_VALUE = 32'h1534_E001;
  localparam int unsigned ACCESS_DR_W = 50;

  // Access word shifted in at Update-DR
  typedef struct packed {
    logic                  poll;
    logic                  write;
    logic [REG_ADDR_W-1:0] addr;
    logic [REG_DATA_W-1:0] wdata;
  } sno_access_in_t;

  // Access word loaded at Capture-DR
  typedef struct packed {
    logic [11:0]           zero;
    logic                  tag;
    logic                  overrun;
    sno_status_e           status;
    logic [REG_DATA_W-1:0] rdata;
  } sno_access_out_t;

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam logic [REG_ADDR_W-1:0] PAGE_SIZE = 16'h1000;

  // Hub page
  localparam logic [11:0] HUB_ID = 12'h000;
  localparam logic [11:0] HUB_CONFIG = 12'h004;
  localparam logic [11:0] HUB_LOCK_STATUS = 12'h010;
  localparam logic [11:0] HUB_LOCK_CTRL = 12'h014;
  localparam logic [11:0] HUB_LOCK_EVENT = 12'h018;
  localparam logic [11:0] HUB_RUN_START = 12'h020;
  localparam logic [11:0] HUB_RUN_ABORT = 12'h024;
  localparam logic [11:0] HUB_RUN_STATUS = 12'h028;
  localparam logic [11:0] HUB_BUDGET = 12'h030;
  localparam logic [11:0] HUB_QUIESCE_TIMEOUT = 12'h034;
  localparam logic [11:0] HUB_WATCHDOG = 12'h038;
  localparam logic [11:0] HUB_WEIGHT_SUM = 12'h03C;
  localparam logic [11:0] HUB_INT_STATUS = 12'h040;
  localparam logic [11:0] HUB_INT_ENABLE = 12'h044;
  localparam logic [11:0] HUB_NET_RETRY = 12'h050;
  localparam logic [11:0] HUB_NET_LINK = 12'h054;
  localparam logic [11:0] HUB_NET_DROP = 12'h058;
  localparam logic [11:0] HUB_FUSE_CTRL = 12'h060;
  localparam logic [11:0] HUB_FUSE_STATUS = 12'h064;
  localparam logic [11:0] HUB_FUSE_WARN = 12'h068;
  localparam logic [11:0] HUB_FUSE_CHAIN = 12'h06C;
  localparam logic [11:0] HUB_REPAIR_HELD_BASE = 12'h070;
  localparam logic [11:0] HUB_PERIOD_MASK = 12'h080;
  localparam logic [11:0] HUB_PERIOD = 12'h084;
  localparam logic [11:0] HUB_PERIOD_STARTED = 12'h088;
  localparam logic [11:0] HUB_PERIOD_SKIPPED = 12'h08C;
  localparam logic [11:0] HUB_REPAIR_BASE = 12'h400;

  localparam logic [31:0] HUB_ID_VALUE = 32'h534E_4F01;

  // FUSE_CTRL commands
  localparam int unsigned FUSE_CMD_PROGRAM = 0;
  localparam int unsigned FUSE_CMD_READBACK = 1;
  localparam int unsigned FUSE_CMD_RELOAD = 2;
  localparam logic [15:0] BUDGET_RESET = 16'hFFFF;
  localparam logic [15:0] QUIESCE_TIMEOUT_RESET = 16'd1024;

  // Interrupt status bits
  localparam int unsigned INT_LINK = 0;
  localparam int unsigned INT_LOCK_FORCED = 1;
  localparam int unsigned INT_WATCHDOG = 2;
  localparam int unsigned INT_FUSE = 3;
  localparam int unsigned INT_RUN_DONE = 4;
  localparam int unsigned INT_RUN_ERROR = 5;
  localparam int unsigned INT_CHAIN = 6;
  localparam int unsigned INT_TRANSP_FAIL = 7;
  localparam int unsigned INT_PERIOD_SKIP = 8;
  localparam int unsigned INT_W = 9;

  // RUN_START in-field bit and the period timer
  localparam int unsigned RUN_START_INFIELD = 8;
  localparam int unsigned PERIOD_W = 24;
  localparam int unsigned PERIOD_UNIT = 1024;

  // Controller window
  localparam logic [11:0] CTRL_STATUS = 12'h000;
  localparam logic [11:0] CTRL_MASK = 12'h004;
  localparam logic [11:0] CTRL_SESSION = 12'h008;
  localparam logic [11:0] CTRL_PAIR_COUNT = 12'h00C;
  localparam logic [11:0] CTRL_PROG_LEN = 12'h010;
  localparam logic [11:0] CTRL_PROG_COMMIT = 12'h014;
  localparam logic [11:0] CTRL_DIAG_STOP = 12'h020;
  localparam logic [11:0] CTRL_DIAG_CTRL = 12'h024;
  localparam logic [11:0] CTRL_RESTART_ELEM = 12'h028;
  localparam logic [11:0] CTRL_RESTART_ADDR = 12'h02C;
  localparam logic [11:0] CTRL_FIFO_COUNT = 12'h040;
  localparam logic [11:0] CTRL_FIFO_POP = 12'h044;
  localparam logic [11:0] CTRL_FIFO_HIGH = 12'h048;
  localparam logic [11:0] CTRL_FAIL_COUNT = 12'h04C;
  localparam logic [11:0] CTRL_OVERFLOW_COUNT = 12'h050;
  localparam logic [11:0] CTRL_POP_COUNT = 12'h054;
  localparam logic [11:0] CTRL_RESUME_POINT = 12'h058;
  localparam logic [11:0] CTRL_RESUME_ADDR = 12'h05C;
  localparam logic [11:0] CTRL_NODE_DROP = 12'h060;
  localparam logic [11:0] CTRL_NODE_STALE = 12'h064;
  localparam logic [11:0] CTRL_NODE_REPLAY = 12'h068;
  localparam logic [11:0] CTRL_SIG_INFO = 12'h06C;
  localparam logic [11:0] CTRL_SIG_PRED_BASE = 12'h070;
  localparam logic [11:0] CTRL_SIG_SEEN_BASE = 12'h090;
  localparam logic [11:0] CTRL_SIG_LAST_INFO = 12'h0AC;
  localparam logic [11:0] CTRL_SIG_LAST_BASE = 12'h0B0;
  localparam logic [11:0] CTRL_PAIR_BASE = 12'h100;
  localparam logic [11:0] CTRL_PROG_BASE = 12'h180;
  localparam logic [11:0] CTRL_RESULT_BASE = 12'h200;
  localparam logic [11:0] CTRL_ALLOC_BASE = 12'h300;
  localparam logic [11:0] CTRL_SIG_EXPECT_BASE = 12'h400;

  // SIG_EXPECT entry k: SIG_WORDS signature words, then the valid word
  localparam int unsigned SIG_EXPECT_STRIDE = 32;
  localparam int unsigned SIG_EXPECT_VALID_WORD = SIG_WORDS;

  // SESSION bits
  localparam int unsigned SESSION_SCRAMBLE = 0;
  localparam int unsigned SESSION_TRANSPARENT = 1;

  // ==========================================================================
  // March program
  // ==========================================================================

  typedef enum logic [1:0] {
    OP_R0 = 2'd0,
    OP_R1 = 2'd1,
    OP_W0 = 2'd2,
    OP_W1 = 2'd3
  } sno_op_e;

  typedef enum logic [1:0] {
    DIR_UP     = 2'd0,
    DIR_DOWN   = 2'd1,
    DIR_EITHER = 2'd2
  } sno_dir_e;

  typedef enum logic [1:0] {
    ELEM_MARCH = 2'd1,
    ELEM_PAUSE = 2'd2
  } sno_elem_kind_e;

  typedef struct packed {
    logic [1:0]            kind;
    logic [1:0]            dir;
    logic                  port_interact;
    logic [REPEAT_W-1:0]   repeat_m1;
    logic [OPIDX_W-1:0]    ops_m1;
    logic [3:0]            reserved;
    sno_op_e [MAX_OPS-1:0] ops;
  } sno_march_word_t;

  typedef struct packed {
    logic [1:0]         kind;
    logic [5:0]         reserved;
    logic [PAUSE_W-1:0] cycles_m1;
  } sno_pause_word_t;

  // A SIGNATURE pair word has bg, intra_k and col_fast zero.
  typedef enum logic [2:0] {
    ALG_USER      = 3'd0,
    ALG_MATS_PLUS = 3'd1,
    ALG_MARCH_CM  = 3'd2,
    ALG_MARCH_SS  = 3'd3,
    ALG_BWE       = 3'd4,
    ALG_SIGNATURE = 3'd5
  } sno_alg_e;

  typedef enum logic [2:0] {
    BG_SOLID       = 3'd0,
    BG_CHECKER     = 3'd1,
    BG_INV_CHECKER = 3'd2,
    BG_ROW_STRIPE  = 3'd3,
    BG_COL_STRIPE  = 3'd4,
    BG_INTRA       = 3'd5
  } sno_bg_e;

  localparam int unsigned INTRA_MAX = 8;

  typedef struct packed {
    logic [17:0] reserved_high;
    logic        main_b;
    logic        col_fast;
    logic [3:0]  intra_k;
    logic        reserved_bg;
    logic [2:0]  bg;
    logic        reserved_alg;
    logic [2:0]  alg;
  } sno_pair_word_t;

  typedef enum logic [1:0] {
    PROG_EMPTY     = 2'd0,
    PROG_COMMITTED = 2'd1,
    PROG_REJECTED  = 2'd2
  } sno_prog_state_e;

  typedef enum logic [2:0] {
    REJECT_NONE       = 3'd0,
    REJECT_LENGTH     = 3'd1,
    REJECT_FIRST      = 3'd2,
    REJECT_READ_VALUE = 3'd3,
    REJECT_WORD       = 3'd4
  } sno_reject_e;

  // First rule of the transparent form a committed program breaks
  typedef enum logic [2:0] {
    TRULE_NONE       = 3'd0,
    TRULE_FIRST      = 3'd1,
    TRULE_READ_FIRST = 3'd2,
    TRULE_INTERACT   = 3'd3,
    TRULE_RESTORE    = 3'd4,
    TRULE_READ_AFTER = 3'd5,
    TRULE_LAST_READS = 3'd6
  } sno_trule_e;

  // Why a session did not start
  typedef enum logic [2:0] {
    REFUSE_NONE       = 3'd0,
    REFUSE_ALGORITHM  = 3'd1,
    REFUSE_BACKGROUND = 3'd2,
    REFUSE_DIAGNOSIS  = 3'd3,
    REFUSE_SIGNATURE  = 3'd4
  } sno_refusal_e;

  // ==========================================================================
  // Data descriptor
  // ==========================================================================

  // Bits a write enables, and the bits a read expects inverted
  typedef enum logic [1:0] {
    WMASK_ALL  = 2'd0,
    WMASK_EVEN = 2'd1,
    WMASK_ODD  = 2'd2
  } sno_wmask_e;

  typedef struct packed {
    sno_bg_e       bg;
    logic [3:0]    intra_k;
    logic          row_parity;
    logic          col_parity;
    logic          invert;
    sno_wmask_e    wmask;
    logic          mirror_en;
    logic          transp;
    logic          origin;
    // CAM operations: valid bit of a test write; pattern of a search; for a
    // search, the key is the word with bit addr inverted (M3 of CAM-ML)
    logic          cam_valid;
    sno_cam_mode_e cam_mode;
    logic          cam_flip;
  } sno_desc_t;

  // Transparent flip mask F of a pair on a collar of the given width: all
  // ones for solid, intra-word pattern k for k = 1 to 8, zero otherwise
  function automatic logic [DATA_W-1:0] flip_mask(sno_bg_e bg, logic [3:0] intra_k,
                                                  logic [WIDTH_W-1:0] width);
    logic [DATA_W-1:0] mask;
    for (int unsigned b = 0; b < DATA_W; b++) begin
      if (b >= int'(width)) mask[b] = 1'b0;
      else if (bg == BG_SOLID) mask[b] = 1'b1;
      else if (bg == BG_INTRA && intra_k >= 4'd1 && intra_k <= 4'(INTRA_MAX))
        mask[b] = ((b >> (int'(intra_k) - 1)) & 1) != 0;
      else mask[b] = 1'b0;
    end
    return mask;
  endfunction

  // ==========================================================================
  // Results and errors
  // ==========================================================================

  typedef enum logic [3:0] {
    ERR_NONE            = 4'd0,
    ERR_ILLEGAL_PROGRAM = 4'd1,
    ERR_BUDGET          = 4'd2,
    ERR_QUIESCE_TIMEOUT = 4'd3,
    ERR_WATCHDOG        = 4'd4,
    ERR_ABORTED         = 4'd5,
    ERR_LINK            = 4'd6,
    ERR_FUSE            = 4'd7,
    ERR_PROGRAM_VERIFY  = 4'd8,
    ERR_OTP_FULL        = 4'd9,
    ERR_CHAIN           = 4'd10,
    ERR_NOT_APPLICABLE  = 4'd11,
    ERR_NOT_TRANSPARENT = 4'd12
  } sno_err_e;

  typedef enum logic [2:0] {
    VERDICT_NONE    = 3'd0,
    VERDICT_PASS    = 3'd1,
    VERDICT_FAIL    = 3'd2,
    VERDICT_ABORTED = 3'd3,
    VERDICT_DENIED  = 3'd4
  } sno_verdict_e;

  typedef enum logic [1:0] {
    BIRA_NONE         = 2'd0,
    BIRA_REPAIRABLE   = 2'd1,
    BIRA_UNREPAIRABLE = 2'd2,
    BIRA_OVERFLOWED   = 2'd3
  } sno_bira_e;

  typedef enum logic [1:0] {
    SPARE_FREE = 2'd0,
    SPARE_USED = 2'd1,
    SPARE_BAD  = 2'd2
  } sno_spare_e;

  typedef struct packed {
    sno_spare_e       state;
    logic [ROW_W-1:0] row;
  } sno_spare_row_t;

  typedef struct packed {
    sno_spare_e       state;
    logic [BIT_W-1:0] io;
  } sno_spare_col_t;

  typedef struct packed {
    sno_bira_e                           status;
    logic                                applied;
    sno_spare_col_t [MAX_SPARE_COLS-1:0] cols;
    sno_spare_row_t [MAX_SPARE_ROWS-1:0] rows;
  } sno_repair_t;

  // Register view of a repair entry, four words
  function automatic logic [31:0] repair_word(sno_repair_t entry, logic [1:0] word);
    logic [31:0] value;
    value = '0;
    unique case (word)
      2'd0:
      value = {
        2'b0, entry.rows[1].state, entry.rows[1].row, 2'b0, entry.rows[0].state, entry.rows[0].row
      };
      2'd1:
      value = {
        2'b0, entry.rows[3].state, entry.rows[3].row, 2'b0, entry.rows[2].state, entry.rows[2].row
      };
      2'd2:
      value = {
        6'b0, entry.cols[1].state, entry.cols[1].io, 6'b0, entry.cols[0].state, entry.cols[0].io
      };
      default: value = {29'b0, entry.status, entry.applied};
    endcase
    return value;
  endfunction

  localparam int unsigned REPAIR_W = $bits(sno_repair_t);
  localparam int unsigned CHAIN_W = REPAIR_W - 2;

  typedef struct packed {
    sno_verdict_e verdict;
    sno_bira_e    bira;
    sno_err_e     error;
    logic         pair_na;
    logic         interact_na;
    logic         diagnostic;
    logic         held;
    logic         transparent;
    logic         readback;
    sno_repair_t  repair;
  } sno_result_t;

  // ==========================================================================
  // Fail record
  // ==========================================================================

  typedef struct packed {
    logic                cam;
    logic                signature;
    logic                intermittent;
    logic                port;
    sno_bg_e             bg;
    logic [PAIR_W-1:0]   pair;
    logic [OPIDX_W-1:0]  op;
    logic [ELEM_W-1:0]   element;
    logic [COLLAR_W-1:0] collar;
    logic [BIT_W-1:0]    bit_count;
    logic [BIT_W-1:0]    last_bit;
    logic [BIT_W-1:0]    first_bit;
    logic [COL_W-1:0]    col;
    logic [ROW_W-1:0]    row;
  } sno_fail_rec_t;

  localparam int unsigned FAIL_REC_W = $bits(sno_fail_rec_t);

  // ==========================================================================
  // Memory-side ports
  // ==========================================================================

  typedef struct packed {
    logic              en;
    logic              we;
    logic [ADDR_W-1:0] addr;
    logic [DATA_W-1:0] wdata;
    logic [DATA_W-1:0] bwe;
  } sno_mem_port_t;

  typedef struct packed {
    logic [MAX_SPARE_ROWS-1:0]            row_en;
    logic [MAX_SPARE_ROWS-1:0][ROW_W-1:0] row_addr;
    logic [MAX_SPARE_COLS-1:0]            col_en;
    logic [MAX_SPARE_COLS-1:0][BIT_W-1:0] col_io;
  } sno_red_t;

  // RAM and ROM macro port. A ROM collar drives en and addr of port a only.
  typedef struct packed {
    sno_mem_port_t a;
    sno_mem_port_t b;
    sno_red_t      red;
  } sno_mem_req_t;

  typedef struct packed {
    logic [DATA_W-1:0] rdata_a;
    logic [DATA_W-1:0] rdata_b;
  } sno_mem_rsp_t;

  typedef struct packed {
    logic              req;
    logic              we;
    logic [ADDR_W-1:0] addr;
    logic [DATA_W-1:0] wdata;
    logic [DATA_W-1:0] bwe;
  } sno_fn_port_t;

  typedef struct packed {
    sno_fn_port_t a;
    sno_fn_port_t b;
  } sno_fn_req_t;

  typedef struct packed {
    logic              gnt_a;
    logic              gnt_b;
    logic [DATA_W-1:0] rdata_a;
    logic [DATA_W-1:0] rdata_b;
  } sno_fn_rsp_t;

  // CAM macro: write port (entry, word, valid bit; whole-entry writes) and
  // search port (key). The same fields serve the functional request, where
  // we and se are the write and search requests.
  typedef struct packed {
    logic                  we;
    logic [CAM_ADDR_W-1:0] entry;
    logic [DATA_W-1:0]     word;
    logic                  valid;
    logic                  se;
    logic [DATA_W-1:0]     key;
  } sno_cam_req_t;

  // Search outputs, SL cycles after the search: match lines, lowest matching
  // entry (zero without a hit), hit and multi-hit
  typedef struct packed {
    logic [MAX_CAM_ENTRIES-1:0] match;
    logic [CAM_ADDR_W-1:0]      addr;
    logic                       hit;
    logic                       multi;
  } sno_cam_rsp_t;

  // Functional response of a CAM collar: grants and the macro's search outputs
  typedef struct packed {
    logic         write_gnt;
    logic         search_gnt;
    sno_cam_rsp_t search;
  } sno_cam_fn_rsp_t;

  // ==========================================================================
  // Test bus
  // ==========================================================================

  typedef struct packed {
    logic              en;
    logic              we;
    logic [ADDR_W-1:0] addr;
    sno_desc_t         desc;
  } sno_tbus_op_t;

  typedef struct packed {
    logic                own;
    logic [COLLAR_W-1:0] collar;
    logic                main_b;
    sno_tbus_op_t        op;
    sno_tbus_op_t        pair;
    logic                repair_we;
    sno_repair_t         repair;
  } sno_tbus_req_t;

  typedef struct packed {
    logic               own_gnt;
    logic               rvalid;
    logic [DATA_W-1:0]  rdata;
    logic [CHAIN_W-1:0] repair;
  } sno_tbus_rsp_t;

  // ==========================================================================
  // Hub to controller sideband
  // ==========================================================================

  typedef enum logic [2:0] {
    SB_START        = 3'd0,
    SB_ABORT        = 3'd1,
    SB_GRANT        = 3'd2,
    SB_DENY         = 3'd3,
    SB_PAUSE        = 3'd4,
    SB_RESUME       = 3'd5,
    SB_ABORT_COLLAR = 3'd6
  } sno_sb_down_e;

  typedef struct packed {
    logic                valid;
    sno_sb_down_e        kind;
    logic                infield;
    logic [COLLAR_W-1:0] collar;
    sno_err_e            reason;
    sno_repair_t         repair;
  } sno_sb_down_t;

  typedef enum logic [1:0] {
    SB_ADMIT  = 2'd0,
    SB_RESULT = 2'd1,
    SB_DONE   = 2'd2
  } sno_sb_up_e;

  typedef struct packed {
    logic                valid;
    sno_sb_up_e          kind;
    logic [COLLAR_W-1:0] collar;
    sno_result_t         result;
  } sno_sb_up_t;

  // ==========================================================================
  // Ring
  // ==========================================================================

  typedef struct packed {
    logic              valid;
    logic              sop;
    logic              eop;
    logic [FLIT_W-1:0] data;
  } sno_flit_t;

  typedef enum logic [2:0] {
    PKT_READ  = 3'd1,
    PKT_WRITE = 3'd2,
    PKT_RESP  = 3'd3
  } sno_pkt_type_e;

  typedef struct packed {
    logic [2:0]        ptype;
    logic [CTRL_W-1:0] node;
    logic [SEQ_W-1:0]  seq;
    logic [LEN_W-1:0]  len;
    logic [2:0]        reserved;
  } sno_pkt_hdr_t;

  localparam logic [LEN_W-1:0] LEN_READ = 3'd1;
  localparam logic [LEN_W-1:0] LEN_WRITE = 3'd3;
  localparam logic [LEN_W-1:0] LEN_RESP = 3'd3;

  function automatic logic [15:0] crc16_flit(logic [15:0] crc, logic [15:0] data);
    logic [15:0] next;
    next = crc;
    for (int i = 15; i >= 0; i--) begin
      if (next[15] ^ data[i]) next = {next[14:0], 1'b0} ^ CRC_POLY;
      else next = {next[14:0], 1'b0};
    end
    return next;
  endfunction

  typedef struct packed {
    logic [CTRL_W-1:0]     node;
    logic [11:0]           offset;
    logic                  write;
    logic [REG_DATA_W-1:0] wdata;
  } sno_net_req_t;

  typedef struct packed {
    logic [11:0]           offset;
    logic                  write;
    logic [REG_DATA_W-1:0] wdata;
  } sno_reg_req_t;

  // A node waits at most this long for its controller's register answer
  localparam int unsigned REG_RSP_MAX = 32;

  // ==========================================================================
  // Issued operation
  // ==========================================================================

  // Pass of a transparent pair, or NORMAL outside a transparent session
  typedef enum logic [1:0] {
    PASS_NORMAL  = 2'd0,
    PASS_PREDICT = 2'd1,
    PASS_TEST    = 2'd2,
    PASS_RESTORE = 2'd3
  } sno_pass_e;

  typedef struct packed {
    logic               valid;
    logic               we;
    logic [ADDR_W-1:0]  addr;
    logic [ROW_W-1:0]   row;
    logic [COL_W-1:0]   col;
    sno_desc_t          desc;
    logic               pair_en;
    logic [ADDR_W-1:0]  pair_addr;
    sno_desc_t          pair_desc;
    logic               main_b;
    logic [ELEM_W-1:0]  element;
    logic [OPIDX_W-1:0] op;
    logic [PAIR_W-1:0]  pair;
    sno_bg_e            bg;
    logic               last;
    sno_pass_e          pass;
    logic               pass_first;
    logic               pass_last;
    logic               signature;
  } sno_seq_op_t;

  // ==========================================================================
  // OTP word interface
  // ==========================================================================

  typedef struct packed {
    logic                  req;
    logic                  prog;
    logic [OTP_ADDR_W-1:0] addr;
    logic [OTP_DATA_W-1:0] wdata;
  } sno_otp_req_t;

  typedef struct packed {
    logic                  ack;
    logic [OTP_DATA_W-1:0] rdata;
  } sno_otp_rsp_t;

endpackage
