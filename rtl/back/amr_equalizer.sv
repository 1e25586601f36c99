// ============================================================================
// amr_equalizer.sv : MMSE equalizer, phase tracking and pilot EVM
// ============================================================================

module amr_equalizer
  import amr_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  cfg_eq_t                cfg,
    input  logic                   ch_eq_valid,
    input  ch_beat_t               ch_eq_beat,
    input  logic                   ctrl_eq_loop_clear,
    output logic                   eq_dmp_valid,
    output eq_beat_t               eq_dmp_beat,
    output logic                   eq_corr_delta_valid,
    output logic       [NCO_W-1:0] eq_corr_delta,
    output logic                   eq_ctrl_valid,
    output eq_status_t             eq_ctrl_status
);

  assign eq_dmp_valid        = 1'b0;
  assign eq_dmp_beat         = '0;
  assign eq_corr_delta_valid = 1'b0;
  assign eq_corr_delta       = '0;
  assign eq_ctrl_valid       = 1'b0;
  assign eq_ctrl_status      = '0;

endmodule
