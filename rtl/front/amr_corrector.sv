// ============================================================================
// amr_corrector.sv : widely linear IQ correction and derotation
// ============================================================================

module amr_corrector
  import amr_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   dly_corr_valid,
    input  slot_beat_t             dly_corr_beat,
    input  logic                   ctrl_corr_arm,
    input  logic                   ctrl_corr_keep,
    input  coef_set_t              ctrl_corr_set,
    input  logic       [      1:0] ctrl_corr_set_id,
    input  logic                   eq_corr_delta_valid,
    input  logic       [NCO_W-1:0] eq_corr_delta,
    output logic                   corr_align_valid,
    output slot_beat_t             corr_align_beat
);

  assign corr_align_valid = 1'b0;
  assign corr_align_beat  = '0;

endmodule
