// ============================================================================
// amr_symbol_align.sv : prefix removal and FFT windows
// ============================================================================

module amr_symbol_align
  import amr_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       corr_align_valid,
    input  slot_beat_t corr_align_beat,
    output logic       align_fft_valid,
    output win_beat_t  align_fft_beat
);

  assign align_fft_valid = 1'b0;
  assign align_fft_beat  = '0;

endmodule
