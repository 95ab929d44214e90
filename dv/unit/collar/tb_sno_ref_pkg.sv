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

  function automatic sno_desc_t descriptor(sno_bg_e bg, int unsigned intra_k, int unsigned row,
                                           int unsigned position, bit invert, bit scramble);
    sno_desc_t desc;
    desc.bg         = bg;
    desc.intra_k    = 4'(intra_k);
    desc.row_parity = row[0];
    desc.col_parity = position[0];
    desc.invert     = invert;
    desc.mirror_en  = scramble;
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

    function void draw(sno_collar_cfg_t geom);
      bg_code  = 3'($urandom_range(0, 5));
      intra_k  = 4'($urandom_range(0, INTRA_MAX));
      invert   = 1'($urandom);
      scramble = 1'($urandom);
      row      = 12'($urandom);
      position = 4'($urandom_range(0, int'(geom.mux) - 1));
    endfunction

    function sno_bg_e bg();
      return sno_bg_e'(bg_code);
    endfunction

    function sno_desc_t desc();
      return descriptor(bg(), intra_k, row, position, invert, scramble);
    endfunction

    function word_t word(sno_collar_cfg_t geom);
      return background(bg(), intra_k, row, position, invert, scramble, geom);
    endfunction
  endclass

endpackage
