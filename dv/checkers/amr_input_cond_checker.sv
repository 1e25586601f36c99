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
    input logic signed  [     31:0] dc_re_q,
    input logic signed  [     31:0] dc_im_q
);

  localparam logic signed [2:0] COMP_HIGH = 3'sd2;
  localparam logic signed [2:0] COMP_LOW = -3'sd2;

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
  // Cover points
  // ==========================================================================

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
