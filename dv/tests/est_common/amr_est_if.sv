// ============================================================================
// amr_est_if.sv : estimator testbench signals
// ============================================================================

interface amr_est_if
  import amr_pkg::*;
(
    input logic clk
);
  logic                        rst_n;
  cfg_est_t                    cfg;
  logic                        valid;
  sample_beat_t                beat;
  logic                        start;
  logic                        lower_half;
  logic signed  [COARSE_W-1:0] coarse;
  logic                        acquire;
  timing_t                     timing;
  logic                        result_valid;
  est_result_t                 result;
endinterface
