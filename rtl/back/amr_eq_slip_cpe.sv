// ============================================================================
// amr_eq_slip_cpe.sv : pilot phase under a ramp moved one sample
// ============================================================================

module amr_eq_slip_cpe
  import amr_pkg::*;
#(
    parameter int unsigned BEAT_W  = 9,
    parameter int unsigned ANG_W   = 16,
    parameter int unsigned VEC_W   = 18,
    parameter int unsigned SHIFT_W = 6
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             in_valid,
    input  logic        [        BEAT_W-1:0] in_beat,
    input  cplx_t       [TONES_PER_BEAT-1:0] in_z,
    input  logic        [TONES_PER_BEAT-1:0] in_ok,
    input  logic                             slope_negative,
    output logic                             out_valid,
    output logic signed [         ANG_W-1:0] out_cpe,
    output logic        [           VEC_W:0] out_mag,
    output logic        [       SHIFT_W-1:0] out_shift
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned S_W = 24;
  localparam int unsigned TURN_FRAC = 10;
  localparam int unsigned TURN_W = TURN_FRAC + 2;
  localparam int unsigned PROD_W = TONE_W + TURN_W;
  localparam int unsigned TERM_W = PROD_W + 1;
  localparam int unsigned PILOT_FIRST = 550;
  localparam int unsigned PILOT_SPACING = 20;

  // Turn of one sample on pilot p, exp(+j 2 pi k / N) with k = -550 + 20 p.
  // The table is padded to the index range.
  localparam int unsigned TURNS = 64;

  typedef logic signed [TURN_W-1:0] turn_t;

  function automatic logic [TURNS-1:0][1:0][TURN_W-1:0] turn_table();
    logic [TURNS-1:0][1:0][TURN_W-1:0] table_bits;
    real                               angle;
    table_bits = '0;
    for (int p = 0; p < PILOT_TONES; p++) begin
      angle = 2.0 * amr_cordic_pkg::PI *
          real'(p * int'(PILOT_SPACING) - int'(PILOT_FIRST)) / real'(1 << FFT_LOG2);
      table_bits[p][1] = TURN_W'(int'($floor($cos(angle) * real'(1 << TURN_FRAC) + 0.5)));
      table_bits[p][0] = TURN_W'(int'($floor($sin(angle) * real'(1 << TURN_FRAC) + 0.5)));
    end
    return table_bits;
  endfunction

  localparam logic [TURNS-1:0][1:0][TURN_W-1:0] TURN = turn_table();

  // ==========================================================================
  // Stage 1: products with the turn of each pilot
  // ==========================================================================

  typedef logic signed [PROD_W-1:0] prod_t;

  prod_t [TONES_PER_BEAT-1:0] re_cos_q;
  prod_t [TONES_PER_BEAT-1:0] im_sin_q;
  prod_t [TONES_PER_BEAT-1:0] re_sin_q;
  prod_t [TONES_PER_BEAT-1:0] im_cos_q;
  logic  [TONES_PER_BEAT-1:0] ok_q;

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      logic  [5:0] index;
      turn_t       turn_cos;
      turn_t       turn_sin;
      index    = 6'(in_beat) * 6'(TONES_PER_BEAT) + 6'(l);
      turn_cos = $signed(TURN[index][1]);
      turn_sin = $signed(TURN[index][0]);
      re_cos_q[l] <= PROD_W'($signed(in_z[l].re) * turn_cos);
      im_sin_q[l] <= PROD_W'($signed(in_z[l].im) * turn_sin);
      re_sin_q[l] <= PROD_W'($signed(in_z[l].re) * turn_sin);
      im_cos_q[l] <= PROD_W'($signed(in_z[l].im) * turn_cos);
      ok_q[l]     <= in_ok[l];
    end
  end

  // ==========================================================================
  // Stage 2: lane terms for both directions, invalid pilots zeroed
  // ==========================================================================

  // Index 0 turns by +1 sample and index 1 by -1 sample.
  logic signed [1:0][TONES_PER_BEAT-1:0][S_W-1:0] lane_re_q;
  logic signed [1:0][TONES_PER_BEAT-1:0][S_W-1:0] lane_im_q;

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      if (ok_q[l]) begin
        lane_re_q[0][l] <= S_W'((TERM_W'(re_cos_q[l]) - TERM_W'(im_sin_q[l])) >>> TURN_FRAC);
        lane_im_q[0][l] <= S_W'((TERM_W'(re_sin_q[l]) + TERM_W'(im_cos_q[l])) >>> TURN_FRAC);
        lane_re_q[1][l] <= S_W'((TERM_W'(re_cos_q[l]) + TERM_W'(im_sin_q[l])) >>> TURN_FRAC);
        lane_im_q[1][l] <= S_W'((TERM_W'(im_cos_q[l]) - TERM_W'(re_sin_q[l])) >>> TURN_FRAC);
      end else begin
        lane_re_q[0][l] <= '0;
        lane_im_q[0][l] <= '0;
        lane_re_q[1][l] <= '0;
        lane_im_q[1][l] <= '0;
      end
    end
  end

  // ==========================================================================
  // Stage 3 and 4: pair sums, then beat sums
  // ==========================================================================

  logic signed [1:0][    1:0][S_W-1:0] pair_re_q;
  logic signed [1:0][    1:0][S_W-1:0] pair_im_q;
  logic signed [1:0][S_W-1:0]          beat_re_q;
  logic signed [1:0][S_W-1:0]          beat_im_q;

  always_ff @(posedge clk) begin
    for (int unsigned d = 0; d < 2; d++) begin
      for (int unsigned h = 0; h < 2; h++) begin
        pair_re_q[d][h] <= $signed(lane_re_q[d][2*h]) + $signed(lane_re_q[d][2*h+1]);
        pair_im_q[d][h] <= $signed(lane_im_q[d][2*h]) + $signed(lane_im_q[d][2*h+1]);
      end
      beat_re_q[d] <= $signed(pair_re_q[d][0]) + $signed(pair_re_q[d][1]);
      beat_im_q[d] <= $signed(pair_im_q[d][0]) + $signed(pair_im_q[d][1]);
    end
  end

  logic [3:0] beat_valid_q;
  logic [3:0] beat_first_q;
  logic [3:0] beat_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= '0;
      beat_first_q <= '0;
      beat_last_q  <= '0;
    end else begin
      beat_valid_q <= {beat_valid_q[2:0], in_valid};
      beat_first_q <= {beat_first_q[2:0], in_beat == '0};
      beat_last_q  <= {beat_last_q[2:0], in_beat == BEAT_W'(PILOT_BEATS - 1)};
    end
  end

  // ==========================================================================
  // Stage 5: symbol sums
  // ==========================================================================

  logic signed [1:0][S_W-1:0] sum_re_q;
  logic signed [1:0][S_W-1:0] sum_im_q;
  logic                       sums_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_re_q    <= '0;
      sum_im_q    <= '0;
      sums_done_q <= 1'b0;
    end else begin
      if (beat_valid_q[3]) begin
        for (int unsigned d = 0; d < 2; d++) begin
          sum_re_q[d] <= (beat_first_q[3] ? '0 : sum_re_q[d]) + beat_re_q[d];
          sum_im_q[d] <= (beat_first_q[3] ? '0 : sum_im_q[d]) + beat_im_q[d];
        end
      end
      sums_done_q <= beat_valid_q[3] && beat_last_q[3];
    end
  end

  // ==========================================================================
  // Stage 6: one direction scaled into the vectoring input, then its angle
  // ==========================================================================

  // A negative slope is a slip of +1, whose updated ramp turns the pilots by
  // +1 sample. Without a slip the angle goes unused.
  function automatic logic [SHIFT_W-1:0] scale_shift(input logic signed [S_W-1:0] re,
                                                     input logic signed [S_W-1:0] im);
    logic [    S_W-1:0] magnitude;
    logic [SHIFT_W-1:0] msb;
    magnitude = (re[S_W-1] ? -re : re) | (im[S_W-1] ? -im : im);
    msb       = '0;
    for (int unsigned i = 0; i < S_W; i++) begin
      if (magnitude[i]) msb = SHIFT_W'(i);
    end
    return (msb > SHIFT_W'(VEC_W - 3)) ? msb - SHIFT_W'(VEC_W - 3) : '0;
  endfunction

  logic                      vec_valid_q;
  logic signed [  VEC_W-1:0] vec_re_q;
  logic signed [  VEC_W-1:0] vec_im_q;
  logic        [SHIFT_W-1:0] vec_shift_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_valid_q <= 1'b0;
      vec_re_q    <= '0;
      vec_shift_q <= '0;
      vec_im_q    <= '0;
    end else begin
      vec_valid_q <= sums_done_q;
      if (sums_done_q) begin
        logic               direction;
        logic [SHIFT_W-1:0] shift;
        direction = !slope_negative;
        shift     = scale_shift(sum_re_q[direction], sum_im_q[direction]);
        vec_re_q <= VEC_W'(sum_re_q[direction] >>> shift);
        vec_im_q <= VEC_W'(sum_im_q[direction] >>> shift);
        vec_shift_q <= shift;
      end
    end
  end

  logic                    angle_valid;
  logic        [  VEC_W:0] angle_mag;
  logic signed [ANG_W-1:0] angle;

  amr_cordic_vec #(
      .IN_W (VEC_W),
      .ANG_W(ANG_W)
  ) u_vec (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (vec_valid_q),
      .in_x     (vec_re_q),
      .in_y     (vec_im_q),
      .out_valid(angle_valid),
      .out_mag  (angle_mag),
      .out_angle(angle)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_cpe   <= '0;
      out_mag   <= '0;
      out_shift <= '0;
    end else begin
      out_valid <= angle_valid;
      if (angle_valid) begin
        out_cpe   <= angle;
        out_mag   <= angle_mag;
        out_shift <= vec_shift_q;
      end
    end
  end

endmodule
