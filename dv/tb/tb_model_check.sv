// ============================================================================
// tb_model_check.sv : self-check of the reference and macro models
// ============================================================================

module tb_model_check;
  import sno_pkg::*;
  import sno_tb_pkg::*;

  localparam sno_cfg_t CFG = SNO_CFG_DEFAULT;

  // Runs one pair over a macro and returns the fails seen
  function automatic int unsigned run_pair(macro_geometry geo, macro_model mem, pair_cfg_t pair,
                                           bit scramble, int unsigned stop_after = 0);
    session_cfg  session;
    march_gen    gen;
    exp_op_t     op;
    int unsigned fails;
    int unsigned count;
    session          = new(0);
    session.scramble = scramble;
    session.pairs    = '{pair};
    gen              = new(geo, session, 0);
    fails            = 0;
    count            = 0;
    while (gen.next(op)) begin
      if (op.we) mem.write(op.addr, op.data, op.enables, op.port_b);
      else if ((mem.read(op.addr, op.port_b) ^ op.data) != '0) fails++;
      count++;
      if (stop_after != 0 && count == stop_after) break;
    end
    return fails;
  endfunction

  // Physical cells that break the background pattern after its first element
  function automatic int unsigned pattern_errors(macro_geometry geo, sno_bg_e bg, bit scramble);
    macro_model  mem;
    int unsigned errors;
    int unsigned addr;
    int unsigned bit_index;
    bit          want;
    mem = new(geo);
    mem.randomize_contents();
    void'(run_pair(geo, mem, make_pair(ALG_MATS_PLUS, bg), scramble, geo.depth));
    errors = 0;
    for (int r = 0; r < int'(geo.rows); r++) begin
      for (int column = 0; column < int'(geo.width * geo.mux); column++) begin
        geo.cell_of(r, column, addr, bit_index);
        case (bg)
          BG_CHECKER:    want = (r ^ column) & 1;
          BG_ROW_STRIPE: want = r & 1;
          default:       want = column & 1;
        endcase
        if (mem.words[addr][bit_index] != want) errors++;
      end
    end
    return errors;
  endfunction

  function automatic void check_sweep(macro_geometry geo, bit col_fast);
    session_cfg  session;
    march_gen    gen;
    exp_op_t     op;
    int unsigned up   [$];
    int unsigned down [$];
    bit          seen [];
    session       = new(0);
    session.pairs = '{make_pair(ALG_MATS_PLUS, BG_SOLID, col_fast)};
    gen           = new(geo, session, 0);
    seen          = new[geo.depth];
    while (gen.next(op)) begin
      if (op.element == 1 && op.op_index == 0) up.push_back(op.addr);
      if (op.element == 2 && op.op_index == 0) down.push_front(op.addr);
    end
    tb_check(up.size() == geo.depth, $sformatf("up sweep has %0d addresses", up.size()));
    tb_check(up == down, "down sweep is not the reverse of the up sweep");
    foreach (up[i]) begin
      tb_check(!seen[up[i]], $sformatf("address %0d visited twice", up[i]));
      seen[up[i]] = 1'b1;
    end
  endfunction

  function automatic int unsigned count_ops(macro_geometry geo, pair_cfg_t pair);
    session_cfg  session;
    march_gen    gen;
    exp_op_t     op;
    int unsigned count;
    session       = new(0);
    session.pairs = '{pair};
    gen           = new(geo, session, 0);
    count         = 0;
    while (gen.next(op)) count++;
    return count;
  endfunction

  // Operations of the bit-write-enable element against its listing, and
  // every bit written with its enable low while it holds the other value
  function automatic void check_bwe_listing(macro_geometry geo, int unsigned pick);
    session_cfg  session;
    march_gen    gen;
    exp_op_t     op;
    sno_op_e     codes [8];
    sno_wmask_e  masks [8];
    word_t       held;
    word_t       written_low [2];
    int unsigned index;
    codes   = '{OP_W1, OP_R1, OP_W0, OP_R1, OP_W1, OP_W0, OP_R1, OP_W0};
    masks   = '{WMASK_EVEN, WMASK_EVEN, WMASK_ODD, WMASK_EVEN, WMASK_ODD, WMASK_EVEN, WMASK_ODD,
                WMASK_ALL};
    session = new(0);
    session.pairs = '{make_pair(ALG_BWE)};
    gen     = new(geo, session, 0);
    index   = 0;
    held    = '0;
    written_low = '{default: '0};
    while (gen.next(op)) begin
      if (op.element == 0) continue;
      tb_check(op.op_index == index % 8 && op.wmask == masks[index%8] &&
               op.we == codes[index%8][1] && op.sweep == index / 8,
               $sformatf("collar %0d: BWE operation %0d is op %0d mask %s we %0d at sweep %0d",
                         pick, index, op.op_index, op.wmask.name(), op.we, op.sweep));
      if (index < 8) begin
        if (op.we) begin
          // Disabled bits that hold the inverse of what the write drives
          for (int b = 0; b < int'(geo.width); b++) begin
            if (!op.enables[b] && held[b] != codes[index][0]) written_low[codes[index][0]][b] = 1'b1;
          end
          held = (held & ~op.enables) | ((codes[index][0] ? geo.width_mask : '0) & op.enables);
        end else begin
          tb_check(op.data == (geo.background(BG_SOLID, 0, op.row, op.position, 1'b1, 1'b0) ^ held),
                   $sformatf("collar %0d: BWE read %0d expects %h, cell holds %h", pick, index,
                             op.data, held));
        end
      end
      index++;
    end
    tb_check(index == 8 * geo.depth, $sformatf("collar %0d: BWE element has %0d operations", pick,
                                               index));
    tb_check((written_low[0] | written_low[1]) == geo.width_mask,
             $sformatf("collar %0d: bits %h never written low against the other value", pick,
                       ~(written_low[0] | written_low[1]) & geo.width_mask));
  endfunction

  // Mask faults on the write port of the main operations
  function automatic void check_mask_faults(macro_geometry geo, int unsigned pick);
    macro_model  mem;
    int unsigned fails;
    bit          port_b;
    int unsigned bit_index;
    port_b = geo.port_type == PORT_2P;
    mem    = new(geo);
    for (int parity = 0; parity < 2; parity++) begin
      bit_index = (geo.width / 2) & ~1 | parity;
      for (int value = 0; value < 2; value++) begin
        mem.randomize_contents();
        mem.clear_faults();
        mem.add_mask_fault(port_b, bit_index, value);
        fails = run_pair(geo, mem, make_pair(ALG_BWE), 1'b1);
        tb_check(fails != 0, $sformatf("collar %0d: BWE misses mask stuck-at-%0d on bit %0d", pick,
                                       value, bit_index));
        fails = run_pair(geo, mem, make_pair(ALG_MATS_PLUS), 1'b1) +
                run_pair(geo, mem, make_pair(ALG_MARCH_CM, BG_CHECKER), 1'b1) +
                run_pair(geo, mem, make_pair(ALG_MARCH_SS), 1'b1);
        if (value) begin
          tb_check(fails == 0, $sformatf("collar %0d: full-word algorithms see mask stuck-at-1 on bit %0d (%0d fails)",
                                         pick, bit_index, fails));
        end else begin
          tb_check(fails != 0, $sformatf("collar %0d: full-word algorithms miss mask stuck-at-0 on bit %0d",
                                         pick, bit_index));
        end
      end
    end

    // A fault on the other port stays hidden from every main write
    if (geo.port_type == PORT_DP) begin
      mem.randomize_contents();
      mem.clear_faults();
      mem.add_mask_fault(1'b1, 1, 1'b0);
      fails = run_pair(geo, mem, make_pair(ALG_BWE), 1'b1);
      tb_check(fails == 0, $sformatf("collar %0d: port b mask fault seen by port a BWE", pick));
      fails = run_pair(geo, mem, make_pair(ALG_BWE, BG_SOLID, 1'b0, 1'b1), 1'b1);
      tb_check(fails != 0, $sformatf("collar %0d: port b mask fault missed by BWE on port b", pick));
    end
  endfunction

  initial begin
    macro_geometry geo;
    macro_model    mem;
    int unsigned   errors;
    int unsigned   fails;
    int            picks[$];
    picks = '{0, 1, 4, 9, 13, 16 + 1, 16 + 7, 32 + 3, 48 + 11};

    foreach (picks[i]) begin
      geo = new(CFG.collar[picks[i]]);

      // Physical backgrounds
      errors = pattern_errors(geo, BG_CHECKER, 1'b1);
      tb_check(errors == 0, $sformatf("collar %0d: checkerboard breaks at %0d cells", picks[i], errors));
      errors = pattern_errors(geo, BG_ROW_STRIPE, 1'b1);
      tb_check(errors == 0, $sformatf("collar %0d: row stripe breaks at %0d cells", picks[i], errors));
      errors = pattern_errors(geo, BG_COL_STRIPE, 1'b1);
      tb_check(errors == 0, $sformatf("collar %0d: column stripe breaks at %0d cells", picks[i], errors));
      errors = pattern_errors(geo, BG_CHECKER, 1'b0);
      $display("INFO: collar %0d logical checkerboard breaks the physical one at %0d of %0d cells",
               picks[i], errors, geo.depth * geo.width);
      if (geo.mirror) tb_check(errors != 0, $sformatf("collar %0d: scramble off has no effect", picks[i]));

      // Sweeps
      check_sweep(geo, 1'b0);
      check_sweep(geo, 1'b1);

      // Stuck-at and transition faults under MATS+
      mem = new(geo);
      mem.randomize_contents();
      mem.add_fault('{kind: FAULT_SA0, row: 1, column: 5, aggressor_row: 0, aggressor_column: 0,
                      rising: 0, value: 0});
      fails = run_pair(geo, mem, make_pair(ALG_MATS_PLUS), 1'b1);
      tb_check(fails == 1, $sformatf("collar %0d: SA0 gave %0d fails under MATS+", picks[i], fails));
      mem.clear_faults();
      mem.add_fault('{kind: FAULT_TF_UP, row: geo.rows - 1, column: geo.width * geo.mux - 1,
                      aggressor_row: 0, aggressor_column: 0, rising: 0, value: 0});
      fails = run_pair(geo, mem, make_pair(ALG_MARCH_CM), 1'b1);
      tb_check(fails == 2, $sformatf("collar %0d: TF up gave %0d fails under March C-", picks[i],
                                     fails));
      mem.clear_faults();
      fails = run_pair(geo, mem, make_pair(ALG_MARCH_SS, BG_CHECKER), 1'b1);
      tb_check(fails == 0, $sformatf("collar %0d: clean memory gave %0d fails", picks[i], fails));

      // Bit-write-enable test
      fails = run_pair(geo, mem, make_pair(ALG_BWE, BG_CHECKER), 1'b1);
      tb_check(fails == 0, $sformatf("collar %0d: clean memory gave %0d fails under BWE", picks[i],
                                     fails));
      tb_check(count_ops(geo, make_pair(ALG_BWE)) == 9 * geo.depth,
               $sformatf("collar %0d: BWE issues %0d operations, not 9n", picks[i],
                         count_ops(geo, make_pair(ALG_BWE))));
      check_bwe_listing(geo, picks[i]);
      check_mask_faults(geo, picks[i]);
      mem.clear_faults();
      mem.add_fault('{kind: FAULT_SA1, row: 0, column: 0, aggressor_row: 0, aggressor_column: 0,
                      rising: 0, value: 0});
      fails = run_pair(geo, mem, make_pair(ALG_BWE), 1'b1);
      tb_check(fails == 1, $sformatf("collar %0d: SA1 gave %0d fails under BWE", picks[i], fails));
    end

    if (tb_errors == 0) $display("PASS: model_check");
    else begin
      $display("FAIL: model_check with %0d errors", tb_errors);
      $error("model check failed");
    end
    $finish;
  end

endmodule
