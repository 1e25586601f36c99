// ============================================================================
// amr_frame_detect_checker.sv : frame detector assertions
// ============================================================================

module amr_frame_detect_checker
  import amr_pkg::*;
  import amr_det_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      cond_det_valid,
    input logic      det_ctrl_valid,
    input det_sync_t det_ctrl_sync,
    input logic      sync_valid,
    input logic      peak_valid,
    input logic      lag_armed,
    input logic      first_found,
    input logic      det_est_valid
);

  // ==========================================================================
  // Report spacing
  // ==========================================================================

  // Two syncs are at least a segment apart, and a report is one cycle long.
  localparam int unsigned MIN_GAP = PERIOD_BEATS;

  logic [7:0] since_report_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_report_q <= '1;
    end else if (det_ctrl_valid) begin
      since_report_q <= '0;
    end else if (since_report_q != '1) begin
      since_report_q <= since_report_q + 1'b1;
    end
  end

  a_report_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    det_ctrl_valid |-> since_report_q >= 8'(MIN_GAP))
  else $error("amr_frame_detect: two reports within %0d cycles", MIN_GAP);

  a_report_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) det_ctrl_valid |=> !det_ctrl_valid)
  else $error("amr_frame_detect: report longer than one cycle");

  // ==========================================================================
  // Peaks and arming
  // ==========================================================================

  // The dead time keeps two peaks more than one side of the window apart.
  a_peak_gap :
  assert property (@(posedge clk) disable iff (!rst_n) peak_valid |=> !peak_valid [* PEAK_SIDE])
  else $error("amr_frame_detect: peaks closer than %0d beats", PEAK_SIDE + 1);

  a_report_armed :
  assert property (@(posedge clk) disable iff (!rst_n) det_ctrl_valid |-> $past(lag_armed))
  else $error("amr_frame_detect: report without a plateau");

  // ==========================================================================
  // Known values
  // ==========================================================================

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {det_ctrl_valid, peak_valid, lag_armed}
  ))
  else $error("amr_frame_detect: control unknown");

  a_sync_known :
  assert property (@(posedge clk) disable iff (!rst_n) det_ctrl_valid |-> !$isunknown(
      det_ctrl_sync
  ))
  else $error("amr_frame_detect: report fields unknown");

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !det_ctrl_valid)
  else $error("amr_frame_detect: report during reset");

  // ==========================================================================
  // Reports after reset
  // ==========================================================================

  // No report before the conditioning's DC window has filled
  localparam int unsigned WINDOW_BEATS = 290;

  logic [8:0] valid_beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_beats_q <= '0;
    end else if (cond_det_valid && valid_beats_q != 9'(WINDOW_BEATS)) begin
      valid_beats_q <= valid_beats_q + 1'b1;
    end
  end

  a_report_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    det_ctrl_valid |-> valid_beats_q == 9'(WINDOW_BEATS))
  else $error("amr_frame_detect: report less than %0d beats after reset", WINDOW_BEATS);

  // ==========================================================================
  // Estimator stream
  // ==========================================================================

  logic [4:0] since_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset_q <= '0;
    end else if (since_reset_q != '1) begin
      since_reset_q <= since_reset_q + 1'b1;
    end
  end

  a_est_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
    since_reset_q >= 5'(EST_DELAY_CYCLES) |-> det_est_valid == $past(
      cond_det_valid, EST_DELAY_CYCLES
  ))
  else $error("amr_frame_detect: estimator valid not %0d cycles after the input", EST_DELAY_CYCLES);

  a_est_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    since_reset_q < 5'(EST_DELAY_CYCLES) |-> !det_est_valid)
  else $error("amr_frame_detect: estimator valid from before the reset");

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_report :
  cover property (@(posedge clk) disable iff (!rst_n) det_ctrl_valid);

  c_lane7_end :
  cover property (@(posedge clk) disable iff (!rst_n) det_ctrl_valid && det_ctrl_sync.lane == '0);

  c_first_path :
  cover property (@(posedge clk) disable iff (!rst_n) det_ctrl_valid && $past(first_found));

  c_input_gap :
  cover property (@(posedge clk) disable iff (!rst_n) lag_armed && !cond_det_valid);

  c_report_withheld :
  cover property (@(posedge clk) disable iff (!rst_n) sync_valid && !det_ctrl_valid);

endmodule

bind amr_frame_detect amr_frame_detect_checker u_checker (.*);
