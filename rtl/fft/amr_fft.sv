// ============================================================================
// amr_fft.sv : data-path FFT with active-tone output buffer
// ============================================================================

module amr_fft
  import amr_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       align_fft_valid,
    input  win_beat_t  align_fft_beat,
    output logic       fft_ch_valid,
    output tone_beat_t fft_ch_beat,
    output logic       fft_regs_overflow
);

  assign fft_ch_valid      = 1'b0;
  assign fft_ch_beat       = '0;
  assign fft_regs_overflow = 1'b0;

endmodule
