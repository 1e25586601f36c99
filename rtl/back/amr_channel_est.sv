// ============================================================================
// amr_channel_est.sv : least-squares channel estimate and store
// ============================================================================

module amr_channel_est
  import amr_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  cfg_eq_t    cfg,
    input  logic       fft_ch_valid,
    input  tone_beat_t fft_ch_beat,
    output logic       ch_eq_valid,
    output ch_beat_t   ch_eq_beat,
    output logic       ch_regs_corrected,
    output logic       ch_regs_uncorrectable,
    output logic       ch_regs_refresh_skipped
);

  assign ch_eq_valid             = 1'b0;
  assign ch_eq_beat              = '0;
  assign ch_regs_corrected       = 1'b0;
  assign ch_regs_uncorrectable   = 1'b0;
  assign ch_regs_refresh_skipped = 1'b0;

endmodule
