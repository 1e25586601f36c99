// ============================================================================
// amr_est_edge.sv : band-edge test of the coarse integer offset
// ============================================================================

module amr_est_edge
  import amr_pkg::*;
#(
    parameter int unsigned POWER_W = 32
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       flush,
    input  logic signed [COARSE_W-1:0] capture_coarse,
    input  logic                       capture_lower_half,
    input  logic                       bins_edge_valid,
    input  logic                       bins_edge_window,
    input  logic        [         7:0] bins_edge_cycle,
    input  cplx_t       [         1:0] bins_edge_tone,
    input  logic        [ POWER_W-1:0] bins_edge_power,
    output logic                       edge_check_done,
    output logic                       edge_check_branch
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned BIN_CYCLE_W = 8;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned DIST_W = 10;
  localparam int unsigned SQUARE_W = 2 * TONE_W;
  localparam int unsigned POWER_SHIFT = 9;
  localparam int unsigned TONE_POWER_W = SQUARE_W - POWER_SHIFT;
  localparam int unsigned GROUP_W = TONE_POWER_W + 4;
  localparam int unsigned SCALED_W = GROUP_W + 8;

  // The populated side ends at tone 560 + m_c. Lane 2 of the core output
  // carries bins 512 to 767 and lane 5 bins -768 to -513, so the edge lies
  // at k1 = 48 + m_c in lane 2 and k1 = 208 + m_c in lane 5.
  localparam int unsigned UPPER_EDGE = ACTIVE_MAX - 2 * FFT_N / LANES;
  localparam int unsigned LOWER_EDGE = 3 * FFT_N / LANES - ACTIVE_MAX;

  // Each group holds the five bins two to six bins from the edge, on its
  // inner and on its outer side. A branch error of eight subcarriers puts
  // one of them on the wrong side of the real edge.
  localparam logic signed [DIST_W-1:0] NEAR = DIST_W'(2);
  localparam logic signed [DIST_W-1:0] FAR = DIST_W'(6);
  localparam logic signed [DIST_W-1:0] DEEP_NEAR = DIST_W'(10);
  localparam logic signed [DIST_W-1:0] DEEP_FAR = DIST_W'(14);

  // A group counts as populated when it holds more than 10/539 x 1/3.56 of
  // the T1 power of the 539 candidate tones, -5.5 dB from the mean power of
  // ten populated bins, so its sum over T1 and T2 is scaled by 192. A faded
  // inner group still passes when it holds a quarter of the deep group, 10
  // to 14 bins inside the edge, which is populated on either branch and
  // fades with it on a short channel.
  localparam int unsigned SCALE_HIGH = 7;
  localparam int unsigned SCALE_LOW = 6;
  localparam int unsigned CONTRAST_SHIFT = 2;

  // Only a coarse offset beyond 3.5 subcarriers can lie a branch off an
  // offset inside the acquisition range, and its branch error can go one
  // way only. Above +3.5 the real edge lies eight bins nearer to DC on the
  // upper half, so the inner group is tested, and below -3.5 the outer one.
  // The lower half swaps the two.
  localparam logic signed [COARSE_W-1:0] BRANCH_BOUND = COARSE_W'(7 << (COARSE_FRAC - 1));

  // ==========================================================================
  // Stage 1: bin position and squares
  // ==========================================================================

  logic signed [    SHIFT_W-1:0] coarse_int;
  logic        [BIN_CYCLE_W-1:0] k1;
  logic signed [     DIST_W-1:0] distance;
  cplx_t                         tone;
  logic                          last;

  // m_c is eps_c rounded to an integer, a half up
  assign coarse_int = SHIFT_W'((COARSE_W + 1)'(capture_coarse) + (COARSE_W + 1)'(1 << (COARSE_FRAC - 1))
                               >>> COARSE_FRAC);

  always_comb begin
    for (int unsigned b = 0; b < BIN_CYCLE_W; b++) k1[b] = bins_edge_cycle[BIN_CYCLE_W-1-b];
  end

  assign distance = capture_lower_half
                  ? DIST_W'(LOWER_EDGE) + DIST_W'(coarse_int) - signed'(DIST_W'(k1))
                  : signed'(DIST_W'(k1)) - DIST_W'(UPPER_EDGE) - DIST_W'(coarse_int);
  assign tone = capture_lower_half ? bins_edge_tone[1] : bins_edge_tone[0];
  assign last = bins_edge_window && bins_edge_cycle == '1;

  logic                valid_e1;
  logic                last_e1;
  logic                inner_e1;
  logic                outer_e1;
  logic                deep_e1;
  logic [SQUARE_W-1:0] square_re_e1;
  logic [SQUARE_W-1:0] square_im_e1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_e1 <= 1'b0;
      last_e1  <= 1'b0;
    end else if (flush) begin
      valid_e1 <= 1'b0;
      last_e1  <= 1'b0;
    end else begin
      valid_e1 <= bins_edge_valid;
      last_e1  <= bins_edge_valid && last;
    end
  end

  always_ff @(posedge clk) begin
    if (bins_edge_valid) begin
      inner_e1     <= distance >= -FAR && distance <= -NEAR;
      outer_e1     <= distance >= NEAR && distance <= FAR;
      deep_e1      <= distance >= -DEEP_FAR && distance <= -DEEP_NEAR;
      square_re_e1 <= SQUARE_W'(tone.re * tone.re);
      square_im_e1 <= SQUARE_W'(tone.im * tone.im);
    end
  end

  // ==========================================================================
  // Stage 2: bin power
  // ==========================================================================

  logic                    valid_e2;
  logic                    last_e2;
  logic                    inner_e2;
  logic                    outer_e2;
  logic                    deep_e2;
  logic [TONE_POWER_W-1:0] power_e2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_e2 <= 1'b0;
      last_e2  <= 1'b0;
    end else if (flush) begin
      valid_e2 <= 1'b0;
      last_e2  <= 1'b0;
    end else begin
      valid_e2 <= valid_e1;
      last_e2  <= last_e1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_e1) begin
      inner_e2 <= inner_e1;
      outer_e2 <= outer_e1;
      deep_e2  <= deep_e1;
      power_e2 <= TONE_POWER_W'(({1'b0, square_re_e1} + {1'b0, square_im_e1}) >> POWER_SHIFT);
    end
  end

  // ==========================================================================
  // Stage 3: group sums over T1 and T2
  // ==========================================================================

  logic [GROUP_W-1:0] inner_sum_q;
  logic [GROUP_W-1:0] outer_sum_q;
  logic [GROUP_W-1:0] deep_sum_q;
  logic               summed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inner_sum_q <= '0;
      outer_sum_q <= '0;
      deep_sum_q  <= '0;
      summed_q    <= 1'b0;
    end else if (flush) begin
      inner_sum_q <= '0;
      outer_sum_q <= '0;
      deep_sum_q  <= '0;
      summed_q    <= 1'b0;
    end else begin
      if (valid_e2 && inner_e2) inner_sum_q <= inner_sum_q + GROUP_W'(power_e2);
      if (valid_e2 && outer_e2) outer_sum_q <= outer_sum_q + GROUP_W'(power_e2);
      if (valid_e2 && deep_e2) deep_sum_q <= deep_sum_q + GROUP_W'(power_e2);
      summed_q <= valid_e2 && last_e2;
    end
  end

  // ==========================================================================
  // Stages 4 and 5: scale and compare
  // ==========================================================================

  logic                scaled_q;
  logic [SCALED_W-1:0] inner_scaled_q;
  logic [SCALED_W-1:0] outer_scaled_q;
  logic                contrast_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scaled_q <= 1'b0;
    end else if (flush) begin
      scaled_q <= 1'b0;
    end else begin
      scaled_q <= summed_q;
    end
  end

  always_ff @(posedge clk) begin
    if (summed_q) begin
      inner_scaled_q <= (SCALED_W'(inner_sum_q) << SCALE_HIGH) + (SCALED_W'(inner_sum_q) << SCALE_LOW);
      outer_scaled_q <= (SCALED_W'(outer_sum_q) << SCALE_HIGH) + (SCALED_W'(outer_sum_q) << SCALE_LOW);
      contrast_q <= (SCALED_W'(inner_sum_q) << CONTRAST_SHIFT) >= SCALED_W'(deep_sum_q);
    end
  end

  // The inner group must look populated and the outer one empty
  logic coarse_high;
  logic coarse_low;
  logic test_inner;
  logic test_outer;
  logic inner_fail;
  logic outer_fail;

  assign coarse_high = capture_coarse > BRANCH_BOUND;
  assign coarse_low  = capture_coarse < -BRANCH_BOUND;
  assign test_inner  = capture_lower_half ? coarse_low : coarse_high;
  assign test_outer  = capture_lower_half ? coarse_high : coarse_low;
  assign inner_fail  = inner_scaled_q < SCALED_W'(bins_edge_power) && !contrast_q;
  assign outer_fail  = outer_scaled_q > SCALED_W'(bins_edge_power);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_check_done   <= 1'b0;
      edge_check_branch <= 1'b0;
    end else if (flush) begin
      edge_check_done   <= 1'b0;
      edge_check_branch <= 1'b0;
    end else if (scaled_q) begin
      edge_check_done   <= 1'b1;
      edge_check_branch <= test_inner && inner_fail || test_outer && outer_fail;
    end
  end

endmodule
