// ============================================================================
// amr_input_cond.sv : converter lanes, DC removal, gain and saturation
// ============================================================================

module amr_input_cond
  import amr_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  cfg_cond_t                           cfg,
    input  logic         [LANES-1:0][ADC_W-1:0] adc_cond_i,
    input  logic         [LANES-1:0][ADC_W-1:0] adc_cond_q,
    input  logic         [LANES-1:0]            adc_cond_ovr,
    input  logic                                ctrl_cond_dc_freeze,
    input  logic                                ctrl_cond_gain_allow,
    output logic                                cond_radio_gain_req,
    output logic                                cond_radio_gain_down,
    input  logic                                radio_cond_gain_ack,
    output logic                                cond_dp_valid,
    output sample_beat_t                        cond_dp_beat,
    output logic         [LANES-1:0]            cond_regs_sat,
    output logic                                cond_regs_gain_step
);

  assign cond_radio_gain_req  = 1'b0;
  assign cond_radio_gain_down = 1'b0;
  assign cond_dp_valid        = 1'b0;
  assign cond_dp_beat         = '0;
  assign cond_regs_sat        = '0;
  assign cond_regs_gain_step  = 1'b0;

endmodule
