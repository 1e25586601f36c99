// ============================================================================
// amr_ctrl_tb_harness.svh : clock, interface and frame controller
// ============================================================================

logic clk = 1'b0;
always #1 clk = ~clk;

ctrl_if vif (.clk(clk));

amr_frame_ctrl dut (
    .clk                   (clk),
    .rst_n                 (vif.rst_n),
    .cfg                   (vif.cfg),
    .ctrl_det_cycle        (vif.cycle),
    .det_ctrl_valid        (vif.det_valid),
    .det_ctrl_sync         (vif.det_sync),
    .ctrl_est_start        (vif.est_start),
    .ctrl_est_lower_half   (vif.est_lower_half),
    .ctrl_est_coarse       (vif.est_coarse),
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
    .ctrl_regs_watchdog    (vif.ev_watchdog)
);
