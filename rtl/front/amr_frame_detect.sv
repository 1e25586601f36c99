// ============================================================================
// amr_frame_detect.sv : sync search, fine timing and coarse offset
// ============================================================================

module amr_frame_detect
  import amr_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  cfg_det_t                   cfg,
    input  logic                       cond_det_valid,
    input  sample_beat_t               cond_det_beat,
    input  logic         [CYCLE_W-1:0] ctrl_det_cycle,
    output logic                       det_ctrl_valid,
    output det_sync_t                  det_ctrl_sync
);

  assign det_ctrl_valid = 1'b0;
  assign det_ctrl_sync  = '0;

endmodule
