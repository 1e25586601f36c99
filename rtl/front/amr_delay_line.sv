// ============================================================================
// amr_delay_line.sv : four-slot sample delay with SECDED and realignment
// ============================================================================

module amr_delay_line
  import amr_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       cond_dly_valid,
    input  sample_beat_t               cond_dly_beat,
    input  logic         [CYCLE_W-1:0] ctrl_dly_cycle,
    input  logic                       ctrl_dly_slot_start,
    input  logic         [CYCLE_W-1:0] ctrl_dly_slot_cycle,
    input  logic         [ LANE_W-1:0] ctrl_dly_phase,
    input  slot_desc_t                 ctrl_dly_desc,
    output logic                       dly_corr_valid,
    output slot_beat_t                 dly_corr_beat,
    output logic                       dly_regs_corrected,
    output logic                       dly_regs_uncorrectable
);

  assign dly_corr_valid         = 1'b0;
  assign dly_corr_beat          = '0;
  assign dly_regs_corrected     = 1'b0;
  assign dly_regs_uncorrectable = 1'b0;

endmodule
