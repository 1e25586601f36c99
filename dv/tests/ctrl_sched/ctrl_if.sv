// ============================================================================
// ctrl_if.sv : frame-controller signals seen by the test environment
// ============================================================================

interface ctrl_if (
    input logic clk
);
  import amr_pkg::*;

  logic                        rst_n;
  cfg_ctrl_t                   cfg;
  logic         [ CYCLE_W-1:0] cycle;
  logic                        det_valid;
  det_sync_t                   det_sync;
  logic                        est_start;
  logic                        est_lower_half;
  logic                        est_acquire;
  logic signed  [COARSE_W-1:0] est_coarse;
  logic                        est_valid;
  est_result_t                 est_result;
  logic                        slot_start;
  logic         [ CYCLE_W-1:0] slot_cycle;
  logic         [  LANE_W-1:0] slot_phase;
  slot_desc_t                  slot_desc;
  logic                        corr_arm;
  logic                        corr_keep;
  coef_set_t                   corr_set;
  logic         [         1:0] corr_set_id;
  logic                        dc_freeze;
  logic                        gain_allow;
  logic                        loop_clear;
  logic                        eq_valid;
  eq_status_t                  eq_status;
  timing_t                     eq_timing;
  logic                        ch_valid;
  ch_status_t                  ch_status;
  logic                        hdr_valid;
  hdr_llr_t                    hdr;
  logic                        verdict_valid;
  hdr_verdict_t                verdict;
  logic                        sf_boundary;
  logic                        apply_now;
  ctrl_state_e                 state;
  logic         [SF_SEQ_W-1:0] sf_seq;
  est_result_t                 regs_est;
  logic                        ev_sync_found;
  logic                        ev_est_done;
  logic                        ev_est_rejected;
  logic                        ev_hdr_ok;
  logic                        ev_hdr_fail;
  logic                        ev_slip;
  logic                        ev_lock_lost;
  logic                        ev_watchdog;
  logic                        ev_sym_dropped;
  logic                        win_dropped = 1'b0;
  slot_desc_t                  drop_desc = '0;
  logic                        ev_win_dropped;
  logic                        ev_refresh_skipped;
endinterface
