// ============================================================================
// amr_frame_ctrl.sv : acquisition states, slot schedule and header check
// ============================================================================

module amr_frame_ctrl
  import amr_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           rst_full_n,
    input  logic                           regs_ctrl_soft_rst,
    input  cfg_ctrl_t                      cfg,
    input  logic                           regs_ctrl_timing_on,
    output logic         [    CYCLE_W-1:0] ctrl_det_cycle,
    input  logic                           det_ctrl_valid,
    input  det_sync_t                      det_ctrl_sync,
    output logic                           ctrl_est_start,
    output logic                           ctrl_est_lower_half,
    output logic signed  [   COARSE_W-1:0] ctrl_est_coarse,
    output logic                           ctrl_est_acquire,
    input  logic                           est_ctrl_valid,
    input  est_result_t                    est_ctrl_result,
    output logic                           ctrl_dly_slot_start,
    output logic         [    CYCLE_W-1:0] ctrl_dly_slot_cycle,
    output logic         [     LANE_W-1:0] ctrl_dly_phase,
    output slot_desc_t                     ctrl_dly_desc,
    output logic                           ctrl_corr_arm,
    output logic                           ctrl_corr_keep,
    output coef_set_t                      ctrl_corr_set,
    output logic         [            1:0] ctrl_corr_set_id,
    output logic                           ctrl_cond_dc_freeze,
    output logic                           ctrl_cond_gain_allow,
    output logic                           ctrl_cond_sync_start,
    output logic                           ctrl_eq_loop_clear,
    input  logic                           eq_ctrl_valid,
    input  eq_status_t                     eq_ctrl_status,
    input  timing_t                        eq_ctrl_timing,
    input  logic                           ch_ctrl_valid,
    input  ch_status_t                     ch_ctrl_status,
    input  logic                           dmp_ctrl_hdr_valid,
    input  hdr_llr_t                       dmp_ctrl_hdr,
    output logic                           ctrl_dmp_verdict_valid,
    output hdr_verdict_t                   ctrl_dmp_verdict,
    output logic                           ctrl_regs_sf_boundary,
    output logic                           ctrl_regs_apply_now,
    output logic                           ctrl_regs_sf_created,
    output logic         [   SF_SEQ_W-1:0] ctrl_regs_sf_created_seq,
    output ctrl_state_e                    ctrl_regs_state,
    output logic         [   SF_SEQ_W-1:0] ctrl_regs_sf_seq,
    output est_result_t                    ctrl_regs_est,
    output logic                           ctrl_regs_sync_found,
    output logic                           ctrl_regs_est_done,
    output logic                           ctrl_regs_est_rejected,
    output logic                           ctrl_regs_hdr_ok,
    output logic                           ctrl_regs_hdr_fail,
    output logic                           ctrl_regs_slip,
    output logic                           ctrl_regs_lock_lost,
    output logic                           ctrl_regs_watchdog,
    input  logic                           dly_ctrl_sym_dropped,
    input  logic                           align_ctrl_sym_dropped,
    input  logic                           fft_ctrl_sym_dropped,
    input  logic                           fft_ctrl_win_dropped,
    input  slot_desc_t                     fft_ctrl_drop_desc,
    input  logic                           dmp_ctrl_sym_valid,
    input  logic                           dmp_ctrl_sym_first,
    input  logic                           obuf_ctrl_sym_dropped,
    input  logic                           axis_ctrl_tvalid,
    input  logic                           axis_ctrl_tready,
    input  logic                           axis_ctrl_tlast,
    input  logic         [AXIS_USER_W-1:0] obuf_ctrl_tuser,
    output logic         [AXIS_USER_W-1:0] ctrl_axis_tuser,
    output logic                           ctrl_regs_sym_dropped,
    output logic                           ctrl_regs_win_dropped,
    output logic                           ctrl_regs_refresh_skipped
);

  localparam logic [CYCLE_W-1:0] EST_MIN_CYCLES = CYCLE_W'(2 * WIN_CYCLES);
  localparam int unsigned EPS_ROUND_HALF = 1 << (EPS_FRAC - COARSE_FRAC - 1);
  localparam int unsigned GAIN_HOLD_W = 10;

  ctrl_state_e               state_q;
  logic                      state_lose_lock;
  logic                      state_has_set_q;
  logic                      state_lock_lost_q;
  logic                      state_watchdog_q;

  // ==========================================================================
  // Timebase and detections
  // ==========================================================================

  logic        [CYCLE_W-1:0] cycle_q;
  logic                      det_valid_q;
  det_sync_t                 det_sync_q;
  logic                      det_hold_c;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + CYCLE_W'(1'b1);
    end
  end

  // A sync reported while the state passes through LOST is kept until SEARCH.
  assign det_hold_c = det_valid_q && (state_q == ST_LOST || state_lose_lock);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_valid_q <= 1'b0;
      det_sync_q  <= '0;
    end else begin
      det_valid_q <= det_ctrl_valid | det_hold_c;
      if (det_ctrl_valid) begin
        det_sync_q <= det_ctrl_sync;
      end
    end
  end

  assign ctrl_det_cycle = cycle_q;

  // ==========================================================================
  // Schedule
  // ==========================================================================

  logic signed [COARSE_W-1:0] mid_coarse_q;
  logic                       sched_est_start;
  logic                       sched_est_far;
  logic                       sched_state_acquire;
  logic                       sched_state_confirm;
  logic                       sched_state_retime;
  logic                       sched_state_far;
  logic                       sched_state_miss;
  logic                       sched_slip_taken;
  logic                       sched_sf_boundary;
  logic                       sched_sync_start;
  logic        [SF_SEQ_W-1:0] sched_sf_seq;
  logic                       sched_hdr_copy_valid;
  logic        [SF_SEQ_W-1:0] sched_hdr_copy_sf_seq;
  logic        [N_DATA_W-1:0] sched_hdr_copy_n_data;
  logic        [         5:0] sched_hdr_copy_mod_mask;
  logic                       sched_gain_block;
  logic                       sched_sym_framed;
  logic                       sched_sym_abandoned;

  amr_ctrl_sched u_sched (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg                    (cfg),
      .timing_enable          (regs_ctrl_timing_on),
      .cycle                  (cycle_q),
      .state                  (state_q),
      .state_lose_lock        (state_lose_lock),
      .det_sched_valid        (det_valid_q & ~det_hold_c),
      .det_sched_sync         (det_sync_q),
      .est_sched_mid_coarse   (mid_coarse_q),
      .eq_sched_timing        (eq_ctrl_timing),
      .eq_sched_valid         (eq_ctrl_valid),
      .eq_sched_status        (eq_ctrl_status),
      .ch_sched_valid         (ch_ctrl_valid),
      .ch_sched_status        (ch_ctrl_status),
      .sched_dly_slot_start   (ctrl_dly_slot_start),
      .sched_dly_slot_cycle   (ctrl_dly_slot_cycle),
      .sched_dly_phase        (ctrl_dly_phase),
      .sched_dly_desc         (ctrl_dly_desc),
      .sched_est_start        (sched_est_start),
      .sched_est_lower_half   (ctrl_est_lower_half),
      .sched_est_coarse       (ctrl_est_coarse),
      .sched_est_far          (sched_est_far),
      .sched_state_acquire    (sched_state_acquire),
      .sched_state_confirm    (sched_state_confirm),
      .sched_state_retime     (sched_state_retime),
      .sched_state_far        (sched_state_far),
      .sched_state_miss       (sched_state_miss),
      .sched_slip_taken       (sched_slip_taken),
      .sched_sf_boundary      (sched_sf_boundary),
      .sched_sync_start       (sched_sync_start),
      .sched_sf_seq           (sched_sf_seq),
      .sched_hdr_copy_valid   (sched_hdr_copy_valid),
      .sched_hdr_copy_sf_seq  (sched_hdr_copy_sf_seq),
      .sched_hdr_copy_n_data  (sched_hdr_copy_n_data),
      .sched_hdr_copy_mod_mask(sched_hdr_copy_mod_mask),
      .sched_gain_block       (sched_gain_block),
      .sched_sym_framed       (sched_sym_framed),
      .sched_sym_abandoned    (sched_sym_abandoned)
  );

  assign ctrl_est_start = sched_est_start;

  // The first capture after SEARCH is the pair of an acquisition. Its
  // estimate takes no loop rate, because the rate held belongs to the
  // previous lock.
  logic acquire_capture_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acquire_capture_q <= 1'b1;
    end else if (state_q == ST_SEARCH) begin
      acquire_capture_q <= 1'b1;
    end else if (sched_est_start) begin
      acquire_capture_q <= 1'b0;
    end
  end

  assign ctrl_est_acquire = acquire_capture_q;

  // ==========================================================================
  // Estimates and corrector arming
  // ==========================================================================

  // A result that arrives before the latest capture could have ended belongs
  // to a capture that the latest one replaced, and is only counted.
  logic                      capture_open_q;
  logic                      capture_far_q;
  logic        [CYCLE_W-1:0] capture_start_q;
  logic        [CYCLE_W-1:0] capture_age_c;
  logic                      est_take_c;
  logic                      est_reject_c;
  logic                      est_valid_q;
  logic                      est_pass_q;
  logic                      est_far_q;
  logic        [        1:0] set_id_q;
  logic signed [    EPS_W:0] eps_round_c;

  always_comb begin
    capture_age_c = cycle_q - capture_start_q;
    est_take_c    = est_ctrl_valid && capture_open_q && capture_age_c >= EST_MIN_CYCLES;
    est_reject_c  = |est_ctrl_result.reject;
    eps_round_c   = (EPS_W + 1)'(est_ctrl_result.eps_hat) + (EPS_W + 1)'(EPS_ROUND_HALF);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_open_q     <= 1'b0;
      capture_far_q      <= 1'b0;
      capture_start_q    <= '0;
      est_valid_q        <= 1'b0;
      est_pass_q         <= 1'b0;
      est_far_q          <= 1'b0;
      set_id_q           <= '0;
      mid_coarse_q       <= '0;
      ctrl_corr_arm      <= 1'b0;
      ctrl_corr_keep     <= 1'b0;
      ctrl_corr_set      <= '0;
      ctrl_corr_set_id   <= '0;
      ctrl_eq_loop_clear <= 1'b0;
    end else begin
      if (sched_est_start) begin
        capture_open_q  <= 1'b1;
        capture_far_q   <= sched_est_far;
        capture_start_q <= cycle_q;
      end else if (est_take_c || state_q == ST_SEARCH || state_q == ST_LOST) begin
        capture_open_q <= 1'b0;
      end

      est_valid_q        <= est_take_c;
      est_pass_q         <= !est_reject_c;
      est_far_q          <= capture_far_q;
      ctrl_corr_arm      <= est_take_c;
      ctrl_eq_loop_clear <= est_take_c & !est_reject_c;
      if (est_take_c) begin
        ctrl_corr_keep <= est_reject_c;
        ctrl_corr_set  <= est_ctrl_result.set;
        if (!est_reject_c) begin
          set_id_q         <= set_id_q + 2'd1;
          ctrl_corr_set_id <= set_id_q + 2'd1;
          mid_coarse_q     <= COARSE_W'(signed'(eps_round_c[EPS_W:EPS_FRAC-COARSE_FRAC]));
        end else begin
          ctrl_corr_set_id <= set_id_q;
        end
      end
    end
  end

  // ==========================================================================
  // Header
  // ==========================================================================

  logic                        hdr_verdict_valid;
  hdr_verdict_t                hdr_verdict;
  logic         [SF_SEQ_W-1:0] acquire_sf_q;
  logic         [SF_SEQ_W-1:0] verdict_age_c;
  logic                        verdict_current_c;

  amr_ctrl_header u_header (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sched_hdr_copy_valid   (sched_hdr_copy_valid),
      .sched_hdr_copy_sf_seq  (sched_hdr_copy_sf_seq),
      .sched_hdr_copy_n_data  (sched_hdr_copy_n_data),
      .sched_hdr_copy_mod_mask(sched_hdr_copy_mod_mask),
      .dmp_hdr_valid          (dmp_ctrl_hdr_valid),
      .dmp_hdr_beat           (dmp_ctrl_hdr),
      .hdr_dmp_verdict_valid  (hdr_verdict_valid),
      .hdr_dmp_verdict        (hdr_verdict)
  );

  // ==========================================================================
  // FFT window drops
  // ==========================================================================

  // A dropped CE window fails the header of its superframe when the verdict
  // comes, so that no data symbol is equalized with the channel of an
  // earlier CE. A dropped HDR window gets a failing verdict of its own, in
  // the first cycle without a verdict of the header check.
  logic                ce_dropped_q;
  logic [SF_SEQ_W-1:0] ce_dropped_sf_q;
  logic                hdr_dropped_q;
  logic [SF_SEQ_W-1:0] hdr_dropped_sf_q;
  logic                drop_ce_c;
  logic                drop_hdr_c;
  logic [SF_SEQ_W-1:0] ce_drop_age_c;
  logic                ce_drop_spent_c;

  always_comb begin
    drop_ce_c       = fft_ctrl_win_dropped && fft_ctrl_drop_desc.slot_type == SLOT_CE;
    drop_hdr_c      = fft_ctrl_win_dropped && fft_ctrl_drop_desc.slot_type == SLOT_HDR;
    ce_drop_age_c   = hdr_verdict.sf_seq - ce_dropped_sf_q;
    ce_drop_spent_c = hdr_verdict_valid && !ce_drop_age_c[SF_SEQ_W-1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_dropped_q     <= 1'b0;
      ce_dropped_sf_q  <= '0;
      hdr_dropped_q    <= 1'b0;
      hdr_dropped_sf_q <= '0;
    end else begin
      if (drop_ce_c) begin
        ce_dropped_q    <= 1'b1;
        ce_dropped_sf_q <= fft_ctrl_drop_desc.sf_seq;
      end else if (ce_drop_spent_c) begin
        ce_dropped_q <= 1'b0;
      end
      if (drop_hdr_c) begin
        hdr_dropped_q    <= 1'b1;
        hdr_dropped_sf_q <= fft_ctrl_drop_desc.sf_seq;
      end else if (!hdr_verdict_valid) begin
        hdr_dropped_q <= 1'b0;
      end
    end
  end

  // The verdict is registered once more so that the comparison stays off
  // the state machine's paths. It still reaches the demapper in time for
  // the first data beat.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_dmp_verdict_valid <= 1'b0;
      ctrl_dmp_verdict       <= '0;
    end else begin
      ctrl_dmp_verdict_valid <= hdr_verdict_valid || hdr_dropped_q;
      if (hdr_verdict_valid) begin
        ctrl_dmp_verdict <= hdr_verdict;
        ctrl_dmp_verdict.ok <= hdr_verdict.ok
                            && !(ce_dropped_q && hdr_verdict.sf_seq == ce_dropped_sf_q);
      end else if (hdr_dropped_q) begin
        ctrl_dmp_verdict        <= '0;
        ctrl_dmp_verdict.sf_seq <= hdr_dropped_sf_q;
      end
    end
  end

  // Every drop is counted, and a midamble pair's skipped refresh once, at
  // its T2 window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_regs_win_dropped     <= 1'b0;
      ctrl_regs_refresh_skipped <= 1'b0;
    end else begin
      ctrl_regs_win_dropped <= fft_ctrl_win_dropped;
      ctrl_regs_refresh_skipped <= fft_ctrl_win_dropped && fft_ctrl_drop_desc.midamble
                                && fft_ctrl_drop_desc.slot_type == SLOT_PAIR2;
    end
  end

  // Only a header of the acquired superframe or a later one ends ACQUIRE.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acquire_sf_q <= '0;
    end else if (state_q != ST_ACQUIRE) begin
      acquire_sf_q <= sched_sf_seq;
    end
  end

  assign verdict_age_c     = ctrl_dmp_verdict.sf_seq - acquire_sf_q;
  assign verdict_current_c = !verdict_age_c[SF_SEQ_W-1];

  // ==========================================================================
  // States
  // ==========================================================================

  // EVM results of data symbols wait for their header's verdict
  logic                evm_state_valid;
  logic                evm_state_loss;
  logic [SF_SEQ_W-1:0] evm_state_sf;
  logic                locked_c;
  logic                state_late_q;
  logic                sync_timed_q;
  logic                evm_late_c;
  logic                hdr_late_c;

  assign locked_c = state_q == ST_ACQUIRE || state_q == ST_TRACK || state_q == ST_HOLDOVER;

  // Sync of the superframe being created confirmed, re-timed or far off
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_timed_q <= 1'b0;
    end else if (!locked_c || sched_sync_start) begin
      sync_timed_q <= 1'b0;
    end else if (sched_state_confirm || sched_state_retime || sched_state_far) begin
      sync_timed_q <= 1'b1;
    end
  end

  // Verdicts of superframes older than the one whose sync was timed
  assign evm_late_c = sync_timed_q && evm_state_sf != sched_sf_seq;
  assign hdr_late_c = sync_timed_q && ctrl_dmp_verdict.sf_seq != sched_sf_seq;

  amr_ctrl_evm u_evm (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .locked            (locked_c),
      .eq_evm_valid      (eq_ctrl_valid),
      .eq_evm_status     (eq_ctrl_status),
      .hdr_evm_valid     (ctrl_dmp_verdict_valid),
      .hdr_evm_verdict   (ctrl_dmp_verdict),
      .state_evm_restart (state_late_q),
      .state_evm_floor_sf(sched_sf_seq),
      .evm_state_valid   (evm_state_valid),
      .evm_state_loss    (evm_state_loss),
      .evm_state_sf      (evm_state_sf)
  );

  amr_ctrl_state u_state (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg                  (cfg),
      .sched_state_acquire  (sched_state_acquire),
      .sched_state_confirm  (sched_state_confirm),
      .sched_state_retime   (sched_state_retime),
      .sched_state_far      (sched_state_far),
      .sched_state_miss     (sched_state_miss),
      .sched_state_est_valid(est_valid_q),
      .sched_state_est_pass (est_pass_q),
      .sched_state_est_far  (est_far_q),
      .hdr_state_valid      (ctrl_dmp_verdict_valid),
      .hdr_state_ok         (ctrl_dmp_verdict.ok),
      .hdr_state_current    (verdict_current_c),
      .hdr_state_late       (hdr_late_c),
      .eq_state_valid       (evm_state_valid),
      .eq_state_evm_loss    (evm_state_loss),
      .eq_state_late        (evm_late_c),
      .state_q              (state_q),
      .state_lose_lock      (state_lose_lock),
      .state_late_q         (state_late_q),
      .state_has_set_q      (state_has_set_q),
      .state_lock_lost_q    (state_lock_lost_q),
      .state_watchdog_q     (state_watchdog_q)
  );

  // ==========================================================================
  // Front-end controls, status and events
  // ==========================================================================

  // Gain steps stay blocked from a sync report until the training pair has
  // left the estimator's capture, which ends at most two slots later. A
  // step before the report cannot be stopped, and lands in the sync slot's
  // first beats, which the DC measurement leaves out.
  localparam logic [GAIN_HOLD_W-1:0] GAIN_HOLD_CYCLES = GAIN_HOLD_W'(2 * SLOT_CYCLES);

  logic [GAIN_HOLD_W-1:0] gain_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_hold_q <= '0;
    end else if (det_ctrl_valid) begin
      gain_hold_q <= GAIN_HOLD_CYCLES;
    end else if (gain_hold_q != '0) begin
      gain_hold_q <= gain_hold_q - GAIN_HOLD_W'(1'b1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_cond_dc_freeze    <= 1'b0;
      ctrl_cond_gain_allow   <= 1'b0;
      ctrl_cond_sync_start   <= 1'b0;
      ctrl_regs_est          <= '0;
      ctrl_regs_sync_found   <= 1'b0;
      ctrl_regs_est_done     <= 1'b0;
      ctrl_regs_est_rejected <= 1'b0;
      ctrl_regs_hdr_ok       <= 1'b0;
      ctrl_regs_hdr_fail     <= 1'b0;
    end else begin
      // The freeze starts with the report, because the state leaves SEARCH
      // only after it and the IIR would otherwise move the loaded mean
      ctrl_cond_dc_freeze <= state_q != ST_SEARCH || det_ctrl_valid || det_valid_q;
      ctrl_cond_gain_allow   <= (state_q == ST_SEARCH || !sched_gain_block) && !det_ctrl_valid
                             && gain_hold_q == '0;
      ctrl_cond_sync_start <= sched_sync_start;
      ctrl_regs_sync_found <= det_ctrl_valid;
      ctrl_regs_est_done <= est_ctrl_valid;
      ctrl_regs_est_rejected <= est_ctrl_valid && est_reject_c;
      ctrl_regs_hdr_ok <= ctrl_dmp_verdict_valid && ctrl_dmp_verdict.ok;
      ctrl_regs_hdr_fail <= ctrl_dmp_verdict_valid && !ctrl_dmp_verdict.ok;
      if (est_ctrl_valid) begin
        ctrl_regs_est <= est_ctrl_result;
      end
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{eq_ctrl_status.desc, eq_ctrl_status.evm, eq_ctrl_status.evm_erase,
                           eq_ctrl_status.pilots_short, eq_ctrl_status.slope, state_has_set_q,
                           eps_round_c[EPS_FRAC-COARSE_FRAC-1:0], fft_ctrl_drop_desc};

  assign ctrl_regs_sf_boundary = sched_sf_boundary;
  assign ctrl_regs_apply_now = !cfg.enable || state_q == ST_SEARCH;
  assign ctrl_regs_sf_created = sched_hdr_copy_valid;
  assign ctrl_regs_sf_created_seq = sched_hdr_copy_sf_seq;
  assign ctrl_regs_state = state_q;
  assign ctrl_regs_slip = sched_slip_taken;
  assign ctrl_regs_lock_lost = state_lock_lost_q;
  assign ctrl_regs_watchdog = state_watchdog_q;

  // ==========================================================================
  // Numbers and drops kept over a soft reset
  // ==========================================================================

  amr_ctrl_account u_account (
      .clk                (clk),
      .rst_n              (rst_full_n),
      .soft_rst           (regs_ctrl_soft_rst),
      .sched_sf_seq       (sched_sf_seq),
      .sched_sym_framed   (sched_sym_framed),
      .sched_sym_abandoned(sched_sym_abandoned),
      .dly_sym_dropped    (dly_ctrl_sym_dropped),
      .align_sym_dropped  (align_ctrl_sym_dropped),
      .fft_sym_dropped    (fft_ctrl_sym_dropped),
      .dmp_sym_valid      (dmp_ctrl_sym_valid),
      .dmp_sym_first      (dmp_ctrl_sym_first),
      .obuf_sym_dropped   (obuf_ctrl_sym_dropped),
      .axis_tvalid        (axis_ctrl_tvalid),
      .axis_tready        (axis_ctrl_tready),
      .axis_tlast         (axis_ctrl_tlast),
      .obuf_axis_tuser    (obuf_ctrl_tuser),
      .account_axis_tuser (ctrl_axis_tuser),
      .account_sf_seq     (ctrl_regs_sf_seq),
      .account_sym_dropped(ctrl_regs_sym_dropped)
  );

endmodule
