// ============================================================================
// amr_ctrl_tb_harness.svh : clock, interface and frame controller
// ============================================================================

logic clk = 1'b0;
always #1 clk = ~clk;

ctrl_if vif (.clk(clk));

amr_frame_ctrl dut (
    .clk                   (clk),
    .rst_n                 (vif.rst_n),
    .rst_full_n            (vif.rst_n),
    .regs_ctrl_soft_rst    (1'b0),
    .cfg                   (vif.cfg),
    .regs_ctrl_timing_on   (1'b1),
    .ctrl_det_cycle        (vif.cycle),
    .det_ctrl_valid        (vif.det_valid),
    .det_ctrl_sync         (vif.det_sync),
    .ctrl_est_start        (vif.est_start),
    .ctrl_est_lower_half   (vif.est_lower_half),
    .ctrl_est_coarse       (vif.est_coarse),
    .ctrl_est_acquire      (vif.est_acquire),
    .est_ctrl_valid        (vif.est_valid),
    .est_ctrl_result       (vif.est_result),
    .ctrl_dly_slot_start   (vif.slot_start),
    .ctrl_dly_slot_cycle   (vif.slot_cycle),
    .ctrl_dly_phase        (vif.slot_phase),
    .ctrl_dly_desc         (vif.slot_desc),
    .ctrl_corr_arm         (vif.corr_arm),
    .ctrl_corr_keep        (vif.corr_keep),
    .ctrl_corr_set         (vif.corr_set),
    .ctrl_corr_set_id      (vif.corr_set_id),
    .ctrl_cond_dc_freeze   (vif.dc_freeze),
    .ctrl_cond_gain_allow  (vif.gain_allow),
    .ctrl_eq_loop_clear    (vif.loop_clear),
    .eq_ctrl_valid         (vif.eq_valid),
    .eq_ctrl_status        (vif.eq_status),
    .eq_ctrl_timing        (vif.eq_timing),
    .ch_ctrl_valid         (vif.ch_valid),
    .ch_ctrl_status        (vif.ch_status),
    .dmp_ctrl_hdr_valid    (vif.hdr_valid),
    .dmp_ctrl_hdr          (vif.hdr),
    .ctrl_dmp_verdict_valid(vif.verdict_valid),
    .ctrl_dmp_verdict      (vif.verdict),
    .ctrl_regs_sf_boundary (vif.sf_boundary),
    .ctrl_regs_apply_now   (vif.apply_now),
    .ctrl_regs_state       (vif.state),
    .ctrl_regs_sf_seq      (vif.sf_seq),
    .ctrl_regs_est         (vif.regs_est),
    .ctrl_regs_sync_found  (vif.ev_sync_found),
    .ctrl_regs_est_done    (vif.ev_est_done),
    .ctrl_regs_est_rejected(vif.ev_est_rejected),
    .ctrl_regs_hdr_ok      (vif.ev_hdr_ok),
    .ctrl_regs_hdr_fail    (vif.ev_hdr_fail),
    .ctrl_regs_slip        (vif.ev_slip),
    .ctrl_regs_lock_lost   (vif.ev_lock_lost),
    .ctrl_regs_watchdog    (vif.ev_watchdog),
    .dly_ctrl_sym_dropped  (1'b0),
    .align_ctrl_sym_dropped(1'b0),
    .fft_ctrl_sym_dropped  (1'b0),
    .fft_ctrl_win_dropped  (vif.win_dropped),
    .fft_ctrl_drop_desc    (vif.drop_desc),
    .dmp_ctrl_sym_valid    (1'b0),
    .dmp_ctrl_sym_first    (1'b0),
    .obuf_ctrl_sym_dropped (1'b0),
    .axis_ctrl_tvalid      (1'b0),
    .axis_ctrl_tready      (1'b0),
    .axis_ctrl_tlast       (1'b0),
    .obuf_ctrl_tuser       ('0),
    .ctrl_axis_tuser       (),
    .ctrl_regs_sym_dropped (vif.ev_sym_dropped),
    .ctrl_regs_win_dropped (vif.ev_win_dropped),
    .ctrl_regs_refresh_skipped(vif.ev_refresh_skipped)
);

// ============================================================================
// Reset and configuration
// ============================================================================

// Every input that the tests drive, idle
task automatic idle_inputs();
  vif.det_valid  = 1'b0;
  vif.det_sync   = '0;
  vif.est_valid  = 1'b0;
  vif.est_result = '0;
  vif.hdr_valid  = 1'b0;
  vif.hdr        = '0;
  vif.eq_valid   = 1'b0;
  vif.eq_status  = '0;
  vif.eq_timing  = '0;
  vif.ch_valid   = 1'b0;
  vif.ch_status  = '0;
endtask

// Enabled configuration over every modulation, header-failure limit 3
task automatic set_cfg(int n_data, int backoff, int holdover_max, int evm_loss_count,
                       int watchdog);
  vif.cfg.enable         = 1'b1;
  vif.cfg.n_data         = N_DATA_W'(n_data);
  vif.cfg.mod_mask       = 6'h3F;
  vif.cfg.backoff        = 8'(backoff);
  vif.cfg.holdover_max   = 4'(holdover_max);
  vif.cfg.hdr_fail_max   = 4'd3;
  vif.cfg.evm_loss_count = 8'(evm_loss_count);
  vif.cfg.watchdog       = 24'(watchdog);
endtask

// Holds reset for three cycles with the configuration set and the result
// inputs idle, and returns one cycle after its release
task automatic reset_with_cfg(int n_data, int backoff, int holdover_max, int evm_loss_count,
                              int watchdog);
  vif.rst_n = 1'b0;
  vif.cfg   = '0;
  set_cfg(n_data, backoff, holdover_max, evm_loss_count, watchdog);
  vif.eq_valid  = 1'b0;
  vif.eq_status = '0;
  vif.eq_timing = '0;
  vif.ch_valid  = 1'b0;
  vif.ch_status = '0;
  vif.det_valid = 1'b0;
  vif.est_valid = 1'b0;
  vif.hdr_valid = 1'b0;
  repeat (3) @(negedge clk);
  vif.rst_n = 1'b1;
  @(negedge clk);
endtask
