// ============================================================================
// tb.sv : estimator against the model on random pairs
// ============================================================================

module tb;

  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_est_tb_pkg::*;

  localparam int RANDOM_PAIRS = 3;
  localparam longint WATCHDOG = 40_000;

  `include "amr_est_tb_harness.svh"

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  est_env env;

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

    // Reset under traffic, then a pair
    first  = make_pair("cut by reset", 1'b0);
    second = make_pair("after reset in traffic", 1'b1);
    env.drive(first, $urandom_range(5, 900));
    env.reset($urandom_range(1, 6));
    env.run_pair(second, obs, 1'b1);

    $display(
        "est_basic: %0d pairs, worst coefficient error %.2e, worst offset error %.2e, latest ready %0d cycles",
        env.sb.pairs, env.sb.worst_coef, env.sb.worst_eps, env.sb.worst_ready);
    if (env.sb.errors == 0 && env.sb.pairs == RANDOM_PAIRS + 3) $display("TEST PASSED");
    else $error("est_basic: %0d errors", env.sb.errors);
    $finish;
  end

endmodule
