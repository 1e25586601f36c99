// ============================================================================
// tb.sv : amr_recip against real arithmetic
// ============================================================================

module tb;
  import amr_arith_tb_pkg::*;

  localparam int unsigned IN_W = 32;
  localparam int unsigned OUT_W = 18;
  localparam int unsigned RANDOM_OPS = 20000;
  localparam int unsigned BATCH = 500;
  localparam int unsigned WATCHDOG = 200000;
  localparam real TOLERANCE = 2.0 ** (-1.0 * real'(OUT_W - 2));

  // ==========================================================================
  // Harness
  // ==========================================================================

  logic             clk;
  logic             rst_n;
  logic             in_valid;
  logic [ IN_W-1:0] in_x;
  logic             out_valid;
  logic [OUT_W-1:0] out_mant;
  logic [      5:0] out_shift;

  amr_recip #(
      .IN_W (IN_W),
      .OUT_W(OUT_W)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_x     (in_x),
      .out_valid(out_valid),
      .out_mant (out_mant),
      .out_shift(out_shift)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Stimulus, model and scoreboard
  // ==========================================================================

  // The mix is drawn once per batch, and the operands inside a batch come
  // from $urandom, because randomize() is slow in some simulators.
  class recip_op;
    rand int unsigned            width_low;
    rand int unsigned            width_high;
    rand int unsigned            power_weight;
    rand int unsigned            idle_weight;
    bit               [IN_W-1:0] x;
    bit                          idle;

    constraint c_width {
      width_low inside {[1 : IN_W]};
      width_high inside {[width_low : IN_W]};
    }
    constraint c_weights {
      power_weight inside {[0 : 20]};
      idle_weight inside {[0 : 50]};
    }

    // Inputs spread evenly over the exponents of the batch range
    function void next();
      int unsigned width;
      width = $urandom_range(width_high, width_low);
      x = IN_W'($urandom) & ((IN_W'(1) << width) - 1'b1);
      x[width-1] = 1'b1;
      if ($urandom_range(99) < power_weight) begin
        x = IN_W'(1) << (width - 1);
      end
      idle = $urandom_range(99) < idle_weight;
    endfunction
  endclass

  class scoreboard extends amr_arith_board #(longint unsigned);
    real worst;

    function void check(logic [OUT_W-1:0] mant, logic [5:0] shift);
      longint unsigned x;
      int              exponent;
      real             got;
      real             want;
      real             error;
      if (!take(x)) return;
      if ($isunknown({mant, shift})) begin
        $error("1/%0d: unknown result", x);
        errors++;
        return;
      end
      if (x == 0) begin
        if (mant != '1 || shift != 0) begin
          $error("1/0: got mantissa %h shift %0d", mant, shift);
          errors++;
        end
        return;
      end
      exponent = $clog2(x + 1) - 1;
      if (shift != exponent) begin
        $error("1/%0d: shift %0d, expected %0d", x, shift, exponent);
        errors++;
      end
      // Exactly 0.5 is legal, as the rounded value just above 2^(s+1) - 1
      if (mant < (OUT_W'(1) << (OUT_W - 2)) || mant > (OUT_W'(1) << (OUT_W - 1))) begin
        $error("1/%0d: mantissa %h outside [0.5, 1]", x, mant);
        errors++;
      end
      got   = real'(mant) * 2.0 ** (-1.0 * real'(OUT_W - 1)) * 2.0 ** (-1.0 * real'(shift));
      want  = 1.0 / real'(x);
      error = (got - want) / want;
      if (error < 0.0) error = -error;
      if (error > worst) worst = error;
      if (error >= TOLERANCE) begin
        $error("1/%0d: relative error %g", x, error);
        errors++;
      end
    endfunction
  endclass

  scoreboard board = new();

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      board.check(out_mant, out_shift);
    end
  end

  task automatic drive(logic [IN_W-1:0] x);
    in_valid = 1'b1;
    in_x     = x;
    @(negedge clk);
    if (rst_n) begin
      board.pending.push_back(x);
    end
    in_valid = 1'b0;
    in_x     = 'x;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    recip_op op;
    op = new();
    in_valid = 1'b0;
    in_x = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Corners, the first one in the cycle after reset
    drive(1);
    drive('0);
    drive(2);
    drive(3);
    drive('1);
    drive(IN_W'(1) << (IN_W - 1));
    drive((IN_W'(1) << (IN_W - 1)) - 1'b1);
    for (int unsigned k = 0; k < 256; k++) begin
      drive(IN_W'(256 + k));
      drive(IN_W'((256 + k) * 2 + 1) << 20);
    end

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
      drive(op.x);
    end

    repeat (12) @(negedge clk);
    board.missing();
    $display("checked %0d results, worst relative error %g (limit %g)", board.checked, board.worst,
             TOLERANCE);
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
bind amr_recip amr_latency_checker #(.LATENCY(LATENCY)) u_checker (.*);
