// ============================================================================
// tb.sv : amr_sqrt against an exact integer model
// ============================================================================

module tb;
  import amr_arith_tb_pkg::*;

  localparam int unsigned IN_W = 32;
  localparam int unsigned ROOT_W = (IN_W + 1) / 2;
  localparam int unsigned RANDOM_OPS = 20000;
  localparam int unsigned BATCH = 500;
  localparam int unsigned WATCHDOG = 200000;

  // ==========================================================================
  // Harness
  // ==========================================================================

  logic              clk;
  logic              rst_n;
  logic              in_valid;
  logic [  IN_W-1:0] in_x;
  logic              out_valid;
  logic [ROOT_W-1:0] out_root;

  amr_sqrt #(
      .IN_W(IN_W)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_x     (in_x),
      .out_valid(out_valid),
      .out_root (out_root)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Stimulus, model and scoreboard
  // ==========================================================================

  // The mix of operand shapes and gaps is drawn once per batch, and the
  // operands inside a batch come from $urandom, because randomize() is slow
  // in some simulators.
  class sqrt_op;
    rand int unsigned            square_weight;
    rand int unsigned            neighbour_weight;
    rand int unsigned            small_weight;
    rand int unsigned            idle_weight;
    bit               [IN_W-1:0] x;
    bit                          idle;

    constraint c_weights {
      square_weight inside {[0 : 30]};
      neighbour_weight inside {[0 : 30]};
      small_weight inside {[0 : 20]};
      idle_weight inside {[0 : 50]};
    }

    // Squares and their neighbours, small values and plain random values
    function void next();
      longint unsigned root;
      int unsigned     pick;
      x = IN_W'($urandom);
      root = x[ROOT_W-1:0];
      pick = $urandom_range(99);
      if (pick < square_weight) begin
        x = IN_W'(root * root);
      end else if (pick < square_weight + neighbour_weight) begin
        x = IN_W'(root * root - 1);
      end else if (pick < square_weight + neighbour_weight + small_weight) begin
        x = x & IN_W'(16'hffff);
      end
      idle = $urandom_range(99) < idle_weight;
    endfunction
  endclass

  class sqrt_model;
    static function longint unsigned expected(longint unsigned x);
      longint unsigned root;
      root = longint'($floor($sqrt(real'(x))));
      while (root * root > x) root--;
      while ((root + 1) * (root + 1) <= x) root++;
      return root;
    endfunction
  endclass

  class scoreboard extends amr_arith_board #(longint unsigned);
    function void expect_root(longint unsigned x);
      pending.push_back(x);
    endfunction

    function void check(logic [ROOT_W-1:0] root);
      longint unsigned x;
      if (!take(x, $sformatf("result %0d with no input pending", root))) return;
      if ($isunknown(root) || root != ROOT_W'(sqrt_model::expected(x))) begin
        $error("sqrt(%0d): got %0d, expected %0d", x, root, sqrt_model::expected(x));
        errors++;
      end
    endfunction

    function void flush();
      pending.delete();
    endfunction
  endclass

  scoreboard board = new();

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      board.check(out_root);
    end
  end

  task automatic drive(logic [IN_W-1:0] x);
    in_valid = 1'b1;
    in_x     = x;
    @(negedge clk);
    if (rst_n) begin
      board.expect_root(x);
    end
    in_valid = 1'b0;
    in_x     = 'x;
  endtask

  task automatic reset_pulse(int unsigned cycles);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    board.flush();
    rst_n = 1'b1;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    sqrt_op op;
    op = new();
    in_valid = 1'b0;
    in_x = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Corners, the first one in the cycle after reset
    drive('0);
    drive(1);
    drive(2);
    drive(3);
    drive(4);
    drive('1);
    drive(IN_W'(64'hffff_fffe));
    drive(IN_W'(64'hfffe_0001));
    drive(IN_W'(64'hfffe_0000));
    drive(IN_W'(1) << (IN_W - 1));
    drive(IN_W'(1) << (IN_W - 2));

    // Random traffic with gaps and a reset in the middle
    for (int unsigned i = 0; i < RANDOM_OPS; i++) begin
      if (i % BATCH == 0 && !op.randomize()) $fatal(1, "randomize failed");
      op.next();
      if (i == RANDOM_OPS / 2) begin
        reset_pulse(2);
        drive(op.x);
        continue;
      end
      if (op.idle) begin
        @(negedge clk);
      end
      drive(op.x);
    end

    repeat (ROOT_W + 4) @(negedge clk);
    board.missing();
    if (board.passed(RANDOM_OPS / 2)) begin
      $display("checked %0d results", board.checked);
      $display("TEST PASSED");
    end else begin
      $error("%0d errors in %0d results", board.errors, board.checked);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule

// Valid latency assertions
bind amr_sqrt amr_latency_checker #(.LATENCY(LATENCY)) u_checker (.*);
