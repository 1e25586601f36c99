// ============================================================================
// amr_iq_estimator_checker.sv : estimator deadline, order and sequence checks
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
    input logic        [LANES-1:0][FFT_LOG2-1:0] core_bins_k,
    input logic                                  post_valid,
    input logic                                  edge_check_done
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

  // The noise ratio's mantissa is normalized except at the lowest exponent
  // and for zero.
  a_ratio_normalized :
  assert property (@(posedge clk) disable iff (!rst_n) est_ctrl_valid |->
      est_ctrl_result.noise_ratio[NOISE_RATIO_MANT_W-1] ||
      est_ctrl_result.noise_ratio[NOISE_RATIO_W-1:NOISE_RATIO_MANT_W] == '1 ||
      est_ctrl_result.noise_ratio == '0)
  else $error("amr_iq_estimator: noise ratio mantissa not normalized");

  // The branch test reaches the post stage's reject bits before they are read
  a_edge_ready :
  assert property (@(posedge clk) disable iff (!rst_n) post_valid |-> edge_check_done)
  else $error("amr_iq_estimator: result formed before the branch test");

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

// ============================================================================
// Mean ratio and passes
// ============================================================================

module amr_est_passes_checker #(
    parameter int unsigned VAL_W = 16,
    parameter int unsigned FRAC  = 14
) (
    input logic             clk,
    input logic             post_passes_mean,
    input logic             post_passes_square,
    input logic             post_passes_root_valid,
    input logic [VAL_W-1:0] post_passes_root,
    input logic             post_passes_imag_shift,
    input logic             post_passes_imag,
    input logic             post_passes_beta_sum,
    input logic             post_passes_beta,
    input logic [     31:0] passes_post_root_x
);

  logic [6:0] steps;

  assign steps = {
    post_passes_mean,
    post_passes_square,
    post_passes_root_valid,
    post_passes_imag_shift,
    post_passes_imag,
    post_passes_beta_sum,
    post_passes_beta
  };

  // The steps come from one sequencer state.
  a_one_step :
  assert property (@(posedge clk) |steps |-> $onehot(steps))
  else $error("amr_est_passes: two steps in one cycle");

  // 1 - Im^2 beta is never above one, so neither is its root.
  a_root_operand :
  assert property (@(posedge clk) post_passes_square |=> passes_post_root_x <= 32'(1) << (2 * FRAC))
  else $error("amr_est_passes: square root operand above one");

  a_root_range :
  assert property (@(posedge clk) post_passes_root_valid |-> post_passes_root <= VAL_W'(1) << FRAC)
  else $error("amr_est_passes: square root above one");

  a_beta_after_sum :
  assert property (@(posedge clk) post_passes_beta |-> $past(post_passes_beta_sum))
  else $error("amr_est_passes: beta without its sum");

endmodule

// ============================================================================
// Determinant and coefficients
// ============================================================================

module amr_est_coef_checker (
    input logic clk,
    input logic post_coef_terms,
    input logic post_coef_det,
    input logic post_coef_scale,
    input logic post_coef_round
);

  a_det_after_terms :
  assert property (@(posedge clk) post_coef_det |-> $past(post_coef_terms))
  else $error("amr_est_coef: determinant without its powers");

  a_round_after_scale :
  assert property (@(posedge clk) post_coef_round |-> $past(post_coef_scale))
  else $error("amr_est_coef: rounding without its shift");

  a_one_step :
  assert property (@(posedge clk)
      |{post_coef_terms, post_coef_det, post_coef_scale, post_coef_round}
      |-> $onehot(
      {post_coef_terms, post_coef_det, post_coef_scale, post_coef_round}
  ))
  else $error("amr_est_coef: two steps in one cycle");

endmodule

bind amr_iq_estimator amr_iq_estimator_checker u_checker (.*);
bind amr_est_ratio_lane amr_est_ratio_lane_checker u_checker (.*);
bind amr_est_passes amr_est_passes_checker #(
    .VAL_W(VAL_W),
    .FRAC (FRAC)
) u_checker (.*);
bind amr_est_coef amr_est_coef_checker u_checker (.*);
