// ============================================================================
// tb_sno_ref_pkg.sv : reference data words for the collar and comparator
// ============================================================================

package tb_sno_ref_pkg;

  import sno_pkg::*;

  typedef logic [DATA_W-1:0] word_t;

  function automatic word_t width_mask(int unsigned width);
    word_t mask;
    mask = '0;
    for (int unsigned bit_index = 0; bit_index < width; bit_index++) mask[bit_index] = 1'b1;
    return mask;
  endfunction

  // Mask pattern M of a write mask, below the width
  function automatic word_t mask_pattern(sno_wmask_e wmask, int unsigned width);
    word_t mask;
    mask = '0;
    for (int unsigned bit_index = 0; bit_index < width; bit_index++) begin
      case (wmask)
        WMASK_EVEN: mask[bit_index] = !bit_index[0];
        WMASK_ODD:  mask[bit_index] = bit_index[0];
        default:    mask[bit_index] = 1'b1;
      endcase
    end
    return mask;
  endfunction

  // Background of the Backgrounds table, from the physical row r and mux
  // position c, with the physical column worked out bit by bit.
  function automatic word_t background(sno_bg_e bg, int unsigned intra_k, int unsigned row,
                                       int unsigned position, bit invert, bit scramble,
                                       sno_collar_cfg_t geom);
    word_t       word;
    int unsigned mux;
    int unsigned column;
    bit          p;
    bit          q;
    bit          value;
    mux  = int'(geom.mux);
    q    = row[0];
    word = '0;
    for (int unsigned b = 0; b < int'(geom.width); b++) begin
      if (geom.mirror && scramble && b < int'(geom.width) / 2)
        column = b * mux + (mux - 1 - position);
      else column = b * mux + position;
      p = column[0];
      case (bg)
        BG_SOLID:       value = 1'b0;
        BG_CHECKER:     value = q ^ p;
        BG_INV_CHECKER: value = !(q ^ p);
        BG_ROW_STRIPE:  value = q;
        BG_COL_STRIPE:  value = p;
        BG_INTRA:       value = (intra_k == 0) ? 1'b0 : b[intra_k-1];
        default:        value = 1'b0;
      endcase
      word[b] = value ^ invert;
    end
    return word;
  endfunction

  // Transparent flip mask F: every bit for solid, bit k-1 of the bit index for
  // intra-word k from 1 to 8, and zero for any other background
  function automatic word_t flip_word(sno_bg_e bg, int unsigned intra_k, int unsigned width);
    word_t word;
    word = '0;
    for (int unsigned b = 0; b < width; b++) begin
      if (bg == BG_SOLID) word[b] = 1'b1;
      else if (bg == BG_INTRA && intra_k >= 1 && intra_k <= 8) word[b] = b[intra_k-1];
    end
    return word;
  endfunction

  function automatic sno_desc_t descriptor(sno_bg_e bg, int unsigned intra_k, int unsigned row,
                                           int unsigned position, bit invert, bit scramble,
                                           sno_wmask_e wmask = WMASK_ALL, bit transp = 1'b0,
                                           bit origin = 1'b0);
    sno_desc_t desc;
    desc            = '0;
    desc.bg         = bg;
    desc.intra_k    = 4'(intra_k);
    desc.row_parity = row[0];
    desc.col_parity = position[0];
    desc.invert     = invert;
    desc.wmask      = wmask;
    desc.mirror_en  = scramble;
    desc.transp     = transp;
    desc.origin     = origin;
    return desc;
  endfunction

  // A random descriptor with the row and position it stands for. Drawn with
  // $urandom, because one is needed per operation.
  class pattern;
    bit [ 2:0] bg_code;
    bit [ 3:0] intra_k;
    bit        invert;
    bit        scramble;
    bit [11:0] row;
    bit [ 3:0] position;
    bit [ 1:0] wmask_code;
    bit        transp;
    bit        origin;

    function void draw(sno_collar_cfg_t geom);
      bg_code  = 3'($urandom_range(0, 5));
      intra_k  = 4'($urandom_range(0, INTRA_MAX));
      invert   = 1'($urandom);
      scramble = 1'($urandom);
      row      = 12'($urandom);
      position = 4'($urandom_range(0, int'(geom.mux) - 1));
      case ($urandom_range(0, 3))
        0:       wmask_code = 2'(WMASK_EVEN);
        1:       wmask_code = 2'(WMASK_ODD);
        default: wmask_code = 2'(WMASK_ALL);
      endcase
      transp = 1'b0;
      origin = 1'b0;
    endfunction

    // Solid or intra-word 1 to 8, with the row, position and mirroring left
    // random because a transparent pattern must not depend on them
    function void draw_transparent(sno_collar_cfg_t geom, bit origin_op);
      bg_code    = ($urandom_range(0, 8) == 0) ? 3'(BG_SOLID) : 3'(BG_INTRA);
      intra_k    = 4'($urandom_range(1, INTRA_MAX));
      invert     = 1'($urandom);
      scramble   = 1'($urandom);
      row        = 12'($urandom);
      position   = 4'($urandom_range(0, int'(geom.mux) - 1));
      wmask_code = 2'(WMASK_ALL);
      transp     = 1'b1;
      origin     = origin_op;
    endfunction

    function sno_wmask_e wmask();
      return sno_wmask_e'(wmask_code);
    endfunction

    function sno_bg_e bg();
      return sno_bg_e'(bg_code);
    endfunction

    function sno_desc_t desc();
      return descriptor(bg(), intra_k, row, position, invert, scramble, wmask(), transp, origin);
    endfunction

    // Write data, inverted in every bit for w1. A transparent pattern is
    // F when flipped and zero otherwise.
    function word_t word(sno_collar_cfg_t geom);
      if (transp) return invert ? flip_word(bg(), intra_k, int'(geom.width)) : '0;
      return background(bg(), intra_k, row, position, invert, scramble, geom);
    endfunction

    function word_t enables(sno_collar_cfg_t geom);
      if (transp) return width_mask(int'(geom.width));
      return mask_pattern(wmask(), int'(geom.width));
    endfunction

    // Read expectation, inverted only where M is set
    function word_t expected(sno_collar_cfg_t geom);
      word_t plain;
      if (transp) return word(geom);
      plain = background(bg(), intra_k, row, position, 1'b0, scramble, geom);
      return invert ? plain ^ enables(geom) : plain;
    endfunction
  endclass

  // ==========================================================================
  // Sweep build
  // ==========================================================================

  localparam int unsigned SWEEP_LATENCIES = 3;
  localparam int unsigned SWEEP_WIDTH_COUNT = 4;
  localparam int unsigned SWEEP_WIDTHS[SWEEP_WIDTH_COUNT] = '{8, 9, 72, 144};
  localparam int unsigned SWEEP_PER_CTRL = SWEEP_LATENCIES * SWEEP_WIDTH_COUNT;
  localparam int unsigned SWEEP_COLLARS = 3 * SWEEP_PER_CTRL;

  // Controller c holds collars of port type c. Its collar
  // SWEEP_WIDTH_COUNT * l + w has read latency l + 1 and width
  // SWEEP_WIDTHS[w], and depth, mux and mirroring vary along.
  function automatic sno_cfg_t sweep_cfg();
    sno_cfg_t        cfg;
    sno_collar_cfg_t entry;
    int unsigned     index;
    int unsigned     depth;
    int unsigned     mux;
    for (int i = 0; i < int'(MAX_COLLARS); i++) cfg.collar[i] = '0;
    cfg.num_ctrl         = 4'd3;
    cfg.collars_per_ctrl = 5'(SWEEP_PER_CTRL);
    cfg.ring_stages      = 2'd1;
    cfg.spare_rows       = 3'(MAX_SPARE_ROWS);
    cfg.spare_cols       = 2'(MAX_SPARE_COLS);
    cfg.fail_list        = 5'(2 * MAX_SPARE_ROWS * MAX_SPARE_COLS);
    for (int c = 0; c < 3; c++) begin
      for (int l = 0; l < int'(SWEEP_LATENCIES); l++) begin
        for (int w = 0; w < int'(SWEEP_WIDTH_COUNT); w++) begin
          index = c * SWEEP_PER_CTRL + l * SWEEP_WIDTH_COUNT + w;
          depth = 64 << ((l + w) % 3);
          mux   = 4 << ((c + w) % 3);
          entry = collar_entry(sno_port_type_e'(c), depth, SWEEP_WIDTHS[w], l + 1, mux,
                               ((l + w) % 2 == 0) ? perm_swap(0, 1) : perm_identity(),
                               1'((c + l + w) % 2), 1);
          cfg.collar[index] = entry;
        end
      end
    end
    return cfg;
  endfunction

  localparam sno_cfg_t SWEEP_CFG = sweep_cfg();

  // ==========================================================================
  // ROM build
  // ==========================================================================

  // Every ROM macro of the bench holds the first words of one image, cut to
  // its width. The path is taken from the repository root.
  localparam string ROM_IMAGE = "dv/tests/cases/rom_collar_unit.hex";
  localparam int unsigned ROM_IMAGE_WORDS = 1536;

  typedef word_t rom_image_t[ROM_IMAGE_WORDS];

  // A word left unknown means the image was not found or was cut short.
  function automatic int load_rom_image(output rom_image_t image);
    int unknown;
    foreach (image[index]) image[index] = 'x;
    $readmemh(ROM_IMAGE, image);
    unknown = 0;
    foreach (image[index]) unknown += int'($isunknown(image[index]));
    return unknown;
  endfunction

  // One controller: ROMs at RL 1 to 3 over widths 8, 9, 72 and 144, and one
  // single-port collar, because a build needs a repair chain stage
  localparam int unsigned ROM_COLLARS = 5;

  function automatic sno_cfg_t rom_cfg();
    sno_cfg_t cfg;
    for (int i = 0; i < int'(MAX_COLLARS); i++) cfg.collar[i] = '0;
    cfg.num_ctrl         = 4'd1;
    cfg.collars_per_ctrl = 5'(ROM_COLLARS);
    cfg.ring_stages      = 2'd1;
    cfg.spare_rows       = 3'd2;
    cfg.spare_cols       = 2'd1;
    cfg.fail_list        = 5'd4;
    cfg.collar[0]        = collar_entry(PORT_ROM, 64, 8, 1, 4, perm_identity(), 1'b0, 1);
    cfg.collar[1]        = collar_entry(PORT_ROM, 256, 144, 2, 16, perm_swap(0, 1), 1'b1, 4);
    cfg.collar[2]        = collar_entry(PORT_ROM, 1536, 9, 3, 8, perm_swap(0, 5), 1'b1, 2);
    cfg.collar[3]        = collar_entry(PORT_ROM, 384, 72, 2, 4, perm_identity(), 1'b0, 3);
    cfg.collar[4]        = collar_entry(PORT_SP, 64, 8, 1, 4, perm_swap(0, 1), 1'b1, 1);
    return cfg;
  endfunction

  localparam sno_cfg_t ROM_CFG = rom_cfg();

endpackage
