// ============================================================================
// tb.sv : amr_cordic_rot against real rotation
// ============================================================================

module tb;
  import amr_arith_tb_pkg::*;

  localparam int unsigned IN_W = 18;
  localparam int unsigned ANG_W = 16;
  localparam int unsigned RANDOM_OPS = 20000;
  localparam int unsigned BATCH = 500;
  localparam int unsigned WATCHDOG = 200000;
  localparam real PI = 3.14159265358979323846;
  localparam real LIMIT = 1.0;

  // ==========================================================================
  // Harness
  // ==========================================================================

  logic                    clk;
  logic                    rst_n;
  logic                    in_valid;
  logic signed [ IN_W-1:0] in_x;
  logic signed [ IN_W-1:0] in_y;
  logic signed [ANG_W-1:0] in_angle;
  logic                    out_valid;
  logic signed [   IN_W:0] out_x;
  logic signed [   IN_W:0] out_y;

  amr_cordic_rot #(
      .IN_W (IN_W),
      .ANG_W(ANG_W)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_x     (in_x),
      .in_y     (in_y),
      .in_angle (in_angle),
      .out_valid(out_valid),
      .out_x    (out_x),
      .out_y    (out_y)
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
  class rot_op;
    rand int unsigned             scale_low;
    rand int unsigned             scale_high;
    rand int unsigned             idle_weight;
    bit signed        [ IN_W-1:0] x;
    bit signed        [ IN_W-1:0] y;
    bit signed        [ANG_W-1:0] angle;
    bit                           idle;

    constraint c_scale {
      scale_low dist {
        0 := 1,
        [1 : IN_W - 1] :/ 1
      };
      scale_high inside {[scale_low : IN_W - 1]};
    }
    constraint c_idle {idle_weight inside {[0 : 50]};}

    function void next();
      int unsigned scale;
      scale = $urandom_range(scale_high, scale_low);
      x = IN_W'($urandom);
      y = IN_W'($urandom);
      angle = ANG_W'($urandom);
      x = x >>> scale;
      y = y >>> scale;
      idle = $urandom_range(99) < idle_weight;
    endfunction
  endclass

  typedef struct {
    longint x;
    longint y;
    longint angle;
  } rot_t;

  class scoreboard extends amr_arith_board #(rot_t);
    real worst;

    function void check(logic signed [IN_W:0] got_x, logic signed [IN_W:0] got_y);
      rot_t p;
      real  phase;
      real  want_x;
      real  want_y;
      real  error_x;
      real  error_y;
      if (!take(p)) return;
      if ($isunknown({got_x, got_y})) begin
        $error("(%0d, %0d) by %0d: unknown result", p.x, p.y, p.angle);
        errors++;
        return;
      end
      phase   = 2.0 * PI * real'(p.angle) / (2.0 ** ANG_W);
      want_x  = real'(p.x) * $cos(phase) - real'(p.y) * $sin(phase);
      want_y  = real'(p.x) * $sin(phase) + real'(p.y) * $cos(phase);
      error_x = real'(got_x) - want_x;
      error_y = real'(got_y) - want_y;
      if (error_x < 0.0) error_x = -error_x;
      if (error_y < 0.0) error_y = -error_y;
      if (error_x > worst) worst = error_x;
      if (error_y > worst) worst = error_y;
      if (error_x > LIMIT || error_y > LIMIT) begin
        $error("(%0d, %0d) by %0d: got (%0d, %0d), expected (%f, %f)", p.x, p.y, p.angle, got_x,
               got_y, want_x, want_y);
        errors++;
      end
    endfunction
  endclass

  scoreboard board = new();

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      board.check(out_x, out_y);
    end
  end

  task automatic drive(longint x, longint y, longint angle);
    in_valid = 1'b1;
    in_x     = IN_W'(x);
    in_y     = IN_W'(y);
    in_angle = ANG_W'(angle);
    @(negedge clk);
    if (rst_n) begin
      board.pending.push_back('{x: x, y: y, angle: angle});
    end
    in_valid = 1'b0;
    in_x     = 'x;
    in_y     = 'x;
    in_angle = 'x;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    rot_op  op;
    longint full;
    longint least;
    longint quarter;
    op = new();
    full = (64'sd1 <<< (IN_W - 1)) - 1;
    least = -(64'sd1 <<< (IN_W - 1));
    quarter = 64'sd1 <<< (ANG_W - 2);
    in_valid = 1'b0;
    in_x = '0;
    in_y = '0;
    in_angle = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Corners, the first one in the cycle after reset
    drive(full, 0, 0);
    drive(0, 0, 1234);
    for (int i = 0; i < 8; i++) begin
      drive(least, least, (quarter * i) >>> 1);
      drive(full, full, -((quarter * i) >>> 1));
      drive(least, full, ((quarter * i) >>> 1) + 1);
      drive(full, least, ((quarter * i) >>> 1) - 1);
    end
    drive(least, 0, -(2 * quarter));
    drive(0, least, 2 * quarter - 1);
    drive(least, least, quarter - 1);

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
      drive(op.x, op.y, op.angle);
    end

    repeat (30) @(negedge clk);
    board.missing();
    $display("checked %0d results, worst error %f LSB (limit %f)", board.checked, board.worst,
             LIMIT);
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
bind amr_cordic_rot amr_latency_checker #(.LATENCY(LATENCY)) u_checker (.*);
