// ============================================================================
// tb_mask_tests.svh : write-mask faults under the bit-write-enable test
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================

localparam int unsigned MASK_STOP_STEP = 24;

// Runs a session with a stop every MASK_STOP_STEP fails and pops the FIFO
// at each stop, so that every record is compared, not only the first 32
task automatic mask_run_every_record(reg_layer regs, session_cfg session, longint max_cycles);
  logic [31:0] data;
  logic [31:0] state;
  logic [31:0] fails;
  logic [31:0] count;
  logic [31:0] low;
  logic [31:0] high;
  logic [63:0] expected;
  int unsigned ctrl;
  int unsigned popped;
  int unsigned stops;
  int unsigned gidx;
  longint      start;
  bit          running;
  ctrl = session.ctrl;
  configure(regs, session);
  sb.expect_session(session);
  regs.write(ctrl_reg(ctrl, CTRL_DIAG_STOP), MASK_STOP_STEP);
  regs.write(hub(HUB_RUN_START), 32'(1 << ctrl));
  popped  = 0;
  stops   = 0;
  start   = cycle;
  running = 1'b1;

  while (running) begin
    regs.read(hub(HUB_RUN_STATUS), data);
    running = data[ctrl];
    if (running) begin
      regs.read(ctrl_reg(ctrl, CTRL_STATUS), state);
      if (state[1:0] != 2'd2) begin
        if (cycle - start > max_cycles) begin
          tb_fail($sformatf("controller %0d not done after %0d cycles", ctrl, max_cycles));
          break;
        end
        wait_cycles(200);
        continue;
      end
      stops++;
      gidx = sb.gidx_of(ctrl, state[7:4]);
      sb.stop_gap(gidx);
    end

    // Every record stored since the last stop
    regs.read(ctrl_reg(ctrl, CTRL_FAIL_COUNT), fails);
    regs.read(ctrl_reg(ctrl, CTRL_FIFO_COUNT), count);
    tb_check(count + popped == fails, $sformatf("controller %0d: %0d records in the FIFO, %0d popped, FAIL_COUNT %0d",
                                                ctrl, count, popped, fails));
    for (int i = 0; i < int'(count); i++) begin
      regs.read(ctrl_reg(ctrl, CTRL_FIFO_POP), low);
      regs.read(ctrl_reg(ctrl, CTRL_FIFO_HIGH), high);
      if (popped >= sb.fail_total(ctrl)) begin
        tb_fail($sformatf("controller %0d record %0d: %s, the model has %0d", ctrl, popped,
                          fail_string({high, low}), sb.fail_total(ctrl)));
      end else begin
        expected = fail_words(sb.ctrl_fails[ctrl][popped]);
        if ({high, low} !== expected) begin
          tb_fail($sformatf("controller %0d record %0d:\n      seen     %s\n      expected %s", ctrl,
                            popped, fail_string({high, low}), fail_string(expected)));
        end
      end
      popped++;
    end
    if (!running) break;

    regs.write(ctrl_reg(ctrl, CTRL_DIAG_STOP), fails + MASK_STOP_STEP);
    regs.write(ctrl_reg(ctrl, CTRL_DIAG_CTRL), DIAG_RESUME);
  end

  regs.write(ctrl_reg(ctrl, CTRL_DIAG_STOP), 32'h0);
  regs.read_check(ctrl_reg(ctrl, CTRL_OVERFLOW_COUNT), 32'h0, "OVERFLOW_COUNT with stops");
  tb_check(popped == sb.fail_total(ctrl), $sformatf("controller %0d: %0d records popped, the model has %0d",
                                                    ctrl, popped, sb.fail_total(ctrl)));
  $display("INFO: controller %0d: %0d records checked over %0d stops", ctrl, popped, stops);
  check_results(regs, session);
endtask

// Fails the model expects from the macro of one collar under one pair,
// with the collar's current contents and faults
function automatic int unsigned mask_model_fails(int unsigned gidx, pair_cfg_t pair);
  session_cfg  session;
  macro_model  mem;
  march_gen    gen;
  exp_op_t     op;
  int unsigned fails;
  session       = new(sb.collars[gidx].ctrl);
  session.pairs = '{pair};
  mem           = new(sb.collars[gidx].geo);
  mem.copy_from(sb.collars[gidx].mem);
  gen           = new(sb.collars[gidx].geo, session, sb.collars[gidx].local_index);
  fails         = 0;
  while (gen.next(op)) begin
    if (op.we) mem.write(op.addr, op.data, op.enables, op.port_b);
    else if (((mem.read(op.addr, op.port_b) ^ op.data) & sb.collars[gidx].geo.width_mask) != '0)
      fails++;
  end
  return fails;
endfunction

// Fails of a collar in the model, by pair
function automatic int unsigned mask_pair_fails(int unsigned gidx, int unsigned pair);
  int unsigned total;
  total = 0;
  foreach (sb.collars[gidx].fails[i]) total += sb.collars[gidx].fails[i].pair == pair;
  return total;
endfunction

// ============================================================================
// Mask stuck-at faults on SP, 2P and DP collars
// ============================================================================

task automatic test_mask_faults();
  int unsigned collars [3];
  bit          write_b [3];
  int unsigned gidx;
  int unsigned bit_index;
  int unsigned fails;
  string       name;
  macro_model  mem;
  session_cfg  session;
  pair_cfg_t   pairs [$];

  // SP 2.5, 2P 1.6 and DP 2.6, where the 2P collar writes through port b
  collars = '{sb.gidx_of(2, 5), sb.gidx_of(1, 6), sb.gidx_of(2, 6)};
  foreach (collars[i]) write_b[i] = CFG.collar[collars[i]].port_type == PORT_2P;
  tb_check(CFG.collar[collars[0]].port_type == PORT_SP && CFG.collar[collars[1]].port_type == PORT_2P &&
           CFG.collar[collars[2]].port_type == PORT_DP, "mask test collars are not SP, 2P and DP");
  apb_regs.lock(8'h06);
  pairs = '{make_pair(ALG_MATS_PLUS), make_pair(ALG_BWE, BG_CHECKER)};

  // Stuck-at-1 on an even bit, then stuck-at-0 on an odd bit, of the write port
  for (int value = 1; value >= 0; value--) begin
    foreach (collars[i]) begin
      gidx      = collars[i];
      mem       = sb.collars[gidx].mem;
      bit_index = (int'(CFG.collar[gidx].width) / 2 & ~1) + (value ? 0 : 1);
      name      = $sformatf("collar %0d.%0d mask stuck-at-%0d on bit %0d of port %s",
                            sb.collars[gidx].ctrl, sb.collars[gidx].local_index, value,
                            bit_index, write_b[i] ? "b" : "a");
      mem.clear_faults();
      mem.add_mask_fault(write_b[i], bit_index, value);
      mask_run_every_record(apb_regs, one_collar(sb.collars[gidx].ctrl,
                                                 sb.collars[gidx].local_index, pairs), 2000000);
      tb_check(sb.collars[gidx].result.verdict == VERDICT_FAIL && mask_pair_fails(gidx, 1) != 0,
               $sformatf("%s: verdict %s, %0d BWE fails in the model", name,
                         sb.collars[gidx].result.verdict.name(), mask_pair_fails(gidx, 1)));
      if (value) begin
        tb_check(mask_pair_fails(gidx, 0) == 0,
                 $sformatf("%s: %0d MATS+ fails in the model", name, mask_pair_fails(gidx, 0)));
      end
      $display("INFO: %s: %0d fails, %0d from BWE, %0d verify passes, BIRA %s", name,
               sb.collars[gidx].fails.size(), mask_pair_fails(gidx, 1), sb.collars[gidx].passes,
               sb.collars[gidx].result.bira.name());
    end
  end

  // Mask stuck-at-1 escapes the algorithms that enable every bit
  foreach (collars[i]) begin
    gidx      = collars[i];
    mem       = sb.collars[gidx].mem;
    bit_index = int'(CFG.collar[gidx].width) / 2 & ~1;
    mem.clear_faults();
    mem.add_mask_fault(write_b[i], bit_index, 1'b1);
    fails = mask_model_fails(gidx, make_pair(ALG_MATS_PLUS)) +
            mask_model_fails(gidx, make_pair(ALG_MARCH_CM, BG_CHECKER)) +
            mask_model_fails(gidx, make_pair(ALG_MARCH_SS, BG_INTRA, 1'b0, 1'b0, 1));
    tb_check(fails == 0, $sformatf("collar %0d: %0d model fails of mask stuck-at-1 under MATS+, March C- and March SS",
                                   gidx, fails));
    tb_check(mask_model_fails(gidx, make_pair(ALG_BWE)) != 0,
             $sformatf("collar %0d: the model misses mask stuck-at-1 under BWE", gidx));
  end
  session = one_collar(2, 5, '{make_pair(ALG_MARCH_CM, BG_CHECKER)});
  session.mask[6] = 1'b1;
  run_and_check(apb_regs, session, 400000);
  run_and_check(apb_regs, one_collar(1, 6, '{make_pair(ALG_MARCH_CM)}), 400000);
  foreach (collars[i]) begin
    tb_check(sb.collars[collars[i]].result.verdict == VERDICT_PASS && sb.collars[collars[i]].fails.size() == 0,
             $sformatf("collar %0d: March C- on mask stuck-at-1 gave %s with %0d model fails",
                       collars[i], sb.collars[collars[i]].result.verdict.name(),
                       sb.collars[collars[i]].fails.size()));
  end

  // Port b of the dual-port collar: only a BWE pair on main port B sees it
  gidx = collars[2];
  mem  = sb.collars[gidx].mem;
  mem.clear_faults();
  mem.add_mask_fault(1'b1, 3, 1'b1);
  mask_run_every_record(apb_regs, one_collar(2, 6, '{make_pair(ALG_BWE),
                                                     make_pair(ALG_BWE, BG_SOLID, 1'b0, 1'b1)}),
                        2000000);
  tb_check(mask_pair_fails(gidx, 0) == 0 && mask_pair_fails(gidx, 1) != 0,
           $sformatf("collar %0d port b mask stuck-at-1: %0d fails on port a, %0d on port b", gidx,
                     mask_pair_fails(gidx, 0), mask_pair_fails(gidx, 1)));
  foreach (sb.collars[gidx].fails[i]) begin
    if (sb.collars[gidx].fails[i].pair == 1 && !sb.collars[gidx].fails[i].port_b) begin
      tb_fail($sformatf("collar %0d: main port B fail record names port a", gidx));
      break;
    end
  end

  foreach (collars[i]) sb.collars[collars[i]].mem.clear_faults();
endtask
