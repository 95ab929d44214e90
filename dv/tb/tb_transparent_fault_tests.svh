// ============================================================================
// tb_transparent_fault_tests.svh : faults in transparent sessions
// ============================================================================

// ============================================================================
// Tests: faults
// ============================================================================

// Every fault class on two or more collars
class test_transparent_fault_classes extends tb_env;
  virtual task body();
    session_cfg    sessions [$];
    session_cfg    session;
    pair_cfg_t     pairs    [2][$];
    int unsigned   picks    [4][$];
    fault_kind_e   planted  [MAX_COLLARS];
    fault_kind_e   kind;
    fault_desc_t   desc;
    macro_geometry geo;
    collar_track   track;
    word_t         flips;
    string         caught;
    int unsigned   gidx;
    int unsigned   slot;
    int unsigned   runs     [FAULT_INTERMITTENT+1];
    int unsigned   detected [FAULT_INTERMITTENT+1];
    int unsigned   bit_index;
    bit            theory;
    picks[0] = '{3, 6, 8, 14, 15};
    picks[1] = '{4, 6, 9, 11, 15};
    picks[2] = '{2, 5, 6, 9, 14};
    picks[3] = '{2, 6, 10, 11, 14};
    pairs[0] = '{make_pair(ALG_MATS_PLUS), make_pair(ALG_MARCH_CM, BG_SOLID, 1'b1),
                 intra_pair(ALG_MARCH_SS, 1), intra_pair(ALG_MARCH_CM, 2)};
    pairs[1] = '{make_pair(ALG_MARCH_CM, BG_SOLID, 1'b0, 1'b1), intra_pair(ALG_MATS_PLUS, 3, 1'b1),
                 make_pair(ALG_MARCH_SS), make_pair(ALG_MATS_PLUS)};
    foreach (runs[i]) begin
      runs[i]     = 0;
      detected[i] = 0;
    end
    apb_regs.lock(8'h0F);

    for (int round = 0; round < 2; round++) begin
      sessions.delete();
      slot = 0;
      for (int c = 0; c < NUM_CTRL && c < 4; c++) begin
        session             = new(c);
        session.mask        = '0;
        session.pairs       = pairs[round];
        session.scramble    = 1'($urandom_range(1));
        session.transparent = 1'b1;
        for (int i = 0; i < picks[c].size(); i++) begin
          gidx = sb.gidx_of(c, picks[c][i]);
          session.mask[picks[c][i]] = 1'b1;
          sb.collars[gidx].mem.clear_faults();
          sb.collars[gidx].mem.randomize_contents();
          planted[gidx] = fault_kind_e'((slot + 7 * round) % (int'(FAULT_INTERMITTENT) + 1));
          sb.collars[gidx].mem.add_fault(random_fault(sb.collars[gidx].geo, planted[gidx]));
          slot++;
        end
        sessions.push_back(session);
      end
      run_sessions(apb_regs, sessions, 1500000);

      foreach (sessions[s]) begin
        check_results(apb_regs, sessions[s]);
        check_mismatch_verdicts(sessions[s]);
        check_signature_records(apb_regs, sessions[s]);
        for (int k = 0; k < PER_CTRL; k++) begin
          if (!sessions[s].mask[k]) continue;
          gidx  = sb.gidx_of(sessions[s].ctrl, k);
          track = sb.collars[gidx];
          geo   = track.geo;
          desc  = track.mem.fault_list[0];
          if (track.tp == null) continue;
          caught = "";
          foreach (sessions[s].pairs[p]) caught = {caught, track.tp.mismatched[p] ? "1" : "0"};
          runs[planted[gidx]]++;
          if (track.result.verdict == VERDICT_FAIL) detected[planted[gidx]]++;
          $display("INFO: round %0d collar %0d.%0d %s at row %0d column %0d: pairs caught %s, verdict %s",
                   round, sessions[s].ctrl, k, planted[gidx].name(), desc.row, desc.column, caught,
                   track.result.verdict.name());

          // Stuck-at and transition cells against the flip masks
          if (planted[gidx] inside {FAULT_SA0, FAULT_SA1, FAULT_TF_UP, FAULT_TF_DOWN}) begin
            bit_index = fault_bit(geo, desc);
            foreach (sessions[s].pairs[p]) begin
              flips  = flip_mask(sessions[s].pairs[p].bg, 4'(sessions[s].pairs[p].intra_k),
                                 WIDTH_W'(geo.width));
              theory = plan_applies(geo, sessions[s].pairs[p]) && flips[bit_index];
              tb_check(track.tp.mismatched[p] == theory,
                       $sformatf("collar %0d.%0d %s on IO %0d: pair %0d mismatch %0d, the flip mask gives %0d",
                                 sessions[s].ctrl, k, planted[gidx].name(), bit_index, p,
                                 track.tp.mismatched[p], theory));
            end
          end
          track.mem.clear_faults();
        end
      end
    end
    foreach (runs[i]) begin
      kind = fault_kind_e'(i);
      $display("MEASURE: %s: %0d of %0d transparent runs FAIL", kind.name(), detected[i], runs[i]);
      tb_check(runs[i] >= 2, $sformatf("%s planted on %0d collars", kind.name(), runs[i]));
    end
  endtask
endclass

// More signature fails than the FIFO holds
class test_transparent_fault_overflow extends tb_env;
  virtual task body();
    session_cfg    session;
    session_cfg    sessions [$];
    pair_cfg_t     pairs [$];
    macro_geometry geo;
    word_t         flips;
    int unsigned   locals[3];
    int unsigned   gidx;
    int unsigned   addr;
    int unsigned   expected;
    int unsigned   total;
    bit            theory;
    locals = '{5, 11, 14};
    pairs  = '{make_pair(ALG_MATS_PLUS), make_pair(ALG_MATS_PLUS, BG_SOLID, 1'b1),
               make_pair(ALG_MARCH_CM), intra_pair(ALG_MATS_PLUS, 1), intra_pair(ALG_MATS_PLUS, 2),
               intra_pair(ALG_MATS_PLUS, 3), intra_pair(ALG_MATS_PLUS, 4),
               intra_pair(ALG_MATS_PLUS, 5), make_pair(ALG_MATS_PLUS, BG_SOLID, 1'b0, 1'b1),
               make_pair(ALG_MARCH_SS), make_pair(ALG_MATS_PLUS),
               make_pair(ALG_MATS_PLUS, BG_SOLID, 1'b1), intra_pair(ALG_MARCH_CM, 1),
               make_pair(ALG_MATS_PLUS), intra_pair(ALG_MATS_PLUS, 1, 1'b1), make_pair(ALG_MARCH_CM)};
    apb_regs.lock(8'h04);
    session             = new(2);
    session.mask        = '0;
    session.pairs       = pairs;
    session.transparent = 1'b1;

    // Stuck cells on IO 5 and IO 2, so the intra-word pairs catch one or the other.
    // Both cells are in one word. In two words they could cancel in the MISR, which
    // moves an error up one bit per read, so an IO 2 error three reads ahead of an
    // IO 5 error leaves the signature unchanged.
    expected = 0;
    foreach (locals[i]) begin
      gidx = sb.gidx_of(2, locals[i]);
      geo  = sb.collars[gidx].geo;
      session.mask[locals[i]] = 1'b1;
      sb.collars[gidx].mem.randomize_contents();
      sb.collars[gidx].mem.clear_faults();
      addr = $urandom_range(geo.depth - 1);
      sb.collars[gidx].mem.add_fault(stuck_cell(geo, addr, 5, 1'b1));
      sb.collars[gidx].mem.add_fault(stuck_cell(geo, addr, 2, 1'b0));
      foreach (pairs[p]) begin
        flips     = flip_mask(pairs[p].bg, 4'(pairs[p].intra_k), WIDTH_W'(geo.width));
        expected += plan_applies(geo, pairs[p]) && (flips[5] || flips[2]);
      end
    end
    tb_check(expected > FIFO_DEPTH, $sformatf("only %0d pairs can mismatch", expected));

    sessions = '{session};
    run_sessions(apb_regs, sessions, 1000000);
    check_results(apb_regs, session);
    check_mismatch_verdicts(session);
    total = 0;
    foreach (locals[i]) begin
      gidx = sb.gidx_of(2, locals[i]);
      geo  = sb.collars[gidx].geo;
      if (sb.collars[gidx].tp == null) continue;
      foreach (pairs[p]) begin
        flips  = flip_mask(pairs[p].bg, 4'(pairs[p].intra_k), WIDTH_W'(geo.width));
        theory = plan_applies(geo, pairs[p]) && (flips[5] || flips[2]);
        total += sb.collars[gidx].tp.mismatched[p];
        tb_check(sb.collars[gidx].tp.mismatched[p] == theory,
                 $sformatf("collar 2.%0d pair %0d: mismatch %0d, the stuck IOs give %0d", locals[i], p,
                           sb.collars[gidx].tp.mismatched[p], theory));
      end
      sb.collars[gidx].mem.clear_faults();
    end
    $display("MEASURE: %0d mismatching pairs on controller 2, %0d expected", total, expected);
    check_signature_records(apb_regs, session);
  endtask
endclass

// A cell that cannot fall from 1 to 0 fails whatever it holds at the grant.
// Held at 1 it keeps its word, and held at 0 it is left at 1.
class test_transparent_falling_transition extends tb_env;
  virtual task body();
    session_cfg    session;
    session_cfg    sessions [$];
    macro_geometry geo;
    fault_desc_t   desc;
    word_t         word;
    string         name;
    int unsigned   ctrls  [4];
    int unsigned   locals [4];
    int unsigned   gidx;
    int unsigned   addr;
    int unsigned   bit_index;
    ctrls  = '{0, 2, 0, 3};
    locals = '{6, 2, 14, 11};
    apb_regs.lock(8'h0F);
    foreach (ctrls[i]) begin
      for (int value = 1; value >= 0; value--) begin
        gidx = sb.gidx_of(ctrls[i], locals[i]);
        geo  = sb.collars[gidx].geo;
        name = $sformatf("collar %0d.%0d with the cell at %0d", ctrls[i], locals[i], value);
        sb.collars[gidx].mem.clear_faults();
        sb.collars[gidx].mem.randomize_contents();
        desc = fault_at(FAULT_TF_DOWN, $urandom_range(geo.rows - 1),
                        $urandom_range(geo.width * geo.mux - 1));
        geo.cell_of(desc.row, desc.column, addr, bit_index);
        sb.collars[gidx].mem.set_main_bit(addr, bit_index, 1'(value));
        sb.collars[gidx].mem.add_fault(desc);
        session = one_transparent(ctrls[i], locals[i], '{make_pair(ALG_MATS_PLUS)});
        probe_collar(ctrls[i], locals[i]);
        sessions = '{session};
        run_sessions(apb_regs, sessions, 200000);
        probe_enable = 1'b0;
        check_results(apb_regs, session);
        tb_check(sb.collars[gidx].result_seen && sb.collars[gidx].result.verdict == VERDICT_FAIL,
                 $sformatf("%s: verdict %s, expected FAIL", name, sb.collars[gidx].result.verdict.name()));
        tb_check(sb.collars[gidx].tp != null && sb.collars[gidx].tp.mismatched[0],
                 $sformatf("%s: the model has no signature mismatch", name));
        check_signature_records(apb_regs, session);

        // Content after the run
        foreach (probe_content[a]) begin
          word = probe_content[a];
          if (a == addr) word[bit_index] = 1'b1;
          tb_check(sb.collars[gidx].mem.peek(a) == word,
                   $sformatf("%s: word %0d is %h after the run, expected %h", name, a,
                             sb.collars[gidx].mem.peek(a), word));
        end
        sb.collars[gidx].mem.clear_faults();
      end
    end
  endtask
endclass

// ============================================================================
// Tests: credited classes
// ============================================================================

// MATS+ on solid pairs: stuck-at and transition faults from either value
class test_transparent_fault_mats extends tb_env;
  virtual task body();
    planted_t planted [$];
    planted = {planted, cell_faults(0, 6, 12, 15, 3)};
    planted.push_back(plant("TF up from 0", FAULT_TF_UP, 0, 2, MIDDLE, 2, 1'b0));
    planted.push_back(plant("TF down from 1", FAULT_TF_DOWN, 0, 14, 0, 4, 1'b1));
    run_planted(planted, solid_pairs(ALG_MATS_PLUS), 400000);
  endtask
endclass

// March C-: cell faults, inversion and state coupling and the decoder faults
// on solid pairs, the decoder faults alone on intra-word pairs
class test_transparent_fault_march_cm extends tb_env;
  virtual task body();
    planted_t planted [$];
    planted = {planted, cell_faults(0, 6, 12, 15, 3)};
    planted.push_back(plant("CFin falling, aggressor after the victim", FAULT_CFIN, 0, 2, MIDDLE,
                            1, 1'b0, 1'b1, MIDDLE + 3, 1, 1'b1, 1'b0));
    planted.push_back(plant("CFin rising inside the word", FAULT_CFIN, 0, 14, MIDDLE, 1, 1'b1, 1'b1,
                            MIDDLE, 2, 1'b0, 1'b1));
    planted.push_back(plant("CFst aggressor 1 forces 0, aggressor before the victim", FAULT_CFST,
                            0, 13, MIDDLE, 4, 1'b1, 1'b1, MIDDLE - 5, 4, 1'b1, 1'b1, 1'b0));
    planted = {planted, decoder_faults(0, 8, 9, 10, 7)};
    run_planted(planted, solid_pairs(ALG_MARCH_CM), 800000);

    planted.delete();
    planted = {planted, decoder_faults(2, 5, 6, 14, 11)};
    run_planted(planted, '{intra_pair(ALG_MARCH_CM, 1), intra_pair(ALG_MARCH_CM, 2, 1'b1)},
                400000);
  endtask
endclass

// March SS: every class of March C- plus idempotent coupling and the read-
// and write-destructive faults on solid pairs, the decoder and read-
// destructive faults on intra-word pairs
class test_transparent_fault_march_ss extends tb_env;
  virtual task body();
    planted_t planted [$];
    planted = {planted, cell_faults(0, 6, 12, 15, 3)};
    planted.push_back(plant("CFin falling, aggressor after the victim", FAULT_CFIN, 0, 2, MIDDLE,
                            1, 1'b0, 1'b1, MIDDLE + 3, 1, 1'b1, 1'b0));
    planted.push_back(plant("CFin rising inside the word", FAULT_CFIN, 0, 14, MIDDLE, 1, 1'b1, 1'b1,
                            MIDDLE, 2, 1'b0, 1'b1));
    planted.push_back(plant("CFst aggressor 1 forces 0, aggressor before the victim", FAULT_CFST,
                            0, 13, MIDDLE, 4, 1'b1, 1'b1, MIDDLE - 5, 4, 1'b1, 1'b1, 1'b0));

    // The victim holds 0 and the rising aggressor forces 1. In the row-fast
    // pair the ascending elements find it at 1 and only the descending ones
    // sensitize it.
    planted.push_back(plant("CFid rising forces 1, aggressor after the victim", FAULT_CFID, 0, 8,
                            MIDDLE, 2, 1'b0, 1'b1, MIDDLE + 2, 7, 1'b0, 1'b1, 1'b1));
    planted = {planted, decoder_faults(3, 14, 6, 7, 11)};
    planted.push_back(plant("RDF", FAULT_RDF, 3, 10, MIDDLE, 9, 1'b1));
    planted.push_back(plant("DRDF", FAULT_DRDF, 3, 2, 1, 4, 1'b0));
    planted.push_back(plant("WDF of the found value", FAULT_WDF, 3, 3, MIDDLE - 1, 6, 1'b1, 1'b1, 0,
                            0, 1'b0, 1'b0, 1'b1));
    planted.push_back(plant("WDF of the inverse", FAULT_WDF, 3, 12, MIDDLE + 1, 6, 1'b0, 1'b1, 0, 0,
                            1'b0, 1'b0, 1'b1));
    run_planted(planted, solid_pairs(ALG_MARCH_SS), 1500000);

    planted.delete();
    planted = {planted, decoder_faults(2, 5, 6, 14, 11)};
    planted.push_back(plant("RDF", FAULT_RDF, 2, 2, MIDDLE, 3, 1'b0));
    planted.push_back(plant("DRDF", FAULT_DRDF, 2, 12, -1, 2, 1'b1));
    run_planted(planted, '{intra_pair(ALG_MARCH_SS, 1), intra_pair(ALG_MARCH_SS, 2, 1'b1)},
                800000);
  endtask
endclass

// ============================================================================
// Tests: classes not credited
// ============================================================================

// A stuck-open cell inside the order reads the latch of the read before it,
// which has the same flip in both passes, and passes. At the first and last
// word of the order the flip changes at an element boundary and it fails.
class test_transparent_sof_escape extends tb_env;
  virtual task body();
    planted_t  planted [$];
    sno_alg_e  algs    [3];
    int unsigned ctrls [3];
    int unsigned locals[3][3];
    algs   = '{ALG_MATS_PLUS, ALG_MARCH_CM, ALG_MARCH_SS};
    ctrls  = '{0, 2, 3};
    locals = '{'{6, 12, 15}, '{5, 14, 11}, '{14, 6, 11}};
    foreach (algs[a]) begin
      planted.delete();
      planted.push_back(plant($sformatf("%s SOF inside the order", algs[a].name()), FAULT_SOF,
                              ctrls[a], locals[a][0], MIDDLE, 3, 1'b1, 1'b0));
      planted.push_back(plant($sformatf("%s SOF at the first word", algs[a].name()), FAULT_SOF,
                              ctrls[a], locals[a][1], 0, 3, 1'b0, 1'b1));
      planted.push_back(plant($sformatf("%s SOF at the last word", algs[a].name()), FAULT_SOF,
                              ctrls[a], locals[a][2], -1, 3, 1'b1, 1'b1));
      run_planted(planted, '{make_pair(algs[a])}, 600000);
    end
  endtask
endclass

// Write-destructive cells that no pair may catch: MATS+ and March C- make
// transition writes only on a solid pair, and a bit outside an intra-word
// mask sees non-transition writes of its found value only. The same bit
// holding the fault's value fails.
class test_transparent_wdf_escape extends tb_env;
  virtual task body();
    planted_t planted [$];
    planted.push_back(plant("MATS+ solid, WDF of the found value", FAULT_WDF, 0, 6, MIDDLE, 2,
                            1'b1, 1'b0, 0, 0, 1'b0, 1'b0, 1'b1));
    planted.push_back(plant("MATS+ solid, WDF of the inverse", FAULT_WDF, 0, 12, MIDDLE, 2, 1'b0,
                            1'b0, 0, 0, 1'b0, 1'b0, 1'b1));
    run_planted(planted, '{make_pair(ALG_MATS_PLUS)}, 300000);

    planted.delete();
    planted.push_back(plant("March C- solid, WDF of the found value", FAULT_WDF, 2, 5, MIDDLE, 2,
                            1'b0, 1'b0, 0, 0, 1'b0, 1'b0, 1'b0));
    planted.push_back(plant("March C- solid, WDF of the inverse", FAULT_WDF, 2, 14, MIDDLE, 2, 1'b1,
                            1'b0, 0, 0, 1'b0, 1'b0, 1'b0));
    run_planted(planted, '{make_pair(ALG_MARCH_CM)}, 300000);

    // Bit 2 is outside the mask of intra-word pattern 1
    planted.delete();
    planted.push_back(plant("March SS intra-word 1, WDF of 1 on a bit outside F holding 0",
                            FAULT_WDF, 3, 14, MIDDLE, 2, 1'b0, 1'b0, 0, 0, 1'b0, 1'b0, 1'b1));
    planted.push_back(plant("March SS intra-word 1, WDF of 1 on a bit outside F holding 1",
                            FAULT_WDF, 3, 6, MIDDLE, 2, 1'b1, 1'b1, 0, 0, 1'b0, 1'b0, 1'b1));
    run_planted(planted, '{intra_pair(ALG_MARCH_SS, 1)}, 400000);
  endtask
endclass
