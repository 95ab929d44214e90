// ============================================================================
// cov_bind.sv : cover point modules bound into the design
// ============================================================================

bind sno_access_arb cov_access u_cov_access (
    .clk_i           (clk_i),
    .rst_n_i         (rst_n_i),
    .jtag_rsp_valid_o(jtag_rsp_valid_o),
    .apb_rsp_valid_o (apb_rsp_valid_o),
    .rsp_o           (rsp_o),
    .lock_forced_o   (lock_forced_o)
);

bind sno_access_cdc_tck cov_tap u_cov_tap (
    .tck_i         (tck_i),
    .rst_n_i       (rst_n_i),
    .capture_i     (capture_i),
    .capture_word_o(capture_word_o)
);

bind sno_net_master cov_net_master u_cov_net_master (
    .clk_i        (clk_i),
    .rst_n_i      (rst_n_i),
    .req_valid_i  (req_valid_i),
    .req_i        (req_i),
    .req_ready_o  (req_ready_o),
    .rsp_valid_o  (rsp_valid_o),
    .rsp_o        (rsp_o),
    .ring_o       (ring_o),
    .ring_i       (ring_i),
    .retry_count_o(retry_count_o),
    .drop_count_o (drop_count_o)
);

// Instance constants are passed as ports, because a parameter would give
// every instance its own copy of the covergroup classes to compile.
bind sno_net_node cov_net_node u_cov_net_node (
    .clk_i         (clk_i),
    .rst_n_i       (rst_n_i),
    .node_i        (IDX),
    .ring_i        (ring_i),
    .ring_o        (ring_o),
    .drop_count_o  (drop_count_o),
    .stale_count_o (stale_count_o),
    .replay_count_o(replay_count_o)
);

bind sno_sched cov_sched #(
    .NUM_CTRL(NUM_CTRL)
) u_cov_sched (
    .clk_i            (clk_i),
    .rst_n_i          (rst_n_i),
    .sb_down_o        (sb_down_o),
    .sb_down_ready_i  (sb_down_ready_i),
    .sb_up_i          (sb_up_i),
    .sb_up_ready_o    (sb_up_ready_o),
    .budget_i         (budget_i),
    .weight_sum_o     (weight_sum_o),
    .watchdog_event_o (watchdog_event_o),
    .run_done_event_o (run_done_event_o),
    .run_error_event_o(run_error_event_o)
);

bind sno_ctrl cov_ctrl u_cov_ctrl (
    .clk_i          (clk_i),
    .rst_n_i        (rst_n_i),
    .sb_down_i      (sb_down_i),
    .sb_down_ready_o(sb_down_ready_o),
    .sb_up_o        (sb_up_o),
    .sb_up_ready_i  (sb_up_ready_i)
);

bind sno_collar cov_collar u_cov_collar (
    .clk_i         (clk_i),
    .rst_n_i       (rst_n_i),
    .port_type_i   (CFG.collar[GIDX].port_type),
    .local_i       (GIDX % int'(CFG.collars_per_ctrl)),
    .fn_req_i      (fn_req_i),
    .tbus_req_i    (tbus_req_i),
    .tbus_rsp_o    (tbus_rsp_o),
    .chain_shift_i (chain_shift_i),
    .chain_update_i(chain_update_i)
);

bind sno_cmp_fifo cov_fifo #(
    .DEPTH(DEPTH),
    .PTR_W(PTR_W)
) u_cov_fifo (
    .clk_i       (clk_i),
    .rst_n_i     (rst_n_i),
    .clear_i     (clear_i),
    .push_i      (push_i),
    .pop_i       (pop_i),
    .fifo_count_o(fifo_count_o)
);

bind sno_bira cov_bira u_cov_bira (
    .clk_i       (clk_i),
    .rst_n_i     (rst_n_i),
    .start_i     (start_i),
    .entry_i     (entry_i),
    .fail_valid_i(fail_valid_i),
    .done_o      (done_o),
    .status_o    (status_o),
    .repair_o    (repair_o),
    .new_alloc_o (new_alloc_o)
);

bind sno_fuse cov_fuse u_cov_fuse (
    .clk_i        (clk_i),
    .rst_n_i      (rst_n_i),
    .otp_req_o    (otp_req_o),
    .program_i    (program_i),
    .error_o      (error_o),
    .busy_o       (busy_o),
    .warn_count_o (warn_count_o),
    .fuse_event_o (fuse_event_o),
    .chain_event_o(chain_event_o)
);

