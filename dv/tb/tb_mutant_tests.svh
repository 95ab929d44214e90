// ============================================================================
// tb_mutant_tests.svh : directed tests added for planted faults
// ============================================================================

`ifndef SNO_TB_PORTS_ONLY

// ============================================================================
// Read-only controller registers
// ============================================================================

// The registers are read after a failing transparent run, so that the
// signature, counter, result and allocation registers hold nonzero values a
// wrongly taken write would change. FIFO_POP is written but never read back,
// because a read pops.
task automatic test_ctrl_read_only();
  session_cfg  list[$];
  logic [11:0] offsets[$];
  logic [31:0] kept[$];
  logic [31:0] data;
  int unsigned gidx;
  gidx = sb.gidx_of(0, 2);
  apb_regs.lock(8'h01);

  // Failing transparent run
  list.push_back(transparent_session(0, '{2}, '{make_pair(ALG_MATS_PLUS)}));
  sb.collars[gidx].mem.add_fault(fault_at(FAULT_SA1, 17, 5));
  run_transparent(list, 1000000);
  tb_check(sb.collars[gidx].result_seen && sb.collars[gidx].result.verdict == VERDICT_FAIL,
           $sformatf("collar 0.2 with a stuck cell: transparent verdict %s",
                     sb.collars[gidx].result.verdict.name()));
  sb.collars[gidx].mem.clear_faults();

  // Contents before the writes
  offsets = '{CTRL_STATUS, CTRL_FIFO_COUNT, CTRL_FIFO_HIGH, CTRL_FAIL_COUNT, CTRL_OVERFLOW_COUNT,
              CTRL_POP_COUNT, CTRL_RESUME_POINT, CTRL_RESUME_ADDR, CTRL_NODE_DROP, CTRL_NODE_STALE,
              CTRL_NODE_REPLAY, CTRL_SIG_INFO, CTRL_RESULT_BASE + 12'(4 * 2)};
  for (int w = 0; w < int'(SIG_WORDS); w++) begin
    offsets.push_back(CTRL_SIG_PRED_BASE + 12'(4 * w));
    offsets.push_back(CTRL_SIG_SEEN_BASE + 12'(4 * w));
  end
  for (int word = 0; word < 4; word++) offsets.push_back(CTRL_ALLOC_BASE + 12'(16 * 2 + 4 * word));
  foreach (offsets[i]) begin
    apb_regs.read(ctrl_reg(0, offsets[i]), data);
    kept.push_back(data);
  end
  tb_check(kept[11][0] && kept[3] > 0 && kept[4] == 0 && kept[5] == kept[3],
           $sformatf("after the failing run: SIG_INFO %h FAIL_COUNT %0d OVERFLOW_COUNT %0d POP_COUNT %0d",
                     kept[11], kept[3], kept[4], kept[5]));
  tb_check(kept[13] != '0 || kept[14] != '0, "SIG_PRED[0] and SIG_SEEN[0] both zero after a mismatch");

  // Inverted contents written over APB
  foreach (offsets[i]) apb_regs.write(ctrl_reg(0, offsets[i]), ~kept[i], ST_ILLEGAL);
  apb_regs.write(ctrl_reg(0, CTRL_FIFO_POP), 32'hFFFF_FFFF, ST_ILLEGAL);
  foreach (offsets[i]) begin
    apb_regs.read_check(ctrl_reg(0, offsets[i]), kept[i],
                        $sformatf("controller 0 offset %h after an APB write", offsets[i]));
  end

  // JTAG gives the exact status
  apb_regs.lock(8'h00, 8'h01);
  jtag_regs.lock(8'h01);
  jtag_regs.write(ctrl_reg(0, CTRL_SIG_INFO), 32'h0, ST_ILLEGAL);
  for (int w = 0; w < int'(SIG_WORDS); w++) begin
    jtag_regs.write(ctrl_reg(0, CTRL_SIG_PRED_BASE + 12'(4 * w)), 32'h0, ST_ILLEGAL);
    jtag_regs.write(ctrl_reg(0, CTRL_SIG_SEEN_BASE + 12'(4 * w)), 32'h0, ST_ILLEGAL);
  end
  jtag_regs.write(ctrl_reg(0, CTRL_FIFO_POP), 32'h0, ST_ILLEGAL);
  foreach (offsets[i]) begin
    jtag_regs.read_check(ctrl_reg(0, offsets[i]), kept[i],
                         $sformatf("controller 0 offset %h after a JTAG write", offsets[i]));
  end
endtask
`TB_TEST(ctrl_read_only)

`endif
