// ============================================================================
// amr_eq_ramp.sv : per-tone timing ramp angles, four tones a beat
// ============================================================================

module amr_eq_ramp
  import amr_pkg::*;
#(
    parameter int unsigned RAMP_W      = TAU_FRAC + FFT_LOG2,
    parameter int unsigned STEP_W      = 3,
    parameter bit          FIXED_STEPS = 1'b0,
    parameter int          K_START     = 0
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      in_valid,
    input  logic                                      in_first,
    input  logic [TONES_PER_BEAT-1:0][TONE_IDX_W-1:0] in_k,
    input  logic [        RAMP_W-1:0]                 base,
    input  logic [   (1<<STEP_W)-1:1][    RAMP_W-1:0] step,
    output logic                                      out_valid,
    output logic [TONES_PER_BEAT-1:0][    RAMP_W-1:0] out_angle
);

  // ==========================================================================
  // Stage 1: step index of each tone
  // ==========================================================================

  // Each angle is the previous tone's angle plus a multiple of the step, so
  // no tone index is ever multiplied. With FIXED_STEPS the tones are evenly
  // spaced and tone l of a beat is l + 1 steps past the previous beat's last.
  logic signed [    TONE_IDX_W-1:0]             k_last_q;
  logic signed [    TONE_IDX_W-1:0]             k_before;
  logic        [TONES_PER_BEAT-1:0][STEP_W-1:0] index;
  logic        [TONES_PER_BEAT-1:0][STEP_W-1:0] index_q;
  logic                                         first_q;
  logic        [               1:0]             valid_q;

  assign k_before = in_first ? TONE_IDX_W'(K_START) : k_last_q;

  always_comb begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      if (FIXED_STEPS) begin
        index[l] = STEP_W'(l + 1);
      end else begin
        index[l] = STEP_W'($signed(in_k[l]) - k_before);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= '0;
      k_last_q <= '0;
    end else begin
      valid_q <= {valid_q[0], in_valid};
      if (in_valid) begin
        k_last_q <= $signed(in_k[TONES_PER_BEAT-1]);
      end
    end
  end

  // The start angle and the step table are taken with each beat, because
  // the caller may switch them to the next symbol's on the following beat.
  // Entry 0 of the table is zero.
  logic [     RAMP_W-1:0]             base_q;
  logic [(1<<STEP_W)-1:0][RAMP_W-1:0] step_q;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      index_q <= index;
      first_q <= in_first;
      base_q  <= base;
      step_q  <= {step, RAMP_W'(0)};
    end
  end

  // ==========================================================================
  // Stage 2: angles
  // ==========================================================================

  logic [        RAMP_W-1:0]             acc_q;
  logic [        RAMP_W-1:0]             acc;
  logic [TONES_PER_BEAT-1:0][RAMP_W-1:0] angle;

  assign acc = first_q ? base_q : acc_q;

  always_comb begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      angle[l] = acc + step_q[index_q[l]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q <= '0;
    end else if (valid_q[0]) begin
      acc_q <= angle[TONES_PER_BEAT-1];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      out_angle <= angle;
    end
  end

  assign out_valid = valid_q[1];

endmodule
