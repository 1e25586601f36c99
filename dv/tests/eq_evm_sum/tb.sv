// ============================================================================
// tb.sv : amr_eq_evm_sum against the exact pilot error sum
// ============================================================================

module tb;
  import amr_arith_tb_pkg::*;

  localparam int unsigned S_W = 24;
  localparam int unsigned POWER_W = 40;
  localparam int unsigned COUNT_W = 6;
  localparam int unsigned SUM_W = 42;
  localparam int unsigned LATENCY = 21;
  localparam int unsigned PILOTS = 56;
  localparam int unsigned RANDOM_OPS = 3000;
  localparam int unsigned WATCHDOG = 400000;
  localparam real PI = 3.14159265358979323846;
  localparam real ONE = 8192.0;
  localparam longint TONE_LIMIT = 32767;

  // The error sum must lie between the exact one and 2^-19 above it, in
  // units of 2^-26. At 40 dB SNR that is far inside 8 significant bits,
  // which the test also checks on its own.
  localparam real SUM_LIMIT = 128.0;
  localparam real DIGITS_LIMIT = 2.0 ** -9;

  // ==========================================================================
  // Harness
  // ==========================================================================

  logic                      clk;
  logic                      rst_n;
  logic                      in_valid;
  logic signed [    S_W-1:0] in_s_re;
  logic signed [    S_W-1:0] in_s_im;
  logic        [POWER_W-1:0] in_power;
  logic        [COUNT_W-1:0] in_count;
  logic                      out_valid;
  logic signed [  SUM_W-1:0] out_sum;

  amr_eq_evm_sum #(
      .S_W    (S_W),
      .POWER_W(POWER_W),
      .COUNT_W(COUNT_W),
      .SUM_W  (SUM_W)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_s_re  (in_s_re),
      .in_s_im  (in_s_im),
      .in_power (in_power),
      .in_count (in_count),
      .out_valid(out_valid),
      .out_sum  (out_sum)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Pilot sets
  // ==========================================================================

  typedef struct {
    longint s_re;
    longint s_im;
    longint power;
    int     count;
    real    snr_db;
  } sums_t;

  // One symbol's valid pilots, drawn as P e^(j phase) with amplitude a and
  // complex Gaussian noise at the drawn SNR, rounded to the tone format and
  // saturated like the equalizer's output. An SNR of 0 dB or below draws
  // noise alone.
  class pilot_set;
    rand int unsigned count;
    rand int unsigned snr_db;
    rand int unsigned amplitude_pct;
    rand bit          noiseless;

    constraint c_count {
      count dist {
        PILOTS           := 6,
        [1 : PILOTS - 1] :/ 3,
        0                := 1
      };
    }
    constraint c_snr {
      snr_db dist {
        40       := 4,
        [0 : 70] :/ 6
      };
    }
    constraint c_amplitude {amplitude_pct inside {[20 : 380]};}
    constraint c_noiseless {
      noiseless dist {
        1 := 1,
        0 := 9
      };
    }

    function real gauss();
      real u1;
      real u2;
      u1 = (real'($urandom) + 1.0) / 4294967297.0;
      u2 = real'($urandom) / 4294967296.0;
      return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
    endfunction

    function longint to_tone(real value);
      longint rounded;
      rounded = longint'(value * ONE);
      if (rounded > TONE_LIMIT) return TONE_LIMIT;
      if (rounded < -TONE_LIMIT) return -TONE_LIMIT;
      return rounded;
    endfunction

    function sums_t draw();
      sums_t sums;
      real   phase;
      real   amplitude;
      real   sigma;
      phase = 2.0 * PI * real'($urandom) / 4294967296.0;
      amplitude = real'(amplitude_pct) / 100.0;
      sigma = noiseless ? 0.0 : amplitude * $sqrt(0.5 * 10.0 ** (-real'(snr_db) / 10.0));
      if (snr_db == 0) amplitude = 0.0;
      sums = '{s_re: 0, s_im: 0, power: 0, count: count, snr_db: noiseless ? -1.0 : snr_db};
      for (int unsigned p = 0; p < count; p++) begin
        longint re;
        longint im;
        re = to_tone(amplitude * $cos(phase) + sigma * gauss());
        im = to_tone(amplitude * $sin(phase) + sigma * gauss());
        sums.s_re += re;
        sums.s_im += im;
        sums.power += re * re + im * im;
      end
      return sums;
    endfunction
  endclass

  // Every pilot at the same corner value, or half of them negated
  function automatic sums_t corner(longint re, longint im, int count, bit alternate);
    sums_t sums;
    sums = '{s_re: 0, s_im: 0, power: 0, count: count, snr_db: -1.0};
    for (int p = 0; p < count; p++) begin
      longint sign;
      sign = (alternate && p % 2 == 1) ? -1 : 1;
      sums.s_re += sign * re;
      sums.s_im += sign * im;
      sums.power += re * re + im * im;
    end
    return sums;
  endfunction

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  class scoreboard extends amr_arith_board #(sums_t);
    int unsigned at_40db;
    real         worst_above;
    real         worst_below;
    real         worst_digits_40db;

    function void check(logic signed [SUM_W-1:0] sum);
      sums_t s;
      real   want;
      real   error;
      if (!take(s, "error sum with no sums pending")) return;
      if ($isunknown(sum)) begin
        $error("unknown error sum for S (%0d, %0d)", s.s_re, s.s_im);
        errors++;
        return;
      end

      // Exact sum |z|^2 + n - 2 |S| in 2^-26 units
      want = real'(s.power) + real'(s.count) * (2.0 ** 26) -
          2.0 * ONE * $sqrt(real'(s.s_re) * real'(s.s_re) + real'(s.s_im) * real'(s.s_im));
      error = real'(sum) - want;
      if (error > worst_above) worst_above = error;
      if (-error > worst_below) worst_below = -error;
      if (error < 0.0 || error > SUM_LIMIT) begin
        $error("S (%0d, %0d), power %0d, n %0d: sum %0d, exact %f", s.s_re, s.s_im, s.power,
               s.count, sum, want);
        errors++;
      end
      if (s.snr_db == 40.0 && s.count == PILOTS) begin
        at_40db++;
        if (error / want > worst_digits_40db) worst_digits_40db = error / want;
        if (error / want > DIGITS_LIMIT) begin
          $error("40 dB: sum %0d against exact %f, beyond 8 significant bits", sum, want);
          errors++;
        end
      end
    endfunction
  endclass

  scoreboard board = new();

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      board.check(out_sum);
    end
  end

  // Sums are held for one cycle, and the next set waits out the pipeline
  task automatic drive(sums_t sums, int unsigned gap);
    in_valid = 1'b1;
    in_s_re  = S_W'(sums.s_re);
    in_s_im  = S_W'(sums.s_im);
    in_power = POWER_W'(sums.power);
    in_count = COUNT_W'(sums.count);
    @(negedge clk);
    if (rst_n) begin
      board.pending.push_back(sums);
    end
    in_valid = 1'b0;
    in_s_re  = 'x;
    in_s_im  = 'x;
    in_power = 'x;
    in_count = 'x;
    repeat (gap) @(negedge clk);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    pilot_set set;
    set = new();
    in_valid = 1'b0;
    in_s_re = '0;
    in_s_im = '0;
    in_power = '0;
    in_count = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Corners, the first one in the cycle after reset
    drive(corner(TONE_LIMIT, TONE_LIMIT, PILOTS, 0), LATENCY - 1);
    drive(corner(-TONE_LIMIT, -TONE_LIMIT, PILOTS, 0), LATENCY - 1);
    drive(corner(-TONE_LIMIT, TONE_LIMIT, PILOTS, 0), LATENCY - 1);
    drive(corner(TONE_LIMIT, -TONE_LIMIT, PILOTS, 1), LATENCY - 1);
    drive(corner(8192, 0, PILOTS, 0), LATENCY - 1);
    drive(corner(0, -8192, PILOTS, 0), LATENCY - 1);
    drive(corner(5793, 5793, PILOTS, 0), LATENCY - 1);
    drive(corner(1, 0, 1, 0), LATENCY - 1);
    drive(corner(0, 0, 0, 0), LATENCY - 1);
    drive(corner(0, 0, PILOTS, 0), LATENCY - 1);

    // Random sets, with a reset while one is in the pipeline
    for (int unsigned i = 0; i < RANDOM_OPS; i++) begin
      if (!set.randomize()) $fatal(1, "randomize failed");
      if (i == RANDOM_OPS / 2) begin
        drive(set.draw(), LATENCY / 2);
        rst_n = 1'b0;
        repeat (2) @(negedge clk);
        board.pending.delete();
        rst_n = 1'b1;
        continue;
      end
      drive(set.draw(), $urandom_range(LATENCY + 20, LATENCY - 1));
    end

    repeat (LATENCY + 5) @(negedge clk);
    board.missing("error sums");
    $display("checked %0d sums, worst %f above and %f below the exact sum, in 2^-26 units",
             board.checked, board.worst_above, board.worst_below);
    $display("%0d sets of 56 pilots at 40 dB, worst relative error %e", board.at_40db,
             board.worst_digits_40db);
    if (board.passed(RANDOM_OPS / 2) && board.at_40db > 50) begin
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
