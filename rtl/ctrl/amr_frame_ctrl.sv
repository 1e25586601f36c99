// ============================================================================
// amr_frame_ctrl.sv : acquisition states, slot schedule and header check
// ============================================================================

module amr_frame_ctrl
  import amr_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  cfg_ctrl_t                   cfg,
    output logic         [ CYCLE_W-1:0] ctrl_det_cycle,
    input  logic                        det_ctrl_valid,
    input  det_sync_t                   det_ctrl_sync,
    output logic                        ctrl_est_start,
    output logic                        ctrl_est_lower_half,
    output logic signed  [COARSE_W-1:0] ctrl_est_coarse,
    input  logic                        est_ctrl_valid,
    input  est_result_t                 est_ctrl_result,
    output logic                        ctrl_dly_slot_start,
    output logic         [ CYCLE_W-1:0] ctrl_dly_slot_cycle,
    output logic         [  LANE_W-1:0] ctrl_dly_phase,
    output slot_desc_t                  ctrl_dly_desc,
    output logic                        ctrl_corr_arm,
    output logic                        ctrl_corr_keep,
    output coef_set_t                   ctrl_corr_set,
    output logic         [         1:0] ctrl_corr_set_id,
    output logic                        ctrl_cond_dc_freeze,
    output logic                        ctrl_cond_gain_allow,
    output logic                        ctrl_eq_loop_clear,
    input  logic                        eq_ctrl_valid,
    input  eq_status_t                  eq_ctrl_status,
    input  logic                        dmp_ctrl_hdr_valid,
    input  hdr_llr_t                    dmp_ctrl_hdr,
    output logic                        ctrl_dmp_verdict_valid,
    output hdr_verdict_t                ctrl_dmp_verdict,
    output logic                        ctrl_regs_sf_boundary,
    output logic                        ctrl_regs_apply_now,
    output ctrl_state_e                 ctrl_regs_state,
    output logic         [SF_SEQ_W-1:0] ctrl_regs_sf_seq,
    output est_result_t                 ctrl_regs_est,
    output logic                        ctrl_regs_sync_found,
    output logic                        ctrl_regs_est_done,
    output logic                        ctrl_regs_est_rejected,
    output logic                        ctrl_regs_hdr_ok,
    output logic                        ctrl_regs_hdr_fail,
    output logic                        ctrl_regs_slip,
    output logic                        ctrl_regs_lock_lost,
    output logic                        ctrl_regs_watchdog
);

  assign ctrl_det_cycle         = '0;
  assign ctrl_est_start         = 1'b0;
  assign ctrl_est_lower_half    = 1'b0;
  assign ctrl_est_coarse        = '0;
  assign ctrl_dly_slot_start    = 1'b0;
  assign ctrl_dly_slot_cycle    = '0;
  assign ctrl_dly_desc          = '0;
  assign ctrl_dly_phase         = '0;
  assign ctrl_corr_arm          = 1'b0;
  assign ctrl_corr_keep         = 1'b0;
  assign ctrl_corr_set          = '0;
  assign ctrl_corr_set_id       = '0;
  assign ctrl_cond_dc_freeze    = 1'b0;
  assign ctrl_cond_gain_allow   = 1'b0;
  assign ctrl_eq_loop_clear     = 1'b0;
  assign ctrl_dmp_verdict_valid = 1'b0;
  assign ctrl_dmp_verdict       = '0;
  assign ctrl_regs_sf_boundary  = 1'b0;
  assign ctrl_regs_apply_now    = 1'b0;
  assign ctrl_regs_state        = ST_SEARCH;
  assign ctrl_regs_sf_seq       = '0;
  assign ctrl_regs_est          = '0;
  assign ctrl_regs_sync_found   = 1'b0;
  assign ctrl_regs_est_done     = 1'b0;
  assign ctrl_regs_est_rejected = 1'b0;
  assign ctrl_regs_hdr_ok       = 1'b0;
  assign ctrl_regs_hdr_fail     = 1'b0;
  assign ctrl_regs_slip         = 1'b0;
  assign ctrl_regs_lock_lost    = 1'b0;
  assign ctrl_regs_watchdog     = 1'b0;

endmodule
