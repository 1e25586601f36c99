// ============================================================================
// amr_cordic_rot.sv : pipelined CORDIC, vector rotation
// ============================================================================

module amr_cordic_rot
  import amr_cordic_pkg::*;
#(
    parameter int unsigned IN_W     = 18,
    parameter int unsigned ANG_W    = 16,
    // Input bits below the LSB of IN_W, which enter the guard bits
    parameter int unsigned IN_FRAC  = 0,
    // Output bits rounded off together with the gain
    parameter int unsigned OUT_DROP = 0
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           in_valid,
    input  logic signed [IN_W+IN_FRAC-1:0] in_x,
    input  logic signed [IN_W+IN_FRAC-1:0] in_y,
    input  logic signed [       ANG_W-1:0] in_angle,
    output logic                           out_valid,
    output logic signed [ IN_W-OUT_DROP:0] out_x,
    output logic signed [ IN_W-OUT_DROP:0] out_y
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

  assign x_ext = XY_W'(in_x) <<< (GUARD - IN_FRAC);
  assign y_ext = XY_W'(in_y) <<< (GUARD - IN_FRAC);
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

  // The gain is applied as a carry-save sum over the signed digits of
  // INV_GAIN, in place of a multiply that missed the clock at IN_W = 20. The
  // rounding constant and the corrections of the negated rows form one
  // constant row. The low LOW_W bits are added in the same stage and pass on
  // only their carry, which leaves one 32-bit add for the last stage.
  localparam logic [GAIN_W:0] GAIN_PLUS = (GAIN_W + 1)'(csd_digits(INV_GAIN, 1'b0));
  localparam logic [GAIN_W:0] GAIN_MINUS = (GAIN_W + 1)'(csd_digits(INV_GAIN, 1'b1));
  localparam logic [PROD_W-1:0] ROUND = PROD_W'(1) << (GAIN_W + GUARD + OUT_DROP - 1);
  localparam logic [PROD_W-1:0] GAIN_CONST = ROUND + PROD_W'(GAIN_MINUS);
  localparam int unsigned LOW_W = PROD_W - 32;
  localparam int unsigned HIGH_W = PROD_W - LOW_W;

  function automatic logic [1:0][PROD_W-1:0] gain_rows(input logic signed [XY_W-1:0] value);
    logic [PROD_W-1:0] wide;
    logic [PROD_W-1:0] row;
    logic [PROD_W-1:0] sum;
    logic [PROD_W-1:0] carry;
    logic [PROD_W-1:0] next_sum;
    wide  = PROD_W'(value);
    sum   = GAIN_CONST;
    carry = '0;
    for (int unsigned k = 0; k <= GAIN_W; k++) begin
      if (GAIN_PLUS[k] || GAIN_MINUS[k]) begin
        row      = (GAIN_MINUS[k] ? ~wide : wide) << k;
        next_sum = sum ^ carry ^ row;
        carry    = ((sum & carry) | (sum & row) | (carry & row)) << 1;
        sum      = next_sum;
      end
    end
    return {carry, sum};
  endfunction

  logic        [       1:0][PROD_W-1:0] x_rows;
  logic        [       1:0][PROD_W-1:0] y_rows;
  logic        [   LOW_W:0]             x_low;
  logic        [   LOW_W:0]             y_low;
  logic        [HIGH_W-1:0]             x_sum_q;
  logic        [HIGH_W-1:0]             x_carry_q;
  logic                                 x_low_carry_q;
  logic        [HIGH_W-1:0]             y_sum_q;
  logic        [HIGH_W-1:0]             y_carry_q;
  logic                                 y_low_carry_q;
  logic signed [   Z_W-1:0]             z_unused;

  assign z_unused = z_q[ITER];
  assign x_rows   = gain_rows(x_q[ITER]);
  assign y_rows   = gain_rows(y_q[ITER]);
  assign x_low    = (LOW_W + 1)'(x_rows[0][LOW_W-1:0]) + (LOW_W + 1)'(x_rows[1][LOW_W-1:0]);
  assign y_low    = (LOW_W + 1)'(y_rows[0][LOW_W-1:0]) + (LOW_W + 1)'(y_rows[1][LOW_W-1:0]);

  always_ff @(posedge clk) begin
    if (valid_q[ITER]) begin
      x_sum_q       <= x_rows[0][PROD_W-1:LOW_W];
      x_carry_q     <= x_rows[1][PROD_W-1:LOW_W];
      x_low_carry_q <= x_low[LOW_W];
      y_sum_q       <= y_rows[0][PROD_W-1:LOW_W];
      y_carry_q     <= y_rows[1][PROD_W-1:LOW_W];
      y_low_carry_q <= y_low[LOW_W];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[ITER+1]) begin
      out_x <= (IN_W + 1 - OUT_DROP)'((x_sum_q + x_carry_q + HIGH_W'(x_low_carry_q)) >>
                                      (GAIN_W + GUARD + OUT_DROP - LOW_W));
      out_y <= (IN_W + 1 - OUT_DROP)'((y_sum_q + y_carry_q + HIGH_W'(y_low_carry_q)) >>
                                      (GAIN_W + GUARD + OUT_DROP - LOW_W));
    end
  end

endmodule
