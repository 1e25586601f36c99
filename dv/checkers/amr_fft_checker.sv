// ============================================================================
// amr_fft_checker.sv : FFT symbol queue and tone stream assertions
// ============================================================================

module amr_fft_checker
  import amr_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       info_push,
    input logic       info_pop,
    input logic       info_full,
    input logic       info_empty,
    input logic       fft_ch_valid,
    input tone_beat_t fft_ch_beat,
    input logic       fft_regs_overflow
);

  // Read by the testbench so that a failed assertion also fails the test
  int unsigned failures = 0;

  localparam int unsigned LAST_BEAT = TONE_BEATS - 1;

  // ==========================================================================
  // Symbol information queue
  // ==========================================================================

  info_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) info_push |-> !info_full || info_pop)
  else begin
    failures++;
    $error("symbol information queue overflow");
  end

  info_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) info_pop |-> !info_empty)
  else begin
    failures++;
    $error("symbol started with no information queued");
  end

  // ==========================================================================
  // Tone stream
  // ==========================================================================

  tone_symbol_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    fft_ch_valid && fft_ch_beat.first |=>
      (fft_ch_valid && !fft_ch_beat.last && !fft_ch_beat.first) [* LAST_BEAT - 1]
      ##1 (fft_ch_valid && fft_ch_beat.last))
  else begin
    failures++;
    $error("tone symbol not %0d contiguous beats", TONE_BEATS);
  end

  // The framing bits of a beat are never raised without its valid.
  tone_framing_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    fft_ch_beat.first || fft_ch_beat.last |-> fft_ch_valid)
  else begin
    failures++;
    $error("first or last raised without a tone beat");
  end

  tone_info_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    fft_ch_valid && !fft_ch_beat.last |=> !fft_ch_valid || fft_ch_beat.first ||
      $stable(
      fft_ch_beat.info
  ))
  else begin
    failures++;
    $error("symbol information changed inside a symbol");
  end

  overflow_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fft_regs_overflow |=> !fft_regs_overflow)
  else begin
    failures++;
    $error("overflow event longer than one cycle");
  end

endmodule

bind amr_fft amr_fft_checker u_amr_fft_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .info_push        (info_push),
    .info_pop         (info_pop),
    .info_full        (info_full),
    .info_empty       (info_empty),
    .fft_ch_valid     (fft_ch_valid),
    .fft_ch_beat      (fft_ch_beat),
    .fft_regs_overflow(fft_regs_overflow)
);
