// ============================================================================
// tb_gate_tests.svh : the gate-level session
// ============================================================================

// A short session on every collar of controller 0: MATS+ started over JTAG
// and March C- over APB, each with one more stuck-at cell per collar
class test_gate_session extends tb_env;
  virtual task body();
    session_cfg  session;
    logic [31:0] idcode;
    logic [15:0] every;
    int unsigned rows;

    jtag_port.read_idcode(idcode);
    tb_check(idcode == IDCODE_VALUE, $sformatf("IDCODE %h", idcode));
    jtag_regs.read_check(hub(HUB_ID), HUB_ID_VALUE, "ID over JTAG");
    apb_regs.read_check(hub(HUB_ID), HUB_ID_VALUE, "ID over APB");
    apb_regs.read_check(hub(HUB_CONFIG), port_config_word(), "CONFIG of the build");
    every = 16'((1 << PER_CTRL) - 1);

    // MATS+ over JTAG
    for (int k = 0; k < PER_CTRL; k++) begin
      rows = sb.collars[k].geo.rows;
      if (sb.collars[k].cam) add_cam_cell(k, CAM_CELL_SA0, 1, 5 + 7 * k);
      else if (sb.collars[k].rom) sb.collars[k].mem.flip_cell(rows / 3 + k, 5 + 7 * k);
      else sb.collars[k].mem.add_fault(fault_at(k % 2 == 1 ? FAULT_SA1 : FAULT_SA0, rows / 3 + k, 5 + 7 * k));
    end
    jtag_regs.lock(8'h01);
    session       = new(0);
    session.mask  = every;
    session.pairs = '{make_pair(ALG_MATS_PLUS)};
    run_and_check(jtag_regs, session, 1000000);
    port_check_order(session);
    for (int k = 0; k < PER_CTRL; k++) begin
      tb_check(sb.collars[k].fails.size() != 0, $sformatf("MATS+: no fail predicted on collar 0.%0d",
                                                          k));
    end

    // March C- over APB
    for (int k = 0; k < PER_CTRL; k++) begin
      rows = sb.collars[k].geo.rows;
      if (sb.collars[k].cam) add_cam_cell(k, CAM_CELL_SA1, 2, 40 + 3 * k);
      else if (sb.collars[k].rom) sb.collars[k].mem.flip_cell(2 * rows / 3 + k, 40 + 3 * k);
      else sb.collars[k].mem.add_fault(fault_at(k % 2 == 1 ? FAULT_SA0 : FAULT_SA1, 2 * rows / 3 + k,
                                                40 + 3 * k));
    end
    jtag_regs.lock(8'h00, 8'h01);
    apb_regs.lock(8'h01);
    session       = new(0);
    session.mask  = every;
    session.pairs = '{make_pair(ALG_MARCH_CM, BG_CHECKER)};
    run_and_check(apb_regs, session, 2000000);
    port_check_order(session);
    for (int k = 0; k < PER_CTRL; k++) begin
      tb_check(sb.collars[k].fails.size() != 0, $sformatf(
               "March C-: no fail predicted on collar 0.%0d", k));
    end

    port_check_outputs("after the sessions");
  endtask

  // A CAM collar runs CAM-ML in every session, so it takes a stuck cell in
  // place of the RAM fault. The bit is folded into the word width.
  function void add_cam_cell(int unsigned local_index, cam_fault_kind_e kind, int unsigned third,
                             int unsigned bit_index);
    cam_fault    fault;
    int unsigned entries;
    entries = sb.collars[local_index].geo.depth;
    fault   = new(kind, third * entries / 3 + local_index,
                  bit_index % sb.collars[local_index].geo.width);
    sb.collars[local_index].cam_mem.add_fault(fault);
  endfunction
endclass
