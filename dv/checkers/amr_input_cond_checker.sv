// ============================================================================
// amr_input_cond_checker.sv : input conditioning assertions
// ============================================================================

module amr_input_cond_checker
  import amr_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input cfg_cond_t                cfg,
    input logic                     ctrl_cond_dc_freeze,
    input logic                     ctrl_cond_sync_start,
    input logic                     det_cond_sync_valid,
    input logic signed  [     11:0] det_cond_sync_coarse,
    input logic                     ctrl_cond_gain_allow,
    input logic                     det_cond_armed,
    input logic                     cond_radio_gain_req,
    input logic                     cond_radio_gain_down,
    input logic                     radio_cond_gain_ack,
    input logic                     cond_dp_valid,
    input sample_beat_t             cond_dp_beat,
    input logic         [LANES-1:0] cond_regs_sat,
    input logic                     cond_regs_gain_step,
    input logic signed  [      2:0] comp_s1_q,
    input logic                     step_acked,
    input logic                     step_land_q,
    input logic                     dc_report,
    input logic                     dc_keep,
    input logic                     fit_start,
    input logic                     fit_valid,
    input logic                     dc_load,
    input logic                     dc_pending_q,
    input logic signed  [     31:0] fit_dc_re,
    input logic signed  [     31:0] fit_dc_im,
    input logic signed  [     31:0] dc_re_q,
    input logic signed  [     31:0] dc_im_q
);

  localparam logic signed [2:0] COMP_HIGH = 3'sd2;
  localparam logic signed [2:0] COMP_LOW = -3'sd2;
  localparam int unsigned FIT_DELAY = 16;
  localparam logic signed [31:0] DC_HIGH = 32'sd2047 <<< 20;

  // Checks start at the first clock edge that sees the unit in reset. At the
  // top level the unit's reset arrives through a register, so the edges
  // before it see the random start state.
  bit reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  wire checks_off = !rst_n || !reset_seen;

  // ==========================================================================
  // Gain-step handshake
  // ==========================================================================

  logic [15:0] settle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (cond_radio_gain_req && radio_cond_gain_ack) begin
      settle_q <= cfg.gain_settle;
    end else if (settle_q != '0) begin
      settle_q <= settle_q - 1'b1;
    end
  end

  a_req_held :
  assert property (@(posedge clk) disable iff (checks_off)
    cond_radio_gain_req && !radio_cond_gain_ack |=> cond_radio_gain_req && $stable(
      cond_radio_gain_down
  ))
  else $error("amr_input_cond: request dropped or direction changed before the acknowledge");

  a_req_released :
  assert property (@(posedge clk) disable iff (checks_off)
    cond_radio_gain_req && radio_cond_gain_ack |=> !cond_radio_gain_req)
  else $error("amr_input_cond: request held after its acknowledge");

  a_settle :
  assert property (@(posedge clk) disable iff (checks_off) $rose(
      cond_radio_gain_req
  ) |-> $past(
      settle_q
  ) == '0)
  else $error("amr_input_cond: request inside the settle time");

  a_allowed :
  assert property (@(posedge clk) disable iff (checks_off) $rose(
      cond_radio_gain_req
  ) |-> $past(
      ctrl_cond_gain_allow && cfg.gain_step_enable
  ))
  else $error("amr_input_cond: request while not allowed");

  a_armed_hold :
  assert property (@(posedge clk) disable iff (checks_off) $rose(
      cond_radio_gain_req
  ) |-> $past(
      !det_cond_armed
  ))
  else $error("amr_input_cond: request while the detector is armed");

  a_step_event :
  assert property (@(posedge clk) disable iff (checks_off) cond_regs_gain_step == $past(
      cond_radio_gain_req && radio_cond_gain_ack
  ))
  else $error("amr_input_cond: gain-step event does not match an acknowledged request");

  // ==========================================================================
  // Step compensation
  // ==========================================================================

  a_comp_range :
  assert property (@(posedge clk) disable iff (checks_off)
    comp_s1_q >= COMP_LOW && comp_s1_q <= COMP_HIGH)
  else $error("amr_input_cond: compensation exponent out of range");

  a_comp_bound :
  assert property (@(posedge clk) disable iff (checks_off) $rose(
      cond_radio_gain_req
  ) && $past(
      ctrl_cond_dc_freeze
  ) |-> $past(
      cond_radio_gain_down ? comp_s1_q != COMP_HIGH : comp_s1_q != COMP_LOW
  ))
  else $error("amr_input_cond: request past the compensation bound");

  a_comp_sync_start :
  assert property (@(posedge clk) disable iff (checks_off)
    ctrl_cond_sync_start && !step_acked |=> comp_s1_q == '0)
  else $error("amr_input_cond: compensation not cleared at a sync slot");

  a_comp_search_raise :
  assert property (@(posedge clk) disable iff (checks_off) $rose(
      cond_radio_gain_req
  ) && !$past(
      ctrl_cond_dc_freeze
  ) |-> comp_s1_q == '0)
  else $error("amr_input_cond: compensation not cleared at a request in search");

  a_comp_held :
  assert property (@(posedge clk) disable iff (checks_off)
    !step_acked && !ctrl_cond_sync_start && ctrl_cond_dc_freeze |=> $stable(
      comp_s1_q
  ))
  else $error("amr_input_cond: compensation changed without a step or a sync slot");

  a_comp_step :
  assert property (@(posedge clk) disable iff (checks_off)
    step_acked && !ctrl_cond_sync_start
    |=> comp_s1_q == $past(
      comp_s1_q
  ) + ($past(
      cond_radio_gain_down
  ) ? 3'sd1 : -3'sd1))
  else $error("amr_input_cond: compensation not moved by a step");

  a_dc_kept :
  assert property (@(posedge clk) disable iff (checks_off)
    dc_report && dc_keep && !step_land_q && cfg.dc_enable |=> $stable(
      dc_re_q
  ) && $stable(
      dc_im_q
  ))
  else $error("amr_input_cond: report inside the keep time changed the DC estimate");

  // ==========================================================================
  // Stream
  // ==========================================================================

  a_valid_stays :
  assert property (@(posedge clk) disable iff (checks_off) cond_dp_valid |=> cond_dp_valid)
  else $error("amr_input_cond: valid dropped");

  a_unc_clear :
  assert property (@(posedge clk) disable iff (checks_off) cond_dp_valid |-> cond_dp_beat.unc == '0)
  else $error("amr_input_cond: unc set");

  a_sat_events :
  assert property (@(posedge clk) disable iff (checks_off)
    cond_regs_sat == (cond_dp_valid ? cond_dp_beat.sat : '0))
  else $error("amr_input_cond: saturation events do not match the flags");

  a_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {cond_dp_valid, cond_radio_gain_req, cond_radio_gain_down, cond_regs_sat, cond_regs_gain_step}
  ))
  else $error("amr_input_cond: control unknown");

  a_beat_known :
  assert property (@(posedge clk) disable iff (checks_off) cond_dp_valid |-> !$isunknown(
      cond_dp_beat
  ))
  else $error("amr_input_cond: valid beat unknown");

  // ==========================================================================
  // Sync reports
  // ==========================================================================

  a_report_spacing :
  assert property (@(posedge clk) disable iff (checks_off)
    det_cond_sync_valid |=> !det_cond_sync_valid [* 31])
  else $error("amr_input_cond: sync reports closer than 32 cycles");

  a_report_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {det_cond_sync_valid, ctrl_cond_dc_freeze, det_cond_armed}
  ))
  else $error("amr_input_cond: sync report or freeze unknown");

  // ==========================================================================
  // Sync-slot fit
  // ==========================================================================

  a_fit_delay :
  assert property (@(posedge clk) disable iff (!rst_n) fit_valid == $past(fit_start, FIT_DELAY))
  else $error("amr_input_cond: fit result not exactly 16 cycles after its report");

  a_fit_alone :
  assert property (@(posedge clk) disable iff (!rst_n) fit_start |=> !fit_start [* FIT_DELAY])
  else $error("amr_input_cond: report while the fit of the last one runs");

  a_load_from_fit :
  assert property (@(posedge clk) disable iff (!rst_n) dc_load |-> fit_valid && dc_pending_q)
  else $error("amr_input_cond: estimate loaded without a pending fit");

  a_report_kept :
  assert property (@(posedge clk) disable iff (!rst_n) dc_report && dc_keep |=> !dc_pending_q)
  else $error("amr_input_cond: report inside the keep time left a load pending");

  a_step_drops_load :
  assert property (@(posedge clk) disable iff (!rst_n) step_land_q && !dc_report |=> !dc_pending_q)
  else $error("amr_input_cond: step during the fit left its load pending");

  a_load_value :
  assert property (@(posedge clk) disable iff (!rst_n)
    dc_load && !step_land_q && cfg.dc_enable |=> dc_re_q == $past(
      fit_dc_re
  ) && dc_im_q == $past(
      fit_dc_im
  ))
  else $error("amr_input_cond: loaded estimate differs from the fit");

  a_fit_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    fit_valid |-> fit_dc_re <= DC_HIGH && fit_dc_im <= DC_HIGH)
  else $error("amr_input_cond: fit outside the range of the lane mean");

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_fit_loaded :
  cover property (@(posedge clk) disable iff (!rst_n)
    dc_report && !dc_keep && cfg.dc_enable
      && (det_cond_sync_coarse >= 12'sd80 || det_cond_sync_coarse <= -12'sd80));

  c_mean_loaded :
  cover property (@(posedge clk) disable iff (!rst_n)
    dc_report && !dc_keep && cfg.dc_enable
      && det_cond_sync_coarse < 12'sd80 && det_cond_sync_coarse > -12'sd80);

  c_fit_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) dc_pending_q && step_land_q);

  c_report_frozen :
  cover property (@(posedge clk) disable iff (checks_off)
    det_cond_sync_valid && ctrl_cond_dc_freeze && cfg.dc_enable);

  c_report_search :
  cover property (@(posedge clk) disable iff (checks_off)
    det_cond_sync_valid && !ctrl_cond_dc_freeze && cfg.dc_enable);

  c_step_down :
  cover property (@(posedge clk) disable iff (checks_off)
    cond_radio_gain_req && cond_radio_gain_down && radio_cond_gain_ack);

  c_step_up :
  cover property (@(posedge clk) disable iff (checks_off)
    cond_radio_gain_req && !cond_radio_gain_down && radio_cond_gain_ack);

  c_report_kept :
  cover property (@(posedge clk) disable iff (checks_off) dc_report && dc_keep && cfg.dc_enable);

  c_comp_bound :
  cover property (@(posedge clk) disable iff (checks_off)
    ctrl_cond_dc_freeze && (comp_s1_q == COMP_HIGH || comp_s1_q == COMP_LOW));

  c_lone_ack :
  cover property (@(posedge clk) disable iff (checks_off) !cond_radio_gain_req && radio_cond_gain_ack);

endmodule

bind amr_input_cond amr_input_cond_checker u_checker (.*);
