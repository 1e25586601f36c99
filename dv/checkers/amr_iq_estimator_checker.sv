// ============================================================================
// amr_iq_estimator_checker.sv : estimator deadline, order and queue checks
// ============================================================================

module amr_iq_estimator_checker
  import amr_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  cond_est_valid,
    input logic                                  ctrl_est_start,
    input logic                                  est_ctrl_valid,
    input est_result_t                           est_ctrl_result,
    input logic                                  pipe_flush,
    input logic                                  capture_core_valid,
    input logic                                  capture_core_first,
    input logic                                  core_bins_valid,
    input logic                                  core_bins_first,
    input logic                                  core_bins_last,
    input logic        [LANES-1:0][FFT_LOG2-1:0] core_bins_k
);

  // ==========================================================================
  // Deadline
  // ==========================================================================

  // Cycles since the last T2 beat entered, or -1 when no pair is pending
  localparam int unsigned PAIR_BEATS = 2 * WIN_CYCLES;

  int beats_q;
  int since_last_q;
  int cut_since_q;

  // A pair whose result is formed in the cycle of a new start still gives
  // that result one cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_q      <= -1;
      since_last_q <= -1;
      cut_since_q  <= -1;
    end else if (ctrl_est_start && cond_est_valid) begin
      beats_q      <= 1;
      since_last_q <= -1;
      cut_since_q  <= since_last_q;
    end else begin
      cut_since_q <= -1;
      if (beats_q > 0 && beats_q < PAIR_BEATS && cond_est_valid) begin
        beats_q <= beats_q + 1;
      end
      if (beats_q == PAIR_BEATS - 1 && cond_est_valid) begin
        since_last_q <= 0;
      end else if (est_ctrl_valid) begin
        since_last_q <= -1;
      end else if (since_last_q >= 0) begin
        since_last_q <= since_last_q + 1;
      end
    end
  end

  a_deadline :
  assert property (@(posedge clk) disable iff (!rst_n) since_last_q <= int'(EST_DEADLINE))
  else $error("amr_iq_estimator: no result within %0d cycles of the last T2 beat", EST_DEADLINE);

  a_result_after_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
    est_ctrl_valid |-> since_last_q >= 0 || cut_since_q >= 0)
  else $error("amr_iq_estimator: result without a complete pair");

  a_single_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) est_ctrl_valid |=> !est_ctrl_valid)
  else $error("amr_iq_estimator: result valid longer than one cycle");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(est_ctrl_valid))
  else $error("amr_iq_estimator: result valid unknown");

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) est_ctrl_valid |-> !$isunknown(
      est_ctrl_result
  ))
  else $error("amr_iq_estimator: result unknown when valid");

  // ==========================================================================
  // Transform feed and output order
  // ==========================================================================

  // No beat reaches the core in the cycle of a flush.
  a_feed_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) capture_core_valid |-> !pipe_flush)
  else $error("amr_iq_estimator: core fed in the cycle of a flush");

  // A flush leaves the transform with no result in flight.
  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_flush |=> !core_bins_valid)
  else $error("amr_iq_estimator: result after a flush");

  a_window_start :
  assert property (@(posedge clk) disable iff (!rst_n) capture_core_first |-> capture_core_valid)
  else $error("amr_iq_estimator: window start without a beat");

  logic [7:0] out_cycle_q;
  logic [7:0] out_cycle;
  logic [7:0] out_reversed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_cycle_q <= '0;
    end else if (core_bins_valid) begin
      out_cycle_q <= out_cycle + 1'b1;
    end
  end

  assign out_cycle = core_bins_first ? '0 : out_cycle_q;

  always_comb begin
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      out_reversed[bit_index] = out_cycle[7-bit_index];
    end
  end

  // The store addresses bins by output cycle alone.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_order
    a_bin_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        core_bins_valid |-> core_bins_k[lane] == {LANE_W'(lane), out_reversed})
    else
      $error(
          "amr_iq_estimator: core lane %0d bin %0d out of the expected order",
          lane,
          core_bins_k[lane]
      );
  end

  a_window_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_bins_valid && core_bins_last |-> out_cycle == '1)
  else $error("amr_iq_estimator: core window end not on its 256th beat");

endmodule

// ============================================================================
// Ratio lane queue
// ============================================================================

module amr_est_ratio_lane_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input logic       valid_s3,
    input logic       valid_s5,
    input logic       recip_valid,
    input logic [2:0] pending_wr_q,
    input logic [2:0] pending_rd_q
);

  int launched_q;
  int queued_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launched_q <= 0;
      queued_q   <= 0;
    end else if (flush) begin
      launched_q <= 0;
      queued_q   <= 0;
    end else begin
      launched_q <= launched_q + int'(valid_s3) - int'(recip_valid);
      queued_q   <= queued_q + int'(valid_s5) - int'(recip_valid);
    end
  end

  // Each reciprocal result must find its numerator already queued.
  a_queue_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) recip_valid |-> queued_q > 0)
  else $error("amr_est_ratio_lane: reciprocal result before its numerator");

  a_queue_depth :
  assert property (@(posedge clk) disable iff (!rst_n) queued_q <= 8 && launched_q <= 8)
  else $error("amr_est_ratio_lane: numerator queue overflow");

  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) 3'(pending_wr_q - pending_rd_q) == 3'(queued_q))
  else $error("amr_est_ratio_lane: queue pointers out of step");

endmodule

bind amr_iq_estimator amr_iq_estimator_checker u_checker (.*);
bind amr_est_ratio_lane amr_est_ratio_lane_checker u_checker (.*);
