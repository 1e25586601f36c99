// ============================================================================
// tb.sv : rounding floor of the noise ratio with the noise off
// ============================================================================

module tb;

  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_est_tb_pkg::*;

  localparam int PAIRS = 12;
  localparam int NOISE_OFF_DB = 300;
  localparam real FLOOR_LIMIT = 1.0 / 4194304.0;
  localparam longint WATCHDOG = 400_000;

  `include "amr_est_tb_harness.svh"

  // ==========================================================================
  // Cases
  // ==========================================================================

  est_env env;

  function automatic real ratio_value(logic [NOISE_RATIO_W-1:0] value);
    int exponent = int'(value[NOISE_RATIO_W-1-:NOISE_RATIO_EXP_W]);
    int mantissa = int'(value[NOISE_RATIO_MANT_W-1:0]);
    return real'(mantissa) / $pow(2.0, real'(exponent + NOISE_RATIO_BIAS));
  endfunction

  // A fractional offset keeps T1 and T2 apart at sample level, so their
  // rounding errors do not cancel. With one path and the window on, the
  // model's own q stays near the converter's quantization. Without the
  // window the image leaks into the used bins and turns against the signal
  // from T1 to T2, which hides the floor.
  function automatic est_stimulus make_case(int n);
    est_case     c = new();
    est_stimulus s;
    if (!c.randomize() with {
          eps_frac_x1000 inside {[-450 : -50], [50 : 450]};
          irr_x10 inside {[100 : 250]};
          taps == 1;
        })
      $fatal(1, "randomize failed");
    c.snr_db = NOISE_OFF_DB;
    c.window_enable = 1'b1;
    c.lower = 1'(n % 2);
    c.name = "floor";
    c.seed = $urandom();
    s = new(c, env.thr);
    s.build();
    return s;
  endfunction

  initial begin
    est_stimulus s;
    est_observed o;
    real         floor;
    real         low;
    real         high;
    real         sum;
    int          used;

    low  = 1.0;
    high = -1.0;
    sum  = 0.0;
    used = 0;
    env  = new(bus);
    env.start();
    env.reset(4);
    env.idle(8);

    for (int p = 0; p < PAIRS; p++) begin
      s = make_case(p);
      env.run_pair(s, o);
      env.sb.check(s, o);
      if (o.rejected() || s.expected.rejected) continue;
      floor = ratio_value(o.result.noise_ratio) - s.expected.q;
      $display("est_q_floor: %s: q %.4e, model %.4e, floor %.3e", s.c.describe(),
               ratio_value(o.result.noise_ratio), s.expected.q, floor);
      if (floor < low) low = floor;
      if (floor > high) high = floor;
      sum += floor;
      used++;
      if (floor <= 0.0 || floor > FLOOR_LIMIT) begin
        env.sb.fail($sformatf(
                    "%s: q %.4e, model %.4e, floor outside 0 to %.3e",
                    s.c.describe(),
                    ratio_value(
                        o.result.noise_ratio
                    ),
                    s.expected.q,
                    FLOOR_LIMIT
                    ));
      end
    end
    if (used == 0) env.sb.fail("no accepted pair");
    else
      $display("est_q_floor: floor of q over %0d pairs %.3e to %.3e, mean %.3e (%.1f dB)", used,
               low, high, sum / used, db10(sum / used));

    if (env.sb.errors == 0) $display("TEST PASSED");
    else $error("est_q_floor: %0d errors", env.sb.errors);
    $finish;
  end

endmodule
