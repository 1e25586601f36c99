// ============================================================================
// amr_eq_evm_sum.sv : pilot error sum from full-width pilot sums
// ============================================================================

module amr_eq_evm_sum
  import amr_cordic_pkg::*;
#(
    parameter int unsigned S_W     = 24,
    parameter int unsigned POWER_W = 40,
    parameter int unsigned COUNT_W = 6,
    parameter int unsigned SUM_W   = 42
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  logic signed [    S_W-1:0] in_s_re,
    input  logic signed [    S_W-1:0] in_s_im,
    input  logic        [POWER_W-1:0] in_power,
    input  logic        [COUNT_W-1:0] in_count,
    output logic                      out_valid,
    output logic signed [  SUM_W-1:0] out_sum
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  // The pilot sum S comes in 2^-13 units and the power in 2^-26 units. With
  // 14 guard bits the vectoring x ends as 2 |S| in 2^-26 units.
  localparam int unsigned ONE_SHIFT = 26;
  localparam int unsigned ITER = 16;
  localparam int unsigned GUARD = 14;
  localparam int unsigned XY_W = S_W + 2 + GUARD;

  // 1 / K of the 16 steps in 2^-31 units, one LSB below the rounded value
  // so that the bias of the constant only lowers x
  localparam int unsigned SCALE_FRAC = 31;
  localparam logic [SCALE_FRAC-1:0] INV_GAIN = SCALE_FRAC'(cordic_inv_gain(
      ITER, SCALE_FRAC
  ) - 32'd1);
  localparam int unsigned SLICE_W = 11;
  localparam int unsigned PART_W = S_W + SLICE_W;
  localparam int unsigned LOW_W = PART_W + SLICE_W + 1;
  localparam int unsigned SCALE_DROP = SCALE_FRAC - GUARD;

  // Every truncation of the scaling and of the steps moves x by less than
  // 32 units either way, so the margin keeps the sum above the exact one.
  localparam int unsigned MARGIN = 32;

  localparam int unsigned LATENCY = ITER + 5;

  // ==========================================================================
  // Valid pipeline
  // ==========================================================================

  logic [LATENCY-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], in_valid};
    end
  end

  assign out_valid = valid_q[LATENCY-1];

  // ==========================================================================
  // Stage 1: magnitudes of the rails and the power plus count
  // ==========================================================================

  // Folding S into the first quadrant keeps its magnitude and drops the
  // quadrant turn of the vectoring.
  logic [      S_W-1:0] mag_re_q;
  logic [      S_W-1:0] mag_im_q;
  logic [POWER_W+1-1:0] total_q;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      mag_re_q <= in_s_re[S_W-1] ? S_W'(-in_s_re) : S_W'(in_s_re);
      mag_im_q <= in_s_im[S_W-1] ? S_W'(-in_s_im) : S_W'(in_s_im);
    end
  end

  // Held to the end of the pipeline, because the next symbol's sums come
  // hundreds of cycles later
  always_ff @(posedge clk) begin
    if (in_valid) begin
      total_q <= (POWER_W + 1)'(in_power) + ((POWER_W + 1)'(in_count) << ONE_SHIFT);
    end
  end

  // ==========================================================================
  // Stage 2 to 4: rails times 1 / K
  // ==========================================================================

  logic [       2:0][PART_W-1:0] part_re_q;
  logic [       2:0][PART_W-1:0] part_im_q;
  logic [ LOW_W-1:0]             low_re_q;
  logic [ LOW_W-1:0]             low_im_q;
  logic [PART_W-1:0]             high_re_q;
  logic [PART_W-1:0]             high_im_q;

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      part_re_q[0] <= PART_W'(mag_re_q) * PART_W'(INV_GAIN[SLICE_W-1:0]);
      part_re_q[1] <= PART_W'(mag_re_q) * PART_W'(INV_GAIN[2*SLICE_W-1:SLICE_W]);
      part_re_q[2] <= PART_W'(mag_re_q) * PART_W'(INV_GAIN[SCALE_FRAC-1:2*SLICE_W]);
      part_im_q[0] <= PART_W'(mag_im_q) * PART_W'(INV_GAIN[SLICE_W-1:0]);
      part_im_q[1] <= PART_W'(mag_im_q) * PART_W'(INV_GAIN[2*SLICE_W-1:SLICE_W]);
      part_im_q[2] <= PART_W'(mag_im_q) * PART_W'(INV_GAIN[SCALE_FRAC-1:2*SLICE_W]);
    end
    if (valid_q[1]) begin
      low_re_q  <= LOW_W'(part_re_q[0]) + (LOW_W'(part_re_q[1]) << SLICE_W);
      low_im_q  <= LOW_W'(part_im_q[0]) + (LOW_W'(part_im_q[1]) << SLICE_W);
      high_re_q <= part_re_q[2];
      high_im_q <= part_im_q[2];
    end
  end

  // ==========================================================================
  // Stage 5 to 20: vectoring steps
  // ==========================================================================

  logic signed [XY_W-1:0] x_q[ITER+1];
  logic signed [XY_W-1:0] y_q[ITER+1];

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      x_q[0] <= $signed(
          XY_W'(low_re_q >> SCALE_DROP) + (XY_W'(high_re_q) << (2 * SLICE_W - SCALE_DROP))
      );
      y_q[0] <= $signed(
          XY_W'(low_im_q >> SCALE_DROP) + (XY_W'(high_im_q) << (2 * SLICE_W - SCALE_DROP))
      );
    end
  end

  for (genvar i = 0; i < ITER; i++) begin : g_step
    always_ff @(posedge clk) begin
      if (valid_q[i+3]) begin
        if (!y_q[i][XY_W-1]) begin
          x_q[i+1] <= x_q[i] + (y_q[i] >>> i);
          y_q[i+1] <= y_q[i] - (x_q[i] >>> i);
        end else begin
          x_q[i+1] <= x_q[i] - (y_q[i] >>> i);
          y_q[i+1] <= y_q[i] + (x_q[i] >>> i);
        end
      end
    end
  end

  // ==========================================================================
  // Stage 21: sum |z|^2 + n - 2 |S|
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (valid_q[LATENCY-2]) begin
      out_sum <= $signed(SUM_W'(total_q)) - $signed(SUM_W'(x_q[ITER])) + $signed(SUM_W'(MARGIN));
    end
  end

  logic unused_signals;
  assign unused_signals = ^y_q[ITER];

endmodule
