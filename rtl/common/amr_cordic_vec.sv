// ============================================================================
// amr_cordic_vec.sv : pipelined CORDIC, magnitude and angle
// ============================================================================

module amr_cordic_vec
  import amr_cordic_pkg::*;
#(
    parameter int unsigned IN_W  = 18,
    parameter int unsigned ANG_W = 16
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  logic signed [ IN_W-1:0] in_x,
    input  logic signed [ IN_W-1:0] in_y,
    output logic                    out_valid,
    output logic        [   IN_W:0] out_mag,
    output logic signed [ANG_W-1:0] out_angle
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned ITER = ANG_W + 2;
  localparam int unsigned GUARD = 8;
  localparam int unsigned XY_W = IN_W + 2 + GUARD;
  localparam int unsigned Z_W = ANG_W + 7;
  localparam int unsigned GAIN_W = 22;
  localparam int unsigned GAIN_SPLIT = GAIN_W / 2;
  localparam int unsigned PROD_W = XY_W + GAIN_W;
  localparam int unsigned LATENCY = ITER + 3;

  localparam logic signed [Z_W-1:0] QUARTER_TURN = $signed(Z_W'(1'b1) << (Z_W - 2));

  localparam logic [GAIN_W-1:0] INV_GAIN = GAIN_W'(cordic_inv_gain(ITER, GAIN_W));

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
  // Quadrant pre-rotation
  // ==========================================================================

  logic signed [XY_W-1:0] x_ext;
  logic signed [XY_W-1:0] y_ext;
  logic signed [XY_W-1:0] x_q   [ITER+1];
  logic signed [XY_W-1:0] y_q   [ITER+1];
  logic signed [ Z_W-1:0] z_q   [ITER+1];

  assign x_ext = XY_W'(in_x) <<< GUARD;
  assign y_ext = XY_W'(in_y) <<< GUARD;

  // Left half-plane is turned by a quarter toward the right half-plane.
  always_ff @(posedge clk) begin
    if (in_valid) begin
      if (!in_x[IN_W-1]) begin
        x_q[0] <= x_ext;
        y_q[0] <= y_ext;
        z_q[0] <= '0;
      end else if (!in_y[IN_W-1]) begin
        x_q[0] <= y_ext;
        y_q[0] <= -x_ext;
        z_q[0] <= QUARTER_TURN;
      end else begin
        x_q[0] <= -y_ext;
        y_q[0] <= x_ext;
        z_q[0] <= -QUARTER_TURN;
      end
    end
  end

  // ==========================================================================
  // Micro-rotations
  // ==========================================================================

  for (genvar i = 0; i < ITER; i++) begin : g_iter
    localparam logic signed [Z_W-1:0] ATAN = $signed(Z_W'(cordic_atan_step(i, Z_W)));

    always_ff @(posedge clk) begin
      if (valid_q[i]) begin
        if (!y_q[i][XY_W-1]) begin
          x_q[i+1] <= x_q[i] + (y_q[i] >>> i);
          y_q[i+1] <= y_q[i] - (x_q[i] >>> i);
          z_q[i+1] <= z_q[i] + ATAN;
        end else begin
          x_q[i+1] <= x_q[i] - (y_q[i] >>> i);
          y_q[i+1] <= y_q[i] + (x_q[i] >>> i);
          z_q[i+1] <= z_q[i] - ATAN;
        end
      end
    end
  end

  // ==========================================================================
  // Gain removal and rounding
  // ==========================================================================

  // The constant multiply is split over two stages to keep each under one
  // 16x16 multiply. The sign bit of y is no longer needed.
  logic        [  XY_W-2:0] x_final;
  logic        [PROD_W-1:0] prod_high_q;
  logic        [PROD_W-1:0] prod_low_q;
  logic signed [   Z_W-1:0] z_final_q;
  logic signed [  XY_W-1:0] y_unused;

  assign x_final  = x_q[ITER][XY_W-2:0];
  assign y_unused = y_q[ITER];

  always_ff @(posedge clk) begin
    if (valid_q[ITER]) begin
      prod_high_q <= (PROD_W'(x_final) * PROD_W'(INV_GAIN[GAIN_W-1:GAIN_SPLIT])) << GAIN_SPLIT;
      prod_low_q  <= PROD_W'(x_final) * PROD_W'(INV_GAIN[GAIN_SPLIT-1:0])
                   + (PROD_W'(1'b1) << (GAIN_W + GUARD - 1));
      z_final_q <= z_q[ITER];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[ITER+1]) begin
      out_mag <= (IN_W + 1)'((prod_high_q + prod_low_q) >> (GAIN_W + GUARD));
      out_angle <= $signed(
          ANG_W'((z_final_q + $signed(Z_W'(1'b1) << (Z_W - ANG_W - 1))) >>> (Z_W - ANG_W))
      );
    end
  end

endmodule
