// ============================================================================
// amr_ofdm_rx.sv : OFDM receiver baseband, one radio channel
// ============================================================================

module amr_ofdm_rx
  import amr_pkg::*;
  import amr_ch_guard_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Converter and radio
    input  logic [LANES-1:0][ADC_W-1:0] adc_rx_i,
    input  logic [LANES-1:0][ADC_W-1:0] adc_rx_q,
    input  logic [LANES-1:0]            adc_rx_ovr,
    output logic                        rx_radio_gain_req,
    output logic                        rx_radio_gain_down,
    input  logic                        radio_rx_gain_ack,

    // APB4 slave
    input  logic        s_apb_psel,
    input  logic        s_apb_penable,
    input  logic        s_apb_pwrite,
    input  logic [11:0] s_apb_paddr,
    input  logic [31:0] s_apb_pwdata,
    input  logic [ 3:0] s_apb_pstrb,
    input  logic [ 2:0] s_apb_pprot,
    output logic [31:0] s_apb_prdata,
    output logic        s_apb_pready,
    output logic        s_apb_pslverr,
    output logic        irq,

    // AXI4-Stream master
    output logic                   m_axis_tvalid,
    input  logic                   m_axis_tready,
    output logic [AXIS_DATA_W-1:0] m_axis_tdata,
    output logic [AXIS_USER_W-1:0] m_axis_tuser,
    output logic                   m_axis_tlast
);

  // ==========================================================================
  // Resets
  // ==========================================================================

  logic rst_sync_n;
  logic soft_rst_hold;
  logic dp_run;
  logic dp_rst_n;
  logic dp_release;
  logic regs_soft_rst;
  logic regs_soft_rst_next;

  // Every register of the reset release is cleared by rst_n itself, so no
  // clear pin is driven by a gate or by a register of clk.
  amr_reset_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .run_in   (1'b1),
      .rst_n_out(rst_sync_n)
  );

  // The soft reset holds the data path through the data inputs of its
  // release. The bit's next value starts the hold at the edge that completes
  // the write that sets it. The first synchronizer stage takes the hold in
  // place of a stage of synchronization, so the data path still leaves reset
  // at the fifth edge after rst_n and the third after SOFT_RST clears.
  assign soft_rst_hold = regs_soft_rst || regs_soft_rst_next;
  assign dp_run        = rst_sync_n && !soft_rst_hold;

  amr_reset_sync u_dp_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .run_in   (dp_run),
      .rst_n_out(dp_rst_n)
  );

  assign dp_release = dp_rst_n && !soft_rst_hold;

  // Each block takes its reset from a release register of its own, so that
  // the synchronizers reach one register per block and the reset tree of
  // every block is timed in that block's layout. Nothing lies between the
  // register and the block.
  typedef struct packed {
    logic regs;
    logic obuf;
    logic ctrl;
  } full_rst_t;

  typedef struct packed {
    logic cond;
    logic det;
    logic est;
    logic dly;
    logic corr;
    logic align;
    logic fft;
    logic ch;
    logic eq;
    logic dmp;
    logic ctrl;
  } dp_rst_t;

  full_rst_t rst_release_n;
  dp_rst_t   dp_rst_release_n;

  amr_reset_release #(
      .COPIES($bits(full_rst_t))
  ) u_rst_release (
      .clk       (clk),
      .rst_n_in  (rst_n),
      .release_in(rst_sync_n),
      .rst_n_out (rst_release_n)
  );

  amr_reset_release #(
      .COPIES($bits(dp_rst_t))
  ) u_dp_rst_release (
      .clk       (clk),
      .rst_n_in  (rst_n),
      .release_in(dp_release),
      .rst_n_out (dp_rst_release_n)
  );

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  cfg_t                           regs_cfg;
  cfg_eq_t      [    SF_CFGS-1:0] regs_sf_eq;
  cfg_dmp_t     [    SF_CFGS-1:0] regs_sf_dmp;
  status_t                        ctrl_regs_status;
  events_t                        unit_regs_events;

  logic                           cond_dp_valid;
  sample_beat_t                   cond_dp_beat;
  logic         [      LANES-1:0] cond_regs_sat;
  logic                           cond_regs_gain_step;

  logic         [    CYCLE_W-1:0] ctrl_det_cycle;
  logic                           det_ctrl_valid;
  det_sync_t                      det_ctrl_sync;
  logic                           det_cond_armed;
  logic                           det_est_valid;
  sample_beat_t                   det_est_beat;

  logic                           ctrl_est_start;
  logic                           ctrl_est_lower_half;
  logic signed  [   COARSE_W-1:0] ctrl_est_coarse;
  logic                           ctrl_est_acquire;
  logic                           est_ctrl_valid;
  est_result_t                    est_ctrl_result;

  logic                           ctrl_dly_slot_start;
  logic         [    CYCLE_W-1:0] ctrl_dly_slot_cycle;
  slot_desc_t                     ctrl_dly_desc;
  logic         [     LANE_W-1:0] ctrl_dly_phase;
  logic                           dly_corr_valid;
  slot_beat_t                     dly_corr_beat;
  logic                           dly_regs_corrected;
  logic                           dly_regs_uncorrectable;

  logic                           ctrl_corr_arm;
  logic                           ctrl_corr_keep;
  coef_set_t                      ctrl_corr_set;
  logic         [            1:0] ctrl_corr_set_id;
  logic                           corr_align_valid;
  slot_beat_t                     corr_align_beat;

  logic                           align_fft_valid;
  win_beat_t                      align_fft_beat;

  logic                           fft_ch_valid;
  tone_beat_t                     fft_ch_beat;
  logic                           fft_regs_overflow;

  logic                           ch_eq_valid;
  ch_beat_t                       ch_eq_beat;
  guard_band_t                    ch_eq_guard;
  logic                           ch_regs_corrected;
  logic                           ch_regs_uncorrectable;
  logic                           ch_regs_refresh_skipped;

  logic                           ctrl_eq_loop_clear;
  logic                           eq_dmp_valid;
  eq_beat_t                       eq_dmp_beat;
  logic                           eq_corr_delta_valid;
  logic         [      NCO_W-1:0] eq_corr_delta;
  logic                           eq_ctrl_valid;
  eq_status_t                     eq_ctrl_status;
  logic                           eq_ch_ce_lost;
  timing_t                        eq_ctrl_timing;
  logic                           ch_ctrl_valid;
  ch_status_t                     ch_ctrl_status;

  logic                           ctrl_dmp_verdict_valid;
  hdr_verdict_t                   ctrl_dmp_verdict;
  logic                           dmp_ctrl_hdr_valid;
  hdr_llr_t                       dmp_ctrl_hdr;
  logic                           dmp_obuf_valid;
  llr_beat_t                      dmp_obuf_beat;
  logic         [SYM_BEATS_W-1:0] dmp_obuf_sym_beats;
  logic                           dmp_regs_erased;

  logic         [AXIS_USER_W-1:0] obuf_axis_tuser;
  logic                           obuf_regs_delivered;
  logic                           obuf_regs_dropped;

  logic                           ctrl_cond_dc_freeze;
  logic                           ctrl_cond_gain_allow;
  logic                           ctrl_cond_sync_start;
  logic                           ctrl_regs_sf_boundary;
  logic                           ctrl_regs_apply_now;
  logic                           ctrl_regs_sf_created;
  logic         [   SF_SEQ_W-1:0] ctrl_regs_sf_created_seq;
  ctrl_state_e                    ctrl_regs_state;
  logic         [   SF_SEQ_W-1:0] ctrl_regs_sf_seq;
  est_result_t                    ctrl_regs_est;
  logic                           ctrl_regs_sync_found;
  logic                           ctrl_regs_est_done;
  logic                           ctrl_regs_est_rejected;
  logic                           ctrl_regs_hdr_ok;
  logic                           ctrl_regs_hdr_fail;
  logic                           ctrl_regs_slip;
  logic                           ctrl_regs_lock_lost;
  logic                           ctrl_regs_watchdog;
  logic                           ctrl_regs_sym_dropped;
  logic                           dly_ctrl_sym_dropped;
  logic                           align_ctrl_sym_dropped;
  logic                           fft_ctrl_sym_dropped;
  logic                           fft_ctrl_win_dropped;
  slot_desc_t                     fft_ctrl_drop_desc;
  logic                           ctrl_regs_win_dropped;
  logic                           ctrl_regs_refresh_skipped;

  // ==========================================================================
  // Front end
  // ==========================================================================

  amr_input_cond u_input_cond (
      .clk                 (clk),
      .rst_n               (dp_rst_release_n.cond),
      .cfg                 (regs_cfg.cond),
      .adc_cond_i          (adc_rx_i),
      .adc_cond_q          (adc_rx_q),
      .adc_cond_ovr        (adc_rx_ovr),
      .ctrl_cond_dc_freeze (ctrl_cond_dc_freeze),
      .ctrl_cond_sync_start(ctrl_cond_sync_start),
      .det_cond_sync_valid (det_ctrl_valid),
      .det_cond_sync_coarse(det_ctrl_sync.coarse),
      .ctrl_cond_gain_allow(ctrl_cond_gain_allow),
      .det_cond_armed      (det_cond_armed),
      .cond_radio_gain_req (rx_radio_gain_req),
      .cond_radio_gain_down(rx_radio_gain_down),
      .radio_cond_gain_ack (radio_rx_gain_ack),
      .cond_dp_valid       (cond_dp_valid),
      .cond_dp_beat        (cond_dp_beat),
      .cond_regs_sat       (cond_regs_sat),
      .cond_regs_gain_step (cond_regs_gain_step)
  );

  amr_frame_detect u_frame_detect (
      .clk           (clk),
      .rst_n         (dp_rst_release_n.det),
      .cfg           (regs_cfg.det),
      .cond_det_valid(cond_dp_valid),
      .cond_det_beat (cond_dp_beat),
      .ctrl_det_cycle(ctrl_det_cycle),
      .det_ctrl_valid(det_ctrl_valid),
      .det_ctrl_sync (det_ctrl_sync),
      .det_cond_armed(det_cond_armed),
      .det_est_valid (det_est_valid),
      .det_est_beat  (det_est_beat)
  );

  amr_iq_estimator u_iq_estimator (
      .clk                (clk),
      .rst_n              (dp_rst_release_n.est),
      .cfg                (regs_cfg.est),
      .cond_est_valid     (det_est_valid),
      .cond_est_beat      (det_est_beat),
      .ctrl_est_start     (ctrl_est_start),
      .ctrl_est_lower_half(ctrl_est_lower_half),
      .ctrl_est_coarse    (ctrl_est_coarse),
      .ctrl_est_acquire   (ctrl_est_acquire),
      .eq_est_timing      (eq_ctrl_timing),
      .est_ctrl_valid     (est_ctrl_valid),
      .est_ctrl_result    (est_ctrl_result)
  );

  amr_delay_line u_delay_line (
      .clk                   (clk),
      .rst_n                 (dp_rst_release_n.dly),
      .cond_dly_valid        (cond_dp_valid),
      .cond_dly_beat         (cond_dp_beat),
      .ctrl_dly_cycle        (ctrl_det_cycle),
      .ctrl_dly_slot_start   (ctrl_dly_slot_start),
      .ctrl_dly_slot_cycle   (ctrl_dly_slot_cycle),
      .ctrl_dly_phase        (ctrl_dly_phase),
      .ctrl_dly_desc         (ctrl_dly_desc),
      .dly_corr_valid        (dly_corr_valid),
      .dly_corr_beat         (dly_corr_beat),
      .dly_regs_corrected    (dly_regs_corrected),
      .dly_regs_uncorrectable(dly_regs_uncorrectable),
      .dly_ctrl_sym_dropped  (dly_ctrl_sym_dropped)
  );

  amr_corrector u_corrector (
      .clk                (clk),
      .rst_n              (dp_rst_release_n.corr),
      .dly_corr_valid     (dly_corr_valid),
      .dly_corr_beat      (dly_corr_beat),
      .ctrl_corr_arm      (ctrl_corr_arm),
      .ctrl_corr_keep     (ctrl_corr_keep),
      .ctrl_corr_set      (ctrl_corr_set),
      .ctrl_corr_set_id   (ctrl_corr_set_id),
      .eq_corr_delta_valid(eq_corr_delta_valid),
      .eq_corr_delta      (eq_corr_delta),
      .corr_align_valid   (corr_align_valid),
      .corr_align_beat    (corr_align_beat)
  );

  amr_symbol_align u_symbol_align (
      .clk                   (clk),
      .rst_n                 (dp_rst_release_n.align),
      .corr_align_valid      (corr_align_valid),
      .corr_align_beat       (corr_align_beat),
      .align_fft_valid       (align_fft_valid),
      .align_fft_beat        (align_fft_beat),
      .align_ctrl_sym_dropped(align_ctrl_sym_dropped)
  );

  // ==========================================================================
  // Transform and back end
  // ==========================================================================

  amr_fft u_fft (
      .clk                 (clk),
      .rst_n               (dp_rst_release_n.fft),
      .align_fft_valid     (align_fft_valid),
      .align_fft_beat      (align_fft_beat),
      .fft_ch_valid        (fft_ch_valid),
      .fft_ch_beat         (fft_ch_beat),
      .fft_regs_overflow   (fft_regs_overflow),
      .fft_ctrl_sym_dropped(fft_ctrl_sym_dropped),
      .fft_ctrl_win_dropped(fft_ctrl_win_dropped),
      .fft_ctrl_drop_desc  (fft_ctrl_drop_desc)
  );

  amr_channel_est u_channel_est (
      .clk                    (clk),
      .rst_n                  (dp_rst_release_n.ch),
      .sf_cfg                 (regs_sf_eq),
      .sf_dmp                 (regs_sf_dmp),
      .fft_ch_valid           (fft_ch_valid),
      .fft_ch_beat            (fft_ch_beat),
      .ch_eq_valid            (ch_eq_valid),
      .ch_eq_beat             (ch_eq_beat),
      .ch_eq_guard            (ch_eq_guard),
      .ch_regs_corrected      (ch_regs_corrected),
      .ch_regs_uncorrectable  (ch_regs_uncorrectable),
      .ch_regs_refresh_skipped(ch_regs_refresh_skipped),
      .eq_timing              (eq_ctrl_timing),
      .ctrl_ch_set_valid      (ctrl_corr_arm && !ctrl_corr_keep),
      .ctrl_ch_set_id         (ctrl_corr_set_id),
      .ctrl_ch_noise_ratio    (est_ctrl_result.noise_ratio),
      .ctrl_ch_eps_hat        (est_ctrl_result.eps_hat),
      .eq_ctrl_valid          (eq_ctrl_valid),
      .eq_ctrl_status         (eq_ctrl_status),
      .eq_ch_ce_lost          (eq_ch_ce_lost),
      .ch_status_valid        (ch_ctrl_valid),
      .ch_status              (ch_ctrl_status)
  );

  amr_equalizer u_equalizer (
      .clk                (clk),
      .rst_n              (dp_rst_release_n.eq),
      .sf_cfg             (regs_sf_eq),
      .ch_eq_valid        (ch_eq_valid),
      .ch_eq_beat         (ch_eq_beat),
      .ch_eq_guard        (ch_eq_guard),
      .ch_eq_status_valid (ch_ctrl_valid),
      .ch_eq_status       (ch_ctrl_status),
      .ctrl_eq_loop_clear (ctrl_eq_loop_clear),
      .eq_dmp_valid       (eq_dmp_valid),
      .eq_dmp_beat        (eq_dmp_beat),
      .eq_corr_delta_valid(eq_corr_delta_valid),
      .eq_corr_delta      (eq_corr_delta),
      .eq_ctrl_valid      (eq_ctrl_valid),
      .eq_ctrl_status     (eq_ctrl_status),
      .eq_ch_ce_lost      (eq_ch_ce_lost),
      .eq_timing          (eq_ctrl_timing)
  );

  amr_demapper u_demapper (
      .clk                   (clk),
      .rst_n                 (dp_rst_release_n.dmp),
      .sf_cfg                (regs_sf_dmp),
      .eq_dmp_valid          (eq_dmp_valid),
      .eq_dmp_beat           (eq_dmp_beat),
      .ctrl_dmp_verdict_valid(ctrl_dmp_verdict_valid),
      .ctrl_dmp_verdict      (ctrl_dmp_verdict),
      .ctrl_dmp_set_valid    (ctrl_corr_arm && !ctrl_corr_keep),
      .ctrl_dmp_set_id       (ctrl_corr_set_id),
      .ctrl_dmp_eps_hat      (est_ctrl_result.eps_hat),
      .dmp_ctrl_hdr_valid    (dmp_ctrl_hdr_valid),
      .dmp_ctrl_hdr          (dmp_ctrl_hdr),
      .dmp_obuf_valid        (dmp_obuf_valid),
      .dmp_obuf_beat         (dmp_obuf_beat),
      .dmp_obuf_sym_beats    (dmp_obuf_sym_beats),
      .dmp_regs_erased       (dmp_regs_erased)
  );

  // The output stage keeps the full reset so that a soft reset can close an
  // open packet instead of withdrawing TVALID.
  amr_out_buffer u_out_buffer (
      .clk                (clk),
      .rst_n              (rst_release_n.obuf),
      .soft_rst           (regs_soft_rst),
      .dmp_obuf_valid     (dmp_obuf_valid),
      .dmp_obuf_beat      (dmp_obuf_beat),
      .dmp_obuf_sym_beats (dmp_obuf_sym_beats),
      .m_axis_tvalid      (m_axis_tvalid),
      .m_axis_tready      (m_axis_tready),
      .m_axis_tdata       (m_axis_tdata),
      .m_axis_tuser       (obuf_axis_tuser),
      .m_axis_tlast       (m_axis_tlast),
      .obuf_regs_delivered(obuf_regs_delivered),
      .obuf_regs_dropped  (obuf_regs_dropped)
  );

  // ==========================================================================
  // Control and registers
  // ==========================================================================

  amr_frame_ctrl u_frame_ctrl (
      .clk                      (clk),
      .rst_n                    (dp_rst_release_n.ctrl),
      .rst_full_n               (rst_release_n.ctrl),
      .regs_ctrl_soft_rst       (regs_soft_rst),
      .cfg                      (regs_cfg.ctrl),
      .regs_ctrl_timing_on      (regs_cfg.eq.timing_enable),
      .ctrl_det_cycle           (ctrl_det_cycle),
      .det_ctrl_valid           (det_ctrl_valid),
      .det_ctrl_sync            (det_ctrl_sync),
      .ctrl_est_start           (ctrl_est_start),
      .ctrl_est_lower_half      (ctrl_est_lower_half),
      .ctrl_est_coarse          (ctrl_est_coarse),
      .ctrl_est_acquire         (ctrl_est_acquire),
      .est_ctrl_valid           (est_ctrl_valid),
      .est_ctrl_result          (est_ctrl_result),
      .ctrl_dly_slot_start      (ctrl_dly_slot_start),
      .ctrl_dly_slot_cycle      (ctrl_dly_slot_cycle),
      .ctrl_dly_phase           (ctrl_dly_phase),
      .ctrl_dly_desc            (ctrl_dly_desc),
      .ctrl_corr_arm            (ctrl_corr_arm),
      .ctrl_corr_keep           (ctrl_corr_keep),
      .ctrl_corr_set            (ctrl_corr_set),
      .ctrl_corr_set_id         (ctrl_corr_set_id),
      .ctrl_cond_dc_freeze      (ctrl_cond_dc_freeze),
      .ctrl_cond_gain_allow     (ctrl_cond_gain_allow),
      .ctrl_cond_sync_start     (ctrl_cond_sync_start),
      .ctrl_eq_loop_clear       (ctrl_eq_loop_clear),
      .eq_ctrl_valid            (eq_ctrl_valid),
      .eq_ctrl_status           (eq_ctrl_status),
      .eq_ctrl_timing           (eq_ctrl_timing),
      .ch_ctrl_valid            (ch_ctrl_valid),
      .ch_ctrl_status           (ch_ctrl_status),
      .dmp_ctrl_hdr_valid       (dmp_ctrl_hdr_valid),
      .dmp_ctrl_hdr             (dmp_ctrl_hdr),
      .ctrl_dmp_verdict_valid   (ctrl_dmp_verdict_valid),
      .ctrl_dmp_verdict         (ctrl_dmp_verdict),
      .ctrl_regs_sf_boundary    (ctrl_regs_sf_boundary),
      .ctrl_regs_apply_now      (ctrl_regs_apply_now),
      .ctrl_regs_sf_created     (ctrl_regs_sf_created),
      .ctrl_regs_sf_created_seq (ctrl_regs_sf_created_seq),
      .ctrl_regs_state          (ctrl_regs_state),
      .ctrl_regs_sf_seq         (ctrl_regs_sf_seq),
      .ctrl_regs_est            (ctrl_regs_est),
      .ctrl_regs_sync_found     (ctrl_regs_sync_found),
      .ctrl_regs_est_done       (ctrl_regs_est_done),
      .ctrl_regs_est_rejected   (ctrl_regs_est_rejected),
      .ctrl_regs_hdr_ok         (ctrl_regs_hdr_ok),
      .ctrl_regs_hdr_fail       (ctrl_regs_hdr_fail),
      .ctrl_regs_slip           (ctrl_regs_slip),
      .ctrl_regs_lock_lost      (ctrl_regs_lock_lost),
      .ctrl_regs_watchdog       (ctrl_regs_watchdog),
      .dly_ctrl_sym_dropped     (dly_ctrl_sym_dropped),
      .align_ctrl_sym_dropped   (align_ctrl_sym_dropped),
      .fft_ctrl_sym_dropped     (fft_ctrl_sym_dropped),
      .fft_ctrl_win_dropped     (fft_ctrl_win_dropped),
      .fft_ctrl_drop_desc       (fft_ctrl_drop_desc),
      .dmp_ctrl_sym_valid       (dmp_obuf_valid),
      .dmp_ctrl_sym_first       (dmp_obuf_beat.user.first),
      .obuf_ctrl_sym_dropped    (obuf_regs_dropped),
      .axis_ctrl_tvalid         (m_axis_tvalid),
      .axis_ctrl_tready         (m_axis_tready),
      .axis_ctrl_tlast          (m_axis_tlast),
      .obuf_ctrl_tuser          (obuf_axis_tuser),
      .ctrl_axis_tuser          (m_axis_tuser),
      .ctrl_regs_sym_dropped    (ctrl_regs_sym_dropped),
      .ctrl_regs_win_dropped    (ctrl_regs_win_dropped),
      .ctrl_regs_refresh_skipped(ctrl_regs_refresh_skipped)
  );

  // Status and events
  always_comb begin
    ctrl_regs_status                    = '0;
    ctrl_regs_status.state              = ctrl_regs_state;
    ctrl_regs_status.sf_seq             = ctrl_regs_sf_seq;
    ctrl_regs_status.est                = ctrl_regs_est;
    ctrl_regs_status.evm                = eq_ctrl_status.evm;
    ctrl_regs_status.loop_delta         = eq_corr_delta;

    unit_regs_events                    = '0;
    unit_regs_events.sat_lanes          = cond_regs_sat;
    unit_regs_events.gain_step          = cond_regs_gain_step;
    unit_regs_events.sync_found         = ctrl_regs_sync_found;
    unit_regs_events.est_done           = ctrl_regs_est_done;
    unit_regs_events.est_rejected       = ctrl_regs_est_rejected;
    unit_regs_events.dly_corrected      = dly_regs_corrected;
    unit_regs_events.dly_uncorrectable  = dly_regs_uncorrectable;
    unit_regs_events.fft_overflow       = fft_regs_overflow;
    unit_regs_events.ch_corrected       = ch_regs_corrected;
    unit_regs_events.ch_uncorrectable   = ch_regs_uncorrectable;
    unit_regs_events.ch_refresh_skipped = ch_regs_refresh_skipped | ctrl_regs_refresh_skipped;
    unit_regs_events.sym_erased         = dmp_regs_erased;
    unit_regs_events.hdr_ok             = ctrl_regs_hdr_ok;
    unit_regs_events.hdr_fail           = ctrl_regs_hdr_fail;
    unit_regs_events.slip               = ctrl_regs_slip;
    unit_regs_events.sym_delivered      = obuf_regs_delivered;
    unit_regs_events.sym_dropped        = ctrl_regs_sym_dropped;
    unit_regs_events.lock_lost          = ctrl_regs_lock_lost;
    unit_regs_events.watchdog           = ctrl_regs_watchdog;
  end

  // The units behind the delay line take these groups from the copies by
  // superframe instead.
  logic unused_cfg;
  assign unused_cfg = ^{regs_cfg.eq, regs_cfg.dmp};

  amr_regs u_regs (
      .clk                     (clk),
      .rst_n                   (rst_release_n.regs),
      .s_apb_psel              (s_apb_psel),
      .s_apb_penable           (s_apb_penable),
      .s_apb_pwrite            (s_apb_pwrite),
      .s_apb_paddr             (s_apb_paddr),
      .s_apb_pwdata            (s_apb_pwdata),
      .s_apb_pstrb             (s_apb_pstrb),
      .s_apb_pprot             (s_apb_pprot),
      .s_apb_prdata            (s_apb_prdata),
      .s_apb_pready            (s_apb_pready),
      .s_apb_pslverr           (s_apb_pslverr),
      .regs_cfg                (regs_cfg),
      .regs_sf_eq              (regs_sf_eq),
      .regs_sf_dmp             (regs_sf_dmp),
      .regs_soft_rst           (regs_soft_rst),
      .regs_soft_rst_next      (regs_soft_rst_next),
      .ctrl_regs_sf_boundary   (ctrl_regs_sf_boundary),
      .ctrl_regs_apply_now     (ctrl_regs_apply_now),
      .ctrl_regs_sf_created    (ctrl_regs_sf_created),
      .ctrl_regs_sf_created_seq(ctrl_regs_sf_created_seq),
      .ctrl_regs_status        (ctrl_regs_status),
      .unit_regs_events        (unit_regs_events),
      .ctrl_regs_win_dropped   (ctrl_regs_win_dropped),
      .regs_irq                (irq)
  );

endmodule
