// ============================================================================
// amr_eq_factor_checker.sv : noise factor order and soft-bit weight bounds
// ============================================================================

module amr_eq_factor_checker
  import amr_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       evm_valid,
    input logic       result_valid,
    input logic       result_unity,
    input logic       recip_valid,
    input logic       factor_valid,
    input eq_factor_t factor
);

  // ==========================================================================
  // Order of the symbol's sums
  // ==========================================================================

  // The predicted sum's inverse must be known before the measured sum
  // arrives, and the measured sum two cycles before the decision.
  logic inverse_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inverse_ready_q <= 1'b0;
    end else if (recip_valid) begin
      inverse_ready_q <= 1'b1;
    end else if (result_valid) begin
      inverse_ready_q <= 1'b0;
    end
  end

  a_inverse_first :
  assert property (@(posedge clk) disable iff (!rst_n) evm_valid |-> inverse_ready_q);

  a_measure_first :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> $past(evm_valid, 2));

  // ==========================================================================
  // Factor values
  // ==========================================================================

  localparam int unsigned UNITY = 1 << (FACTOR_MANT_W - 1);

  a_factor_latency :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> ##3 factor_valid);

  a_factor_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      factor_valid |-> factor.mantissa >= FACTOR_MANT_W'(UNITY / 2) &&
      factor.mantissa <= FACTOR_MANT_W'(UNITY));

  a_unity_factor :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && result_unity |->
      ##3 factor.shift == '0 && factor.mantissa == FACTOR_MANT_W'(UNITY));

endmodule

// ============================================================================
// Soft-bit weight: the factor and the point's variance never raise a weight
// ============================================================================

module amr_eq_weight_checker
  import amr_pkg::*;
#(
    parameter int unsigned LATENCY = 9
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       wait_valid,
    input eq_weight_t [TONES_PER_BEAT-1:0]            weight_q,
    input logic       [TONES_PER_BEAT-1:0][SNR_W-1:0] field
);

  logic [LATENCY-2:0][TONES_PER_BEAT-1:0][SNR_W-1:0] field_past;
  logic                                              bounded;

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      field_past[0][l] <= {
        weight_q[l].exponent, weight_q[l].mantissa[WEIGHT_MANT_W-1-:SNR_W-WEIGHT_EXP_W]
      };
    end
    field_past[LATENCY-2:1] <= field_past[LATENCY-3:0];
  end

  always_comb begin
    bounded = 1'b1;
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      bounded = bounded && field[l] <= field_past[LATENCY-2][l];
    end
  end

  // A beat leaving the wait line reaches the output field LATENCY cycles
  // later
  a_weight_not_raised :
  assert property (@(posedge clk) disable iff (!rst_n) wait_valid |-> ##LATENCY bounded);

endmodule

bind amr_eq_factor amr_eq_factor_checker u_checker (.*);

bind amr_eq_rotate amr_eq_weight_checker #(
    .LATENCY(23)
) u_weight_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .wait_valid(wait_valid),
    .weight_q  (weight_q),
    .field     (snr_c23)
);
