// ============================================================================
// amr_delay_line_checker.sv : marker and stream assertions for amr_delay_line
// ============================================================================

module amr_delay_line_checker
  import amr_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     cond_dly_valid,
    input logic       [CYCLE_W-1:0] ctrl_dly_cycle,
    input logic                     ctrl_dly_slot_start,
    input logic       [CYCLE_W-1:0] ctrl_dly_slot_cycle,
    input logic                     dly_corr_valid,
    input slot_beat_t               dly_corr_beat,
    input logic                     dly_regs_corrected,
    input logic                     dly_regs_uncorrectable,
    input logic                     head_stale
);

  localparam int unsigned MARKER_LATE_MAX = 1100;

  logic                 seen_q;
  logic                 started_q;
  logic                 in_seen_q;
  logic                 out_seen_q;
  logic   [CYCLE_W-1:0] prev_cycle_q;
  logic   [CYCLE_W-1:0] last_cycle_q;
  logic   [CYCLE_W-1:0] issue_distance;

  // Stamps are ordered as times on the checker's own cycle count, so that
  // the order also holds after 2^15 cycles or more without a marker.
  longint               now;
  longint               stamp_time;
  longint               last_time;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q       <= 1'b0;
      started_q    <= 1'b0;
      in_seen_q    <= 1'b0;
      out_seen_q   <= 1'b0;
      prev_cycle_q <= '0;
      last_cycle_q <= '0;
      now          <= 0;
    end else begin
      now          <= now + 1;
      started_q    <= 1'b1;
      in_seen_q    <= in_seen_q || cond_dly_valid;
      out_seen_q   <= out_seen_q || dly_corr_valid;
      prev_cycle_q <= ctrl_dly_cycle;
      if (ctrl_dly_slot_start) begin
        seen_q       <= 1'b1;
        last_cycle_q <= ctrl_dly_slot_cycle;
        last_time    <= stamp_time;
      end
    end
  end

  assign issue_distance = ctrl_dly_cycle - ctrl_dly_slot_cycle;
  assign stamp_time     = now - longint'(signed'(issue_distance));

  // ==========================================================================
  // Input rules
  // ==========================================================================

  a_cycle_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    started_q |-> ctrl_dly_cycle == prev_cycle_q + 1'b1)
  else $error("amr_delay_line: cycle counter did not advance by one");

  a_input_steady :
  assert property (@(posedge clk) disable iff (!rst_n) in_seen_q |-> cond_dly_valid)
  else $error("amr_delay_line: input valid dropped while running");

  a_marker_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_dly_slot_start && seen_q |-> stamp_time > last_time)
  else $error("amr_delay_line: marker stamp %0d not after %0d", ctrl_dly_slot_cycle, last_cycle_q);

  a_marker_late :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_dly_slot_start |-> issue_distance[CYCLE_W-1] || issue_distance <= CYCLE_W'(MARKER_LATE_MAX))
  else
    $error(
        "amr_delay_line: marker for stamp %0d issued %0d cycles late",
        ctrl_dly_slot_cycle,
        issue_distance
    );

  a_no_stale :
  assert property (@(posedge clk) disable iff (!rst_n) !head_stale)
  else $error("amr_delay_line: a marker passed its beat and was dropped");

  // ==========================================================================
  // Output rules
  // ==========================================================================

  a_valid_steady :
  assert property (@(posedge clk) disable iff (!rst_n) out_seen_q |-> dly_corr_valid)
  else $error("amr_delay_line: output valid dropped");

  a_start_valid :
  assert property (@(posedge clk) disable iff (!rst_n) dly_corr_beat.slot_start |-> dly_corr_valid)
  else $error("amr_delay_line: slot start on an invalid beat");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {dly_corr_valid, dly_corr_beat.slot_start, dly_regs_corrected, dly_regs_uncorrectable}
  ))
  else $error("amr_delay_line: control output unknown");

  a_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) dly_corr_valid |-> !$isunknown(
      dly_corr_beat.beat
  ))
  else $error("amr_delay_line: valid beat holds unknown bits");

endmodule

bind amr_delay_line amr_delay_line_checker u_checker (.*);