// The collar's port type and latency come from the configuration, at the
// collar index the sequencer holds when the collar starts.
bind sno_seq cov_transp_seq u_cov_transp_seq (
    .clk_i         (clk_i),
    .rst_n_i       (rst_n_i),
    .transparent_i (transparent_i),
    .collar_start_i(collar_start_i),
    .port_type_i   (CFG.collar[int'(IDX)*int'(CFG.collars_per_ctrl)+int'(collar_i)].port_type),
    .latency_i     (CFG.collar[int'(IDX)*int'(CFG.collars_per_ctrl)+int'(collar_i)].latency),
    .abort_i       (abort_i),
    .op_o          (op_o)
);

bind sno_ctrl_run cov_transp_run u_cov_transp_run (
    .clk_i        (clk_i),
    .rst_n_i      (rst_n_i),
    .transparent_i(transparent_i),
    .refusal_o    (refusal_o),
    .sb_up_o      (sb_up_o),
    .sb_up_ready_i(sb_up_ready_i)
);

bind sno_sched_period cov_transp_period u_cov_transp_period (
    .clk_i       (clk_i),
    .rst_n_i     (rst_n_i),
    .start_i     (start_o != '0),
    .skip_event_o(skip_event_o),
    .mask_empty_i(mask_i == '0),
    .mask_busy_i ((mask_i & busy_i) != '0),
    .unlocked_i  ((mask_i & ~lock_apb_i) != '0),
    .hold_i      (hold_i)
);

bind sno_seq cov_sig_seq u_cov_sig_seq (
    .clk_i         (clk_i),
    .rst_n_i       (rst_n_i),
    .collar_start_i(collar_start_i),
    .port_type_i   (CFG.collar[int'(IDX)*int'(CFG.collars_per_ctrl)+int'(collar_i)].port_type),
    .latency_i     (CFG.collar[int'(IDX)*int'(CFG.collars_per_ctrl)+int'(collar_i)].latency),
    .transparent_i (transparent_i),
    .sig_valid_i   (sig_valid_i),
    .sig_named_o   (sig_named_o),
    .pair_we_i     (pair_we_i),
    .pair_wdata_i  (pair_wdata_i),
    .pair_word_ok_o(pair_word_ok_o),
    .hold_i        (hold_i),
    .abort_i       (abort_i),
    .op_o          (op_o)
);

bind sno_cmp_sig cov_sig_cmp u_cov_sig_cmp (
    .clk_i     (clk_i),
    .rst_n_i   (rst_n_i),
    .pass_end_o(pass_end_o),
    .mismatch_o(mismatch_o)
);

bind sno_ctrl_run cov_sig_run u_cov_sig_run (
    .clk_i        (clk_i),
    .rst_n_i      (rst_n_i),
    .refusal_o    (refusal_o),
    .sb_up_o      (sb_up_o),
    .sb_up_ready_i(sb_up_ready_i),
    .rom_i        (rom_i),
    .stop_hit_i   (stop_hit_i)
);

bind sno_ctrl_regs cov_sig_regs u_cov_sig_regs (
    .clk_i          (clk_i),
    .rst_n_i        (rst_n_i),
    .reg_req_valid_i(reg_req_valid_i),
    .reg_req_i      (reg_req_i),
    .reg_rsp_valid_o(reg_rsp_valid_o),
    .reg_rsp_o      (reg_rsp_o)
);

bind sno_seq cov_cam_seq u_cov_cam_seq (
    .clk_i         (clk_i),
    .rst_n_i       (rst_n_i),
    .collar_start_i(collar_start_i),
    .transparent_i (transparent_i),
    .port_type_i   (CFG.collar[int'(IDX)*int'(CFG.collars_per_ctrl)+int'(collar_i)].port_type),
    .entries_i     (CFG.collar[int'(IDX)*int'(CFG.collars_per_ctrl)+int'(collar_i)].depth),
    .width_i       (CFG.collar[int'(IDX)*int'(CFG.collars_per_ctrl)+int'(collar_i)].width),
    .latency_i     (CFG.collar[int'(IDX)*int'(CFG.collars_per_ctrl)+int'(collar_i)].latency),
    .hold_i        (hold_i),
    .abort_i       (abort_i),
    .pair_na_o     (pair_na_o),
    .op_o          (op_o)
);

// The record names the collar, whose entries place the fields of the
// response word
bind sno_cmp cov_cam_cmp u_cov_cam_cmp (
    .clk_i       (clk_i),
    .rst_n_i     (rst_n_i),
    .fail_valid_o(fail_valid_o),
    .fail_rec_o  (fail_rec_o),
    .entries_i   (CFG.collar[int'(IDX)*int'(CFG.collars_per_ctrl)+int'(fail_rec_o.collar)].depth)
);

bind sno_ctrl_run cov_cam_run u_cov_cam_run (
    .clk_i         (clk_i),
    .rst_n_i       (rst_n_i),
    .cam_i         (cam_i),
    .collar_start_o(collar_start_o),
    .stop_hit_i    (stop_hit_i),
    .resume_i      (resume_i),
    .stopped_o     (stopped_o),
    .seq_abort_o   (seq_abort_o),
    .restore_i     (restore_i),
    .result_we_o   (result_we_o),
    .result_o      (result_o)
);
