// ============================================================================
// tb.sv : estimator against the model on random pairs
// ============================================================================

module tb;

  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_est_tb_pkg::*;

  localparam int RANDOM_PAIRS = 3;
  localparam longint WATCHDOG = 120_000;

  // Beats from a start to the start that cuts it: in the capture of T1 and
  // T2, while the transform gives T1 and T2, in the ratio lanes, in the
  // fixed-point passes, and around the result
  localparam int NUM_CUTS = 23;
  localparam int CUTS[NUM_CUTS] = '{
      1,
      2,
      3,
      4,
      5,
      200,
      290,
      292,
      400,
      511,
      512,
      513,
      560,
      700,
      800,
      801,
      820,
      850,
      900,
      1000,
      1060,
      1079,
      1080
  };

  `include "amr_est_tb_harness.svh"

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  est_env env;

  // A start flushes the transform and the stages after it. Their only reset
  // is rst_n, so a start never acts as an asynchronous reset.
  int     reset_splits = 0;

  always @(posedge clk or negedge clk) begin
    if ({u_dut.u_fft_core.rst_n, u_dut.u_bins.rst_n, u_dut.u_post.rst_n} !== {3{bus.rst_n}}) begin
      reset_splits++;
    end
  end

  function automatic est_stimulus make_pair(string name, bit lower);
    est_case     c = new();
    est_stimulus s;
    if (!c.randomize() with {lower == local:: lower;}) $fatal(1, "randomize failed");
    c.name = name;
    c.seed = $urandom();
    s = new(c, env.thr);
    s.build();
    return s;
  endfunction

  initial begin
    est_stimulus first;
    est_stimulus second;
    est_observed obs;
    int          cut;

    env = new(bus);
    env.start();
    env.reset(4);

    // A start in the first cycle after reset
    first = make_pair("after reset", 1'b0);
    env.run_pair(first, obs, 1'b1);

    // Random pairs, both halves
    for (int i = 0; i < RANDOM_PAIRS; i++) begin
      first = make_pair($sformatf("pair %0d", i), 1'(i % 2));
      env.idle($urandom_range(0, 40));
      env.run_pair(first, obs);
    end

    // A new start in mid-capture or mid-computation replaces the old pair
    first = make_pair("cut by a start", 1'b1);
    second = make_pair("start after a cut", 1'b0);
    cut = $urandom_range(5, 900);
    env.drive(first, cut);
    env.run_pair(second, obs);

    // A start at every phase of a running pair, each followed by a pair
    // that must come out exact
    foreach (CUTS[i]) begin
      first  = make_pair($sformatf("cut after %0d beats", CUTS[i]), 1'(i % 2));
      second = make_pair($sformatf("start %0d beats after a start", CUTS[i]), 1'((i + 1) % 2));
      env.cut(first, CUTS[i]);
      env.run_pair(second, obs, 1'b0, 1'b1);
      if (env.late_results != 0)
        $display("cut after %0d beats: a result in the cycle after the start", CUTS[i]);
      if (env.cut_results != 0) begin
        env.sb.fail($sformatf(
                    "%0d results from a pair cut after %0d beats", env.cut_results, CUTS[i]));
      end
    end

    // Reset under traffic, then a pair
    first  = make_pair("cut by reset", 1'b0);
    second = make_pair("after reset in traffic", 1'b1);
    env.drive(first, $urandom_range(5, 900));
    env.reset($urandom_range(1, 6));
    env.run_pair(second, obs, 1'b1);

    $display(
        "est_basic: %0d pairs, worst coefficient error %.2e, worst offset error %.2e, latest ready %0d cycles",
        env.sb.pairs, env.sb.worst_coef, env.sb.worst_eps, env.sb.worst_ready);
    if (reset_splits != 0)
      env.sb.fail($sformatf("%0d clock edges with a reset other than rst_n", reset_splits));
    if (env.sb.errors == 0 && env.sb.pairs == RANDOM_PAIRS + 3 + NUM_CUTS) $display("TEST PASSED");
    else $error("est_basic: %0d errors", env.sb.errors);
    $finish;
  end

endmodule
