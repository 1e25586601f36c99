// ============================================================================
// amr_channel_est_checker.sv : channel estimator stream and store rules
// ============================================================================

module amr_channel_est_checker
  import amr_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            fft_ch_valid,
    input tone_beat_t                      fft_ch_beat,
    input logic                            ch_eq_valid,
    input ch_beat_t                        ch_eq_beat,
    input logic       [TONES_PER_BEAT-1:0] store_wr,
    input logic       [TONES_PER_BEAT-1:0] store_rd,
    input logic                            smooth_valid,
    input logic                            refresh_rd,
    input logic                            ce_start,
    input logic                            noise_publish,
    input logic                            residual_done,
    input logic                            sigma_ready,
    input logic                            eq_ch_ce_lost,
    input logic                            ce_valid
);

  // ==========================================================================
  // Input stream
  // ==========================================================================

  // Beats of a symbol arrive back to back, 280 of them
  logic [8:0] beats_q;
  logic       open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_q <= '0;
      open_q  <= 1'b0;
    end else if (fft_ch_valid) begin
      beats_q <= fft_ch_beat.first ? 9'd1 : beats_q + 9'd1;
      open_q  <= !fft_ch_beat.last;
    end
  end

  a_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) open_q |-> fft_ch_valid);

  a_symbol_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_ch_valid && fft_ch_beat.last |-> (fft_ch_beat.first ? 9'd1 : beats_q + 9'd1) == 9'(TONE_BEATS));

  a_first_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_ch_valid && !open_q |-> fft_ch_beat.first);

  // ==========================================================================
  // Store and pipeline sharing
  // ==========================================================================

  // Bank writes and bank reads never meet, so no read is dropped. Pilot
  // flops take both in one cycle.
  a_store_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(|store_wr && |store_rd));

  a_ramp_path_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(smooth_valid && refresh_rd));

  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n) ch_eq_valid |-> !$isunknown(
      ch_eq_beat.tones
  ));

  a_figures_known :
  assert property (@(posedge clk) disable iff (!rst_n) ch_eq_valid |-> !$isunknown(
      {ch_eq_beat.noise_var, ch_eq_beat.distortion, ch_eq_beat.smoothed}
  ));

  // ==========================================================================
  // Noise figures
  // ==========================================================================

  // A CE symbol's figures are published before the first beat of any header
  // leaves, so a header right behind the CE symbol is equalized with them.
  logic figures_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      figures_pending_q <= 1'b0;
    end else if (ce_start) begin
      figures_pending_q <= 1'b1;
    end else if (noise_publish) begin
      figures_pending_q <= 1'b0;
    end
  end

  a_figures_before_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      ch_eq_valid && ch_eq_beat.tones.first && ch_eq_beat.tones.info.desc.slot_type == SLOT_HDR
      |-> !figures_pending_q);

  a_sigma_before_residual :
  assert property (@(posedge clk) disable iff (!rst_n) residual_done |-> sigma_ready);

  // ==========================================================================
  // Channel given up at a header
  // ==========================================================================

  // The loss waits at most for the end of the symbol in progress, and only a
  // CE symbol that starts meanwhile can cancel it.
  a_header_loss_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
      eq_ch_ce_lost |-> ##[1:TONE_BEATS + 2] !ce_valid || ce_start);

  c_header_loss :
  cover property (@(posedge clk) disable iff (!rst_n) eq_ch_ce_lost && ce_valid);

endmodule

bind amr_channel_est amr_channel_est_checker u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .fft_ch_valid (fft_ch_valid),
    .fft_ch_beat  (fft_ch_beat),
    .ch_eq_valid  (ch_eq_valid),
    .ch_eq_beat   (ch_eq_beat),
    .store_wr     (st_wr_valid & ~st_pilot),
    .store_rd     (rd_valid & ~rd_pilot),
    .smooth_valid (smooth_valid),
    .refresh_rd   (refresh_valid),
    .ce_start     (ce_start),
    .noise_publish(noise_publish),
    .residual_done(u_noise.res_done_q),
    .sigma_ready  (u_noise.sigma_ready_q),
    .eq_ch_ce_lost(eq_ch_ce_lost),
    .ce_valid     (ce_valid_q)
);
