// ============================================================================
// tb.sv : amr_cordic_vec against $sqrt and $atan2
// ============================================================================

module tb;
  import amr_arith_tb_pkg::*;

  localparam int unsigned IN_W = 18;
  localparam int unsigned ANG_W = 16;
  localparam int unsigned RANDOM_OPS = 20000;
  localparam int unsigned BATCH = 500;
  localparam int unsigned WATCHDOG = 200000;
  localparam real PI = 3.14159265358979323846;

  // Magnitude within one LSB. The angle is allowed one LSB plus 500 / |v|
  // LSB for a short vector |v|.
  localparam real MAG_LIMIT = 1.0;
  localparam real ANGLE_LIMIT = 1.0;
  localparam real ANGLE_NOISE = 500.0;

  // ==========================================================================
  // Harness
  // ==========================================================================

  logic                    clk;
  logic                    rst_n;
  logic                    in_valid;
  logic signed [ IN_W-1:0] in_x;
  logic signed [ IN_W-1:0] in_y;
  logic                    out_valid;
  logic        [   IN_W:0] out_mag;
  logic signed [ANG_W-1:0] out_angle;

  amr_cordic_vec #(
      .IN_W (IN_W),
      .ANG_W(ANG_W)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_x     (in_x),
      .in_y     (in_y),
      .out_valid(out_valid),
      .out_mag  (out_mag),
      .out_angle(out_angle)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Stimulus, model and scoreboard
  // ==========================================================================

  // The scale range is drawn once per batch, and the operands inside a
  // batch come from $urandom, because randomize() is slow in some
  // simulators.
  class vec_op;
    rand int unsigned            scale_low;
    rand int unsigned            scale_high;
    rand int unsigned            idle_weight;
    bit signed        [IN_W-1:0] x;
    bit signed        [IN_W-1:0] y;
    bit                          idle;

    constraint c_scale {
      scale_low inside {[0 : IN_W - 1]};
      scale_high inside {[scale_low : IN_W - 1]};
    }
    constraint c_idle {idle_weight inside {[0 : 50]};}

    // Shorter vectors as often as long ones
    function void next();
      int unsigned scale;
      scale = $urandom_range(scale_high, scale_low);
      x = IN_W'($urandom);
      y = IN_W'($urandom);
      x = x >>> scale;
      y = y >>> scale;
      idle = $urandom_range(99) < idle_weight;
    endfunction
  endclass

  typedef struct {
    longint x;
    longint y;
  } point_t;

  class scoreboard extends amr_arith_board #(point_t);
    real worst_mag;
    real worst_angle;
    real worst_product;

    function void check(logic [IN_W:0] mag, logic signed [ANG_W-1:0] angle);
      point_t p;
      real    want_mag;
      real    want_angle;
      real    mag_error;
      real    angle_error;
      real    angle_limit;
      if (!take(p)) return;
      if ($isunknown({mag, angle})) begin
        $error("(%0d, %0d): unknown result", p.x, p.y);
        errors++;
        return;
      end
      want_mag  = $sqrt(real'(p.x) * real'(p.x) + real'(p.y) * real'(p.y));
      mag_error = real'(mag) - want_mag;
      if (mag_error < 0.0) mag_error = -mag_error;
      if (mag_error > worst_mag) worst_mag = mag_error;
      if (mag_error > MAG_LIMIT) begin
        $error("(%0d, %0d): magnitude %0d, expected %f", p.x, p.y, mag, want_mag);
        errors++;
      end
      if (p.x == 0 && p.y == 0) return;

      // Angle compared modulo one turn
      want_angle  = $atan2(real'(p.y), real'(p.x)) / (2.0 * PI) * (2.0 ** ANG_W);
      angle_error = real'(angle) - want_angle;
      while (angle_error >= 2.0 ** (ANG_W - 1)) angle_error -= 2.0 ** ANG_W;
      while (angle_error < -(2.0 ** (ANG_W - 1))) angle_error += 2.0 ** ANG_W;
      if (angle_error < 0.0) angle_error = -angle_error;
      angle_limit = ANGLE_LIMIT + ANGLE_NOISE / want_mag;
      if ((angle_error - 1.0) * want_mag > worst_product)
        worst_product = (angle_error - 1.0) * want_mag;
      if (want_mag > 512.0 && angle_error > worst_angle) worst_angle = angle_error;
      if (angle_error > angle_limit) begin
        $error("(%0d, %0d): angle %0d, expected %f", p.x, p.y, angle, want_angle);
        errors++;
      end
    endfunction
  endclass

  scoreboard board = new();

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      board.check(out_mag, out_angle);
    end
  end

  task automatic drive(longint x, longint y);
    in_valid = 1'b1;
    in_x     = IN_W'(x);
    in_y     = IN_W'(y);
    @(negedge clk);
    if (rst_n) begin
      board.pending.push_back('{x: x, y: y});
    end
    in_valid = 1'b0;
    in_x     = 'x;
    in_y     = 'x;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    vec_op  op;
    longint full;
    longint least;
    op = new();
    full = (64'sd1 <<< (IN_W - 1)) - 1;
    least = -(64'sd1 <<< (IN_W - 1));
    in_valid = 1'b0;
    in_x = '0;
    in_y = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Corners, the first one in the cycle after reset
    drive(full, 0);
    drive(0, 0);
    drive(least, 0);
    drive(0, least);
    drive(0, full);
    drive(least, least);
    drive(full, full);
    drive(least, full);
    drive(full, least);
    drive(least, -1);
    drive(least, 1);
    drive(-1, 0);
    drive(1, 0);
    drive(0, 1);
    drive(0, -1);

    // Random traffic with gaps and a reset in the middle
    for (int unsigned i = 0; i < RANDOM_OPS; i++) begin
      if (i % BATCH == 0 && !op.randomize()) $fatal(1, "randomize failed");
      op.next();
      if (i == RANDOM_OPS / 2) begin
        rst_n = 1'b0;
        repeat (2) @(negedge clk);
        board.pending.delete();
        rst_n = 1'b1;
      end else if (op.idle) begin
        @(negedge clk);
      end
      drive(op.x, op.y);
    end

    repeat (30) @(negedge clk);
    board.missing();
    $display("checked %0d results, worst magnitude error %f LSB", board.checked, board.worst_mag);
    $display(
        "worst angle error %f LSB above |v| = 512, worst excess over one LSB times |v| %f (limit %f)",
        board.worst_angle, board.worst_product, ANGLE_NOISE);
    if (board.passed(RANDOM_OPS / 2)) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", board.errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule

// Valid latency assertions
bind amr_cordic_vec amr_latency_checker #(.LATENCY(LATENCY)) u_checker (.*);
