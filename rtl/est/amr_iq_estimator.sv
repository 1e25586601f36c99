// ============================================================================
// amr_iq_estimator.sv : IQ imbalance and carrier offset from the pair
// ============================================================================

module amr_iq_estimator
  import amr_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  cfg_est_t                    cfg,
    input  logic                        cond_est_valid,
    input  sample_beat_t                cond_est_beat,
    input  logic                        ctrl_est_start,
    input  logic                        ctrl_est_lower_half,
    input  logic signed  [COARSE_W-1:0] ctrl_est_coarse,
    output logic                        est_ctrl_valid,
    output est_result_t                 est_ctrl_result
);

  assign est_ctrl_valid  = 1'b0;
  assign est_ctrl_result = '0;

endmodule
