// ============================================================================
// amr_cordic_rot.sv : pipelined CORDIC, vector rotation
// ============================================================================

module amr_cordic_rot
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
    input  logic signed [ANG_W-1:0] in_angle,
    output logic                    out_valid,
    output logic signed [   IN_W:0] out_x,
    output logic signed [   IN_W:0] out_y
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  // The step count follows IN_W, not ANG_W, because the residual angle must
  // stay below half an output LSB at full scale.
  localparam int unsigned ITER = IN_W + 2;
  localparam int unsigned GUARD = 8;
  localparam int unsigned XY_W = IN_W + 2 + GUARD;
  localparam int unsigned Z_W = IN_W + 10;
  localparam int unsigned GAIN_W = 22;
  localparam int unsigned GAIN_SPLIT = GAIN_W / 2;
  localparam int unsigned PROD_W = XY_W + GAIN_W;
  localparam int unsigned LATENCY = ITER + 3;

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
  // Half-turn pre-rotation
  // ==========================================================================

  logic signed [XY_W-1:0] x_ext;
  logic signed [XY_W-1:0] y_ext;
  logic signed [ Z_W-1:0] z_ext;
  logic                   half_turn;
  logic signed [XY_W-1:0] x_q       [ITER+1];
  logic signed [XY_W-1:0] y_q       [ITER+1];
  logic signed [ Z_W-1:0] z_q       [ITER+1];

  assign x_ext = XY_W'(in_x) <<< GUARD;
  assign y_ext = XY_W'(in_y) <<< GUARD;
  assign z_ext = Z_W'(in_angle) <<< (Z_W - ANG_W);

  // Angles beyond a quarter turn either way are brought inside by negating
  // the vector and flipping the angle sign bit.
  assign half_turn = in_angle[ANG_W-1] ^ in_angle[ANG_W-2];

  always_ff @(posedge clk) begin
    if (in_valid) begin
      x_q[0] <= half_turn ? -x_ext : x_ext;
      y_q[0] <= half_turn ? -y_ext : y_ext;
      z_q[0] <= $signed({z_ext[Z_W-1] ^ half_turn, z_ext[Z_W-2:0]});
    end
  end

  // ==========================================================================
  // Micro-rotations
  // ==========================================================================

  for (genvar i = 0; i < ITER; i++) begin : g_iter
    localparam logic signed [Z_W-1:0] ATAN = $signed(Z_W'(cordic_atan_step(i, Z_W)));

    always_ff @(posedge clk) begin
      if (valid_q[i]) begin
        if (!z_q[i][Z_W-1]) begin
          x_q[i+1] <= x_q[i] - (y_q[i] >>> i);
          y_q[i+1] <= y_q[i] + (x_q[i] >>> i);
          z_q[i+1] <= z_q[i] - ATAN;
        end else begin
          x_q[i+1] <= x_q[i] + (y_q[i] >>> i);
          y_q[i+1] <= y_q[i] - (x_q[i] >>> i);
          z_q[i+1] <= z_q[i] + ATAN;
        end
      end
    end
  end

  // ==========================================================================
  // Gain removal and rounding
  // ==========================================================================

  // Each constant multiply is split over two stages to keep each under one
  // 16x16 multiply.
  logic signed [PROD_W-1:0] x_high_q;
  logic signed [PROD_W-1:0] x_low_q;
  logic signed [PROD_W-1:0] y_high_q;
  logic signed [PROD_W-1:0] y_low_q;
  logic signed [   Z_W-1:0] z_unused;

  assign z_unused = z_q[ITER];

  always_ff @(posedge clk) begin
    if (valid_q[ITER]) begin
      x_high_q <= (PROD_W'(x_q[ITER]) * $signed(
          {1'b0, INV_GAIN[GAIN_W-1:GAIN_SPLIT]}
      )) <<< GAIN_SPLIT;
      y_high_q <= (PROD_W'(y_q[ITER]) * $signed(
          {1'b0, INV_GAIN[GAIN_W-1:GAIN_SPLIT]}
      )) <<< GAIN_SPLIT;
      x_low_q <= PROD_W'(x_q[ITER]) * $signed(
          {1'b0, INV_GAIN[GAIN_SPLIT-1:0]}
      ) + $signed(
          PROD_W'(1'b1) << (GAIN_W + GUARD - 1)
      );
      y_low_q <= PROD_W'(y_q[ITER]) * $signed(
          {1'b0, INV_GAIN[GAIN_SPLIT-1:0]}
      ) + $signed(
          PROD_W'(1'b1) << (GAIN_W + GUARD - 1)
      );
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[ITER+1]) begin
      out_x <= (IN_W + 1)'((x_high_q + x_low_q) >>> (GAIN_W + GUARD));
      out_y <= (IN_W + 1)'((y_high_q + y_low_q) >>> (GAIN_W + GUARD));
    end
  end

endmodule
