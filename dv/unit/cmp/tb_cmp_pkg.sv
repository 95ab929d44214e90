// ============================================================================
// tb_cmp_pkg.sv : comparator reference FIFO and signature models
// ============================================================================

package tb_cmp_pkg;

  import sno_pkg::*;
  import tb_sno_ref_pkg::*;

  // ==========================================================================
  // Fail FIFO and counters
  // ==========================================================================

  // A pop in the cycle of a fail is served first.
  class fifo_model;
    sno_fail_rec_t records[$];
    int unsigned fails;
    int unsigned overflows;
    int unsigned pops;

    function void clear();
      records.delete();
      fails     = 0;
      overflows = 0;
      pops      = 0;
    endfunction

    function bit step(bit pop, bit fail, sno_fail_rec_t rec, output sno_fail_rec_t popped);
      bit hit;
      popped = '0;
      hit    = pop && records.size() != 0;
      if (hit) begin
        popped = records.pop_front();
        pops++;
      end
      if (fail) begin
        fails++;
        if (records.size() < FIFO_DEPTH) records.push_back(rec);
        else overflows++;
      end
      return hit;
    endfunction
  endclass

  // ==========================================================================
  // Transparent flip mask and signature
  // ==========================================================================

  // Flip mask F: every bit for solid, bit k-1 of the bit index for
  // intra-word k, nothing at or above the width
  function automatic word_t transp_flip(sno_bg_e bg, int unsigned intra_k, int unsigned width);
    word_t mask;
    mask = '0;
    for (int unsigned b = 0; b < width; b++) begin
      if (bg == BG_SOLID) mask[b] = 1'b1;
      else if (bg == BG_INTRA && intra_k >= 1 && intra_k <= 8) mask[b] = b[intra_k-1];
    end
    return mask;
  endfunction

  // Primitive polynomials of the signature table, as exponents below x^M
  function automatic word_t polynomial(int unsigned m);
    int unsigned exponents[4];
    word_t       word;
    case (m)
      32:      exponents = '{22, 2, 1, 0};
      48:      exponents = '{28, 3, 1, 0};
      64:      exponents = '{11, 2, 1, 0};
      80:      exponents = '{54, 2, 1, 0};
      96:      exponents = '{19, 2, 1, 0};
      112:     exponents = '{63, 2, 1, 0};
      128:     exponents = '{7, 2, 1, 0};
      144:     exponents = '{11, 2, 1, 0};
      default: $fatal(1, "tb_cmp_pkg: no polynomial for M %0d", m);
    endcase
    word = '0;
    foreach (exponents[term]) word[exponents[term]] = 1'b1;
    return word;
  endfunction

  // S' = ((S << 1) mod 2^M) XOR (S[M-1] ? P : 0) XOR D
  function automatic word_t misr_next(word_t state, word_t data, int unsigned m);
    word_t next;
    next = (state << 1) & width_mask(m);
    if (state[m-1]) next ^= polynomial(m);
    return next ^ data;
  endfunction

endpackage
