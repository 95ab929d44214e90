// ============================================================================
// tb_top_pkg.sv : top-level tests, selected by +test=NAME
// ============================================================================

package tb_top_pkg;
  import sno_pkg::*;
  import sno_tb_pkg::*;
  import tb_cam_pkg::*;
  import tb_cfg_pkg::*;
  import tb_otp_pkg::*;

  `include "tb_env.svh"

  // ==========================================================================
  // Tests
  // ==========================================================================

  `include "tb_session_tests.svh"
  `include "tb_access_tests.svh"
  `include "tb_sched_tests.svh"
  `include "tb_diag_tests.svh"
  `include "tb_repair_tests.svh"
  `include "tb_transparent_tests.svh"
  `include "tb_transparent_fault_tests.svh"
  `include "tb_transparent_abort_tests.svh"
  `include "tb_transparent_client_tests.svh"
  `include "tb_infield_tests.svh"
  `include "tb_gate_tests.svh"
  `include "tb_signature_tests.svh"
  `include "tb_signature_edge_tests.svh"
  `include "tb_rom_tests.svh"
  `include "tb_cam_tests.svh"
  `include "tb_cam_control_tests.svh"

  // ==========================================================================
  // Ports-only builds
  // ==========================================================================

  // Called from the macro port at the first test operation of a grant. The
  // pins show the enabled spares only, so the rest is taken from the grant.
  function automatic void port_repair_write(int unsigned gidx, sno_red_t red);
    collar_track track;
    sno_repair_t seen;
    track = sb.collars[gidx];
    if (!track.granted || track.repair_writes != 0 || track.rom || track.cam) return;
    seen         = track.granted_entry;
    seen.applied = 1'b1;
    for (int s = 0; s < int'(CFG.spare_rows); s++) begin
      if (red.row_en[s]) begin
        seen.rows[s].state = SPARE_USED;
        seen.rows[s].row   = red.row_addr[s];
      end else if (seen.rows[s].state == SPARE_USED) begin
        seen.rows[s].state = SPARE_FREE;
      end
    end
    for (int s = 0; s < int'(CFG.spare_cols); s++) begin
      if (red.col_en[s]) begin
        seen.cols[s].state = SPARE_USED;
        seen.cols[s].io    = red.col_io[s];
      end else if (seen.cols[s].state == SPARE_USED) begin
        seen.cols[s].state = SPARE_FREE;
      end
    end
    sb.on_repair_write(gidx, seen);
  endfunction

  // ==========================================================================
  // Test by name
  // ==========================================================================

`define TB_TEST(name) `"name`": begin test_``name created = new(); return created; end

  function automatic tb_env create_test(string name);
    case (name)
      `TB_TEST(cam_model)
      `TB_TEST(cam_mixed)
      `TB_TEST(cam_por)
      `TB_TEST(cam_transparent)
      `TB_TEST(cam_infield)
      `TB_TEST(cam_client)
      `TB_TEST(cam_cycles)
      `TB_TEST(cam_rsp_sl)
      `TB_TEST(cam_sl_bridge)
      `TB_TEST(cam_sig_refused)
      `TB_TEST(cam_diag_stop)
      `TB_TEST(cam_fifo_overflow)
      `TB_TEST(cam_pause)
      `TB_TEST(cam_abort)
      `TB_TEST(cam_abort_collar)
      `TB_TEST(cam_watchdog)
      `TB_TEST(cam_quiesce_timeout)
      `TB_TEST(cam_core_reset)
      `TB_TEST(cam_restart)
      `TB_TEST(rom_model)
      `TB_TEST(rom_mixed)
      `TB_TEST(rom_por)
      `TB_TEST(rom_transparent)
      `TB_TEST(rom_wrong_image)
      `TB_TEST(rom_pause_abort)
      `TB_TEST(rom_diag_stop)
      `TB_TEST(rom_client)
      `TB_TEST(rom_cycles_16k)
      `TB_TEST(rom_fuse)
      `TB_TEST(jtag_mats)
      `TB_TEST(apb_mats)
      `TB_TEST(faults_mats)
      `TB_TEST(march_geometries)
      `TB_TEST(cycles_16k)
      `TB_TEST(last_addr_1536)
      `TB_TEST(overflow)
      `TB_TEST(bira_mats)
      `TB_TEST(user_programs)
      `TB_TEST(port_interaction)
      `TB_TEST(fail_one_in_three)
      `TB_TEST(sweep)
      `TB_TEST(mask_faults)
      `TB_TEST(scramble_both_ways)
      `TB_TEST(locks)
      `TB_TEST(resets)
      `TB_TEST(tap_core_reset)
      `TB_TEST(ring_corrupt)
      `TB_TEST(robustness)
      `TB_TEST(run_lock_race)
      `TB_TEST(ctrl_read_only)
      `TB_TEST(ring_retry)
      `TB_TEST(quiesce_timeout_rerun)
      `TB_TEST(budget)
      `TB_TEST(abort_cross)
      `TB_TEST(sideband_cross)
      `TB_TEST(run_done_restart)
      `TB_TEST(watchdog_quiesce)
      `TB_TEST(watchdog_ring)
      `TB_TEST(abort_before_own)
      `TB_TEST(abort_final)
      `TB_TEST(pause_start_resume)
      `TB_TEST(pause_start_abort)
      `TB_TEST(pause_start_transp_resume)
      `TB_TEST(pause_start_transp_abort)
      `TB_TEST(diag_stop)
      `TB_TEST(diag_restart)
      `TB_TEST(diag_repeat)
      `TB_TEST(diag_restart_bira)
      `TB_TEST(fuse_load)
      `TB_TEST(power_on_run)
      `TB_TEST(readback_clean)
      `TB_TEST(readback_chain_faults)
      `TB_TEST(readback_reload)
      `TB_TEST(readback_test_run)
      `TB_TEST(readback_fuse_ctrl)
      `TB_TEST(readback_power_on_run)
      `TB_TEST(held_readback)
      `TB_TEST(reload_keeps_held)
      `TB_TEST(abort_after_repair)
      `TB_TEST(transparent_single_port)
      `TB_TEST(transparent_two_port)
      `TB_TEST(transparent_dual_port)
      `TB_TEST(transparent_user_program)
      `TB_TEST(transparent_cycles_16k)
      `TB_TEST(transparent_cycles_16k_ss)
      `TB_TEST(transparent_then_normal)
      `TB_TEST(transparent_unrepaired_held)
      `TB_TEST(transp_refusals)
      `TB_TEST(transp_programs)
      `TB_TEST(transp_narrow)
      `TB_TEST(transparent_fault_classes)
      `TB_TEST(transparent_fault_overflow)
      `TB_TEST(transparent_falling_transition)
      `TB_TEST(transparent_fault_mats)
      `TB_TEST(transparent_fault_march_cm)
      `TB_TEST(transparent_fault_march_ss)
      `TB_TEST(transparent_sof_escape)
      `TB_TEST(transparent_wdf_escape)
      `TB_TEST(transparent_abort_run)
      `TB_TEST(transparent_abort_watchdog)
      `TB_TEST(transparent_abort_quiesce)
      `TB_TEST(transparent_abort_sweep)
      `TB_TEST(transparent_abort_pairs)
      `TB_TEST(transp_boundary_gnt_run)
      `TB_TEST(transp_boundary_gnt_watchdog)
      `TB_TEST(transp_boundary_gnt_quiesce)
      `TB_TEST(transp_boundary_pause_up)
      `TB_TEST(transp_boundary_pause_down)
      `TB_TEST(transp_cutoff_fault)
      `TB_TEST(transp_cutoff_completing)
      `TB_TEST(transp_cutoff_pairs)
      `TB_TEST(transp_cutoff_pause_element)
      `TB_TEST(transp_cutoff_crossed)
      `TB_TEST(transp_cutoff_late_ack)
      `TB_TEST(transp_client)
      `TB_TEST(transp_client_abort)
      `TB_TEST(transp_pause_origin)
      `TB_TEST(transp_pause_down)
      `TB_TEST(transp_repair_grant)
      `TB_TEST(infield_refused)
      `TB_TEST(period_runs)
      `TB_TEST(period_skips)
      `TB_TEST(period_start_race)
      `TB_TEST(period_fail_hold)
      `TB_TEST(period_reset)
      `TB_TEST(held_infield_abort)
      `TB_TEST(held_abort_before_grant)
      `TB_TEST(gate_session)
      `TB_TEST(sig_tables)
      `TB_TEST(sig_transparent)
      `TB_TEST(sig_normal_refused)
      `TB_TEST(sig_pair_word)
      `TB_TEST(sig_expect_regs)
      `TB_TEST(sig_regfile)
      `TB_TEST(sig_pause)
      `TB_TEST(sig_not_valid)
      `TB_TEST(sig_last)
      `TB_TEST(sig_abort_edge)
      `TB_TEST(sig_cut_watchdog)
      `TB_TEST(sig_cut_quiesce)
      `TB_TEST(sig_fifo_fill)
      `TB_TEST(sig_expect_start)
      `TB_TEST(sig_expect_done)
      `TB_TEST(rom_result_hub)
      default: return null;
    endcase
  endfunction

`undef TB_TEST

endpackage
