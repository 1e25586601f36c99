// ============================================================================
// amr_demapper.sv : max-log soft demapper and beat packing
// ============================================================================

module amr_demapper
  import amr_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  cfg_dmp_t                       cfg,
    input  logic                           eq_dmp_valid,
    input  eq_beat_t                       eq_dmp_beat,
    input  logic                           ctrl_dmp_verdict_valid,
    input  hdr_verdict_t                   ctrl_dmp_verdict,
    output logic                           dmp_ctrl_hdr_valid,
    output hdr_llr_t                       dmp_ctrl_hdr,
    output logic                           dmp_obuf_valid,
    output llr_beat_t                      dmp_obuf_beat,
    output logic         [SYM_BEATS_W-1:0] dmp_obuf_sym_beats,
    output logic                           dmp_regs_erased
);

  assign dmp_ctrl_hdr_valid = 1'b0;
  assign dmp_ctrl_hdr       = '0;
  assign dmp_obuf_valid     = 1'b0;
  assign dmp_obuf_beat      = '0;
  assign dmp_obuf_sym_beats = '0;
  assign dmp_regs_erased    = 1'b0;

endmodule
