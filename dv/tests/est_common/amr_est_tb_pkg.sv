// ============================================================================
// amr_est_tb_pkg.sv : estimator testbench classes
// ============================================================================

package amr_est_tb_pkg;

  import amr_pkg::*;
  import amr_model_pkg::*;

  // ==========================================================================
  // Thresholds, shared by the model and the register values
  // ==========================================================================

  class est_thresholds;
    real im_beta_max = 0.9;
    real image_max   = 0.5;
    real spread_max  = 0.5;
    real offset_max  = 0.375;
    int  weak_shift  = 4;

    function cfg_est_t to_cfg(bit window_enable);
      cfg_est_t cfg;
      cfg.window_enable = window_enable;
      cfg.im_beta_max   = 16'($rtoi(im_beta_max * 65536.0));
      cfg.image_max     = 16'($rtoi(image_max * 65536.0));
      cfg.spread_max    = 16'($rtoi(spread_max * 65536.0));
      cfg.offset_max    = 16'($rtoi(offset_max * 4096.0));
      cfg.weak_shift    = 8'(weak_shift);
      return cfg;
    endfunction

    function amr_model_rx_cfg to_model(bit window_enable, int backoff);
      amr_model_rx_cfg cfg = new();
      cfg.backoff       = backoff;
      cfg.window_enable = window_enable;
      cfg.im_beta_max   = im_beta_max;
      cfg.image_max     = image_max;
      cfg.spread_max    = spread_max;
      cfg.offset_max    = offset_max;
      cfg.weak_shift    = weak_shift;
      cfg.min_tones     = 64;
      return cfg;
    endfunction
  endclass

  // ==========================================================================
  // One training pair
  // ==========================================================================

  class est_case;
    rand int         irr_x10;
    rand int         psi_x10;
    rand int         eps_int;
    rand int         eps_frac_x1000;
    rand int         coarse_error_x1000;
    rand int         snr_db;
    rand bit         lower;
    rand int         backoff;
    rand int         taps;
    rand bit         window_enable;
    real             eta                     = -1.0;
    bit              saturate;
    int              fixed_delays       [$];
    real             ppm                     = 0.0;
    bit              acquire;
    longint unsigned seed;
    string           name                    = "random";

    constraint c_range {
      irr_x10 inside {[60 : 250]};
      psi_x10 inside {[-150 : 150]};
      eps_int inside {[-4 : 4]};
      eps_frac_x1000 inside {[-450 : 450]};
      coarse_error_x1000 inside {[-250 : 250]};
      snr_db inside {[25 : 45]};
      backoff inside {[0 : 8]};
      taps inside {[1 : 4]};
    }

    function real irr_db();
      return real'(irr_x10) / 10.0;
    endfunction

    // A large psi leaves no room for a high image rejection, so psi is
    // limited to what the rejection allows.
    function real psi_deg();
      real limit = $atan($sqrt(0.5 / $pow(10.0, irr_db() / 10.0))) * 180.0 / PI;
      real psi = real'(psi_x10) / 10.0;
      if (eta >= 0.0) return psi;
      return (psi > limit) ? limit : (psi < -limit) ? -limit : psi;
    endfunction

    function real eps();
      return real'(eps_int) + real'(eps_frac_x1000) / 1000.0;
    endfunction

    function real coarse_error();
      return real'(coarse_error_x1000) / 1000.0;
    endfunction

    // Timing rate in samples a slot that the loop holds for this clock offset
    function real rate();
      return -2304.0 * ppm * 1.0e-6;
    endfunction

    // The pair of an acquisition is estimated with a zero rate
    function real estimate_rate();
      return acquire ? 0.0 : rate();
    endfunction

    function string describe();
      string drift = (ppm != 0.0) ? $sformatf(", %.0f ppm", ppm) : "";
      if (acquire) drift = {drift, ", acquisition"};
      return $sformatf(
          "%s: irr %.1f dB psi %.1f deg eps %.3f snr %0d dB %s half, backoff %0d, %0d taps, window %0d%s%s",
          name,
          irr_db(),
          psi_deg(),
          eps(),
          snr_db,
          lower ? "lower" : "upper",
          8 * backoff,
          taps,
          window_enable,
          saturate ? ", saturated" : "",
          drift
      );
    endfunction
  endclass

  // ==========================================================================
  // Stimulus: the model's stream around one pair, and its estimate
  // ==========================================================================

  class est_stimulus;
    est_case                         c;
    est_thresholds                   thr;
    amr_model_channel                channel;
    amr_model_stream                 st;
    amr_model_rx                     rx;
    amr_model_symbol                 pair;
    amr_model_est                    expected;
    logic signed      [COARSE_W-1:0] coarse_q;
    real                             coarse;
    longint                          first_sample;
    sample_beat_t                    beats        [$];
    int                              start_beat;

    localparam int LEAD_BEATS = 16;
    localparam int TAIL_BEATS = 16;

    function new(est_case c, est_thresholds thr);
      this.c   = c;
      this.thr = thr;
    endfunction

    function void build();
      amr_model_superframe sf = new();
      amr_rng              rng = new(c.seed);
      int                  delays            [$];
      cplx_r               gains             [$];
      longint              t1_start;

      // Channel
      channel = new();
      channel.seed = c.seed;
      channel.psi_deg = c.psi_deg();
      if (c.eta >= 0.0) channel.eta = c.eta;
      else channel.set_image_rejection(c.irr_db());
      channel.eps = c.eps();
      channel.ppm = c.ppm;
      channel.snr_db = real'(c.snr_db);
      if (c.fixed_delays.size() > 0) begin
        foreach (c.fixed_delays[t]) begin
          delays.push_back(c.fixed_delays[t]);
          gains.push_back(c_make(1.0, 0.0));
        end
      end else begin
        delays.push_back(0);
        gains.push_back(c_make(1.0, 0.0));
        for (int t = 1; t < c.taps; t++) begin
          delays.push_back(int'(rng.range(1, 40)));
          gains.push_back(c_scale(rng.cgauss(1.0), 0.5));
        end
      end
      channel.set_taps(delays, gains);
      if (c.saturate) begin
        channel.burst_gain = 8.0;
        channel.burst_len  = 600;
      end

      // One superframe; its preamble pair is replaced for a lower-half case
      st = new(channel);
      st.add_gap(8 * 40);
      sf.n_data = 1;
      sf.modulation = 0;
      sf.far_seq = 0;
      sf.payload_seed = c.seed;
      st.add(sf);
      if (c.lower) begin
        amr_model_symbol lower_pair = amr_model_tx::pair(0, 1);
        lower_pair.start = sf.sym[1].start;
        sf.sym[1] = lower_pair;
      end
      pair = sf.sym[1];
      if (c.saturate) channel.burst_start = pair.window_nominal(0) + 700;
      st.render();

      // Coarse offset as the detector would report it
      coarse = c.eps() + c.coarse_error();
      coarse_q = COARSE_W'($rtoi(coarse * 256.0 + (coarse >= 0.0 ? 0.5 : -0.5)));
      coarse = real'(coarse_q) / 256.0;

      // Model estimate on the same converter samples
      rx = new(st, thr.to_model(c.window_enable, 8 * c.backoff));
      expected = rx.estimate(pair, coarse, c.estimate_rate());

      // Conditioned beats from a little before T1 to a little after T2
      t1_start = rx.win_start(pair, 0);
      if (t1_start % 8 != 0) $fatal(1, "T1 window not on a beat boundary");
      first_sample = t1_start - 8 * LEAD_BEATS;
      start_beat   = LEAD_BEATS;
      beats.delete();
      for (int b = 0; b < LEAD_BEATS + 2 * WIN_CYCLES + TAIL_BEATS; b++) begin
        sample_beat_t beat;
        for (int lane = 0; lane < LANES; lane++) begin
          longint n = first_sample + 8 * b + lane;
          beat.sample[lane].re = SAMPLE_W'(st.adc_i[n] * 16);
          beat.sample[lane].im = SAMPLE_W'(st.adc_q[n] * 16);
          beat.sat[lane] = st.sat_at(n);
          beat.unc[lane] = 1'b0;
        end
        beats.push_back(beat);
      end
    endfunction
  endclass

  // ==========================================================================
  // Result of one pair from the hardware
  // ==========================================================================

  class est_observed;
    est_result_t result;
    int          ready_cycles;

    function real coef(int index);
      case (index)
        0:       return real'(result.set.c11) / 16384.0;
        1:       return real'(result.set.c12) / 16384.0;
        2:       return real'(result.set.c21) / 16384.0;
        default: return real'(result.set.c22) / 16384.0;
      endcase
    endfunction

    function real eps_hat();
      return real'(result.eps_hat) / 4096.0;
    endfunction

    function real nco_eps();
      return -real'(result.set.nco_step) / 2097152.0;
    endfunction

    function cplx_r beta();
      return c_make(real'(result.beta_re) / 65536.0, real'(result.beta_im) / 65536.0);
    endfunction

    function bit rejected();
      return |result.reject;
    endfunction
  endclass

  // ==========================================================================
  // Measures
  // ==========================================================================

  function automatic real abs_real(real x);
    return (x < 0.0) ? -x : x;
  endfunction

  // Image left by a real 2x2 correction applied to r = alpha z + beta z*, in
  // dB below the signal
  function automatic real residual_image_db(real c[4], cplx_r alpha, cplx_r beta);
    cplx_r a = c_make((c[0] + c[3]) / 2.0, (c[2] - c[1]) / 2.0);
    cplx_r b = c_make((c[0] - c[3]) / 2.0, (c[2] + c[1]) / 2.0);
    cplx_r g = c_add(c_mul(a, alpha), c_mul(b, c_conj(beta)));
    cplx_r h = c_add(c_mul(a, beta), c_mul(b, c_conj(alpha)));
    return db10(c_abs2(g) / c_abs2(h));
  endfunction

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  class est_scoreboard;
    int pairs;
    int errors;
    real coef_tol = 2.0e-3;
    real eps_tol = 1.0e-3;
    real worst_coef;
    real worst_eps;
    int worst_ready;

    function void fail(string msg);
      errors++;
      $error("%s", msg);
    endfunction

    function string reject_text(est_reject_t r);
      string text = "";
      if (r.im_beta) text = {text, " im_beta"};
      if (r.image) text = {text, " image"};
      if (r.spread) text = {text, " spread"};
      if (r.offset) text = {text, " offset"};
      if (r.flagged) text = {text, " flagged"};
      if (r.weak_tones) text = {text, " weak_tones"};
      if (r.branch) text = {text, " branch"};
      return text;
    endfunction

    // Compare one hardware result with the model's estimate of the same pair
    function void check(est_stimulus s, est_observed o);
      amr_model_est e = s.expected;
      real          diff;
      pairs++;
      if (o.ready_cycles > int'(EST_DEADLINE)) begin
        fail($sformatf(
             "%s: ready %0d cycles after the last T2 sample", s.c.describe(), o.ready_cycles));
      end
      if (o.ready_cycles > worst_ready) worst_ready = o.ready_cycles;
      if (reject_text(o.result.reject) != e.reason) begin
        fail($sformatf(
             "%s: reject bits '%s', model '%s'",
             s.c.describe(),
             reject_text(
                 o.result.reject
             ),
             e.reason
             ));
      end
      if (e.rejected) return;
      for (int i = 0; i < 4; i++) begin
        diff = abs_real(o.coef(i) - e.c[i]);
        if (diff > worst_coef) worst_coef = diff;
        if (diff > coef_tol) begin
          fail($sformatf("%s: c%0d %.5f, model %.5f", s.c.describe(), i, o.coef(i), e.c[i]));
        end
      end
      diff = abs_real(o.eps_hat() - e.eps_hat);
      if (diff > worst_eps) worst_eps = diff;
      if (diff > eps_tol)
        fail($sformatf("%s: eps_hat %.5f, model %.5f", s.c.describe(), o.eps_hat(), e.eps_hat));
      if (abs_real(o.nco_eps() - e.eps_hat) > eps_tol) begin
        fail($sformatf(
             "%s: NCO step gives eps %.5f, model %.5f", s.c.describe(), o.nco_eps(), e.eps_hat));
      end
      if (abs_real(real'(o.result.eps_frac) / 4096.0 - e.eps_f) > eps_tol) begin
        fail($sformatf(
             "%s: eps_frac %.5f, model %.5f",
             s.c.describe(),
             real'(o.result.eps_frac) / 4096.0,
             e.eps_f
             ));
      end
      diff = c_abs2(c_sub(o.beta(), e.beta));
      if (diff > coef_tol * coef_tol) begin
        fail($sformatf(
             "%s: beta (%.5f, %.5f), model (%.5f, %.5f)",
             s.c.describe(),
             o.beta().re,
             o.beta().im,
             e.beta.re,
             e.beta.im
             ));
      end
    endfunction
  endclass

  // ==========================================================================
  // Driver, monitor and test environment
  // ==========================================================================

  class est_env;
    virtual amr_est_if vif;
    est_thresholds     thr;
    est_scoreboard     sb;
    longint            cycle;
    longint            t0_cycle;
    longint            start_cycle;
    est_result_t       results        [$];
    longint            result_cycles  [$];
    int                cut_results;
    real               published_rate;
    int                late_results;

    localparam int TIMEOUT = 1200;

    function new(virtual amr_est_if vif);
      this.vif = vif;
      thr = new();
      sb = new();
    endfunction

    task start();
      vif.rst_n <= 1'b0;
      vif.valid <= 1'b0;
      vif.start <= 1'b0;
      vif.lower_half <= 1'b0;
      vif.coarse <= '0;
      vif.acquire <= 1'b0;
      vif.timing <= '0;
      vif.beat <= '0;
      vif.cfg <= thr.to_cfg(1'b0);
      fork
        monitor();
      join_none
    endtask

    task monitor();
      forever begin
        @(posedge vif.clk);
        cycle++;
        if (vif.rst_n && vif.result_valid) begin
          results.push_back(vif.result);
          result_cycles.push_back(cycle);
        end
      end
    endtask

    // Quiet input between pairs: small random samples, never flagged
    function sample_beat_t quiet_beat();
      sample_beat_t beat;
      for (int lane = 0; lane < LANES; lane++) begin
        beat.sample[lane].re = SAMPLE_W'($signed(12'($urandom_range(0, 255)) - 12'sd128) * 16);
        beat.sample[lane].im = SAMPLE_W'($signed(12'($urandom_range(0, 255)) - 12'sd128) * 16);
      end
      beat.sat = '0;
      beat.unc = '0;
      return beat;
    endfunction

    task reset(int cycles);
      @(negedge vif.clk);
      vif.rst_n <= 1'b0;
      published_rate = 0.0;
      repeat (cycles) @(negedge vif.clk);
      vif.rst_n <= 1'b1;
    endtask

    task idle(int beats);
      repeat (beats) begin
        @(negedge vif.clk);
        vif.valid <= 1'b1;
        vif.start <= 1'b0;
        vif.beat  <= quiet_beat();
      end
    endtask

    // Drive a pair's beats. With stop_after set, the drive ends that many
    // beats after the start, as when the next start cuts the capture short.
    // With from_start set, the start beat goes out at once, so that right
    // after reset() it meets the first clock edge out of reset.
    task drive(est_stimulus s, int stop_after = -1, bit from_start = 0, bit skip_lead = 0);
      vif.cfg <= thr.to_cfg(s.c.window_enable);
      foreach (s.beats[b]) begin
        if ((from_start || skip_lead) && b < s.start_beat) continue;
        if (stop_after >= 0 && b > s.start_beat + stop_after) break;
        if (!from_start || b > s.start_beat) @(negedge vif.clk);
        vif.valid <= 1'b1;
        vif.beat <= s.beats[b];
        vif.start <= b == s.start_beat;
        vif.lower_half <= s.c.lower;
        vif.coarse <= s.coarse_q;
        vif.acquire <= s.c.acquire;
        if (b == s.start_beat) start_cycle = cycle + 1;
        if (b == s.start_beat + 2 * WIN_CYCLES - 1) t0_cycle = cycle + 1;
      end
    endtask

    // One loop state with the given rate, as the equalizer publishes it
    task publish_rate(real rate);
      timing_t t = '0;
      t.valid = 1'b1;
      t.rate  = RATE_W'($rtoi(rate * real'(1 << RATE_FRAC) + (rate >= 0.0 ? 0.5 : -0.5)));
      idle(1);
      vif.timing <= t;
      idle(1);
      vif.timing <= '0;
      published_rate = rate;
    endtask

    // Drive a pair, to be cut by a start the given number of beats after
    // its own. The next pair then runs with skip_lead set. Results that come
    // out meanwhile are counted in cut_results.
    task cut(est_stimulus s, int beats);
      int driven = s.beats.size() - s.start_beat;
      results.delete();
      drive(s, (beats < driven) ? beats - 1 : driven - 1);
      if (beats > driven) idle(beats - driven);
      cut_results = results.size();
    endtask

    // Run one pair to its result and check it against the model
    task run_pair(est_stimulus s, output est_observed o, input bit from_start = 0,
                  input bit skip_lead = 0, input bit model_check = 1);
      int waited = 0;
      // An acquisition keeps the rate that the previous lock published
      if (!s.c.acquire && s.c.rate() != published_rate) publish_rate(s.c.rate());
      results.delete();
      result_cycles.delete();
      drive(s, -1, from_start, skip_lead);
      late_results = 0;
      while (result_cycles.size() > 0 && result_cycles[0] <= start_cycle + 1) begin
        void'(results.pop_front());
        void'(result_cycles.pop_front());
        late_results++;
      end
      while (results.size() == 0 && waited < TIMEOUT) begin
        idle(1);
        waited++;
      end
      o = new();
      if (results.size() != 1) begin
        sb.fail($sformatf("%s: %0d results instead of one", s.c.describe(), results.size()));
        o.ready_cycles = TIMEOUT;
        return;
      end
      o.result = results[0];
      o.ready_cycles = int'(result_cycles[0] - t0_cycle);
      if (model_check) sb.check(s, o);
    endtask
  endclass

endpackage
