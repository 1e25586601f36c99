// ============================================================================
// amr_tb_dc.svh : DC residual across the carrier-offset range
// ============================================================================

// Sums of one sweep point over the data symbols that design and model both
// deliver unerased
class amr_tb_dc_point;
  real eps;
  int  first_sf;
  int  last_sf;
  int  centre;      // tone nearest -eps_hat, the model's guard centre
  int  symbols;

  // Per tone near DC
  real err_design   [int];
  real err_model    [int];
  real noise        [int];
  real dc_model     [int];
  int  count        [int];
  bit  guarded      [int];

  // Band and the tones around the residual, guarded tones left out
  real band_design;
  real band_model;
  int  band_tones;
  real near_design;
  real near_model;
  int  near_tones;
  real band_noise;
  real near_noise;

  // Most confident wrong sign of the design's soft bits
  int  worst_llr;
  int  worst_k;
  int  worst_sf;
  int  worst_index;

  function bit holds(int sf);
    return sf >= first_sf && sf <= last_sf;
  endfunction

  // Error power of a tone above its noise variance, in units of that
  // variance
  function real design_excess(int k);
    return err_design[k] / noise[k] - 1.0;
  endfunction

  function real model_excess(int k);
    return err_model[k] / noise[k] - 1.0;
  endfunction

  // The model's own residual of the data symbols, over sigma_n^2
  function real residual(int k);
    return dc_model[k] / count[k];
  endfunction
endclass

// Noise ratios that the estimator gave and the coarse offsets that it
// started with, with the cycle of each, filled by the bound
// amr_tb_est_monitor
class amr_tb_est_probe;
  static longint cycle       [$];
  static int     ratio       [$];
  static longint start_cycle [$];
  static int     start_coarse[$];

  static function void add(longint c, int code);
    cycle.push_back(c);
    ratio.push_back(code);
  endfunction

  static function void add_start(longint c, int coarse);
    start_cycle.push_back(c);
    start_coarse.push_back(coarse);
  endfunction

  // Mantissa in bits 10 to 0, exponent in bits 15 to 11, value
  // mantissa x 2^-(exponent + 10)
  static function real value(int code);
    return real'(code & 'h7FF) * $pow(2.0, -real'(((code >> 11) & 'h1F) + 10));
  endfunction
endclass

class amr_tb_dc;
  localparam int OFFSETS_PER_RUN = 3;
  localparam int SUPERFRAMES_PER_OFFSET = 4;
  localparam int N_DATA = 16;

  // Tones on each side of the tone nearest -eps whose EVM is judged
  localparam int NEAR_TONES = 8;

  // Largest difference between the EVM near DC and the band's
  localparam real NEAR_LIMIT_DB = 1.0;

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // The sweep: every multiple of 4/7 subcarrier from -4 to +4, which takes
  // in each multiple of 8/7 and each point halfway between them, both ends
  // of the acquisition range, the whole offsets 1, 2 and 3, and both sides
  // of the coarse offset of 0.3125 where the DC estimate changes from the
  // plain mean to the fit, with 0.5 and 0.75 where the fit's noise is
  // still high. Seed s runs the points 3 (s - 1) to 3 (s - 1) + 2 in
  // ascending order, so seeds 1 to 10 cover the whole sweep.
  static function void sweep_points(output real eps[$]);
    real extra[] = '{1.0, 2.0, 3.0, 4.49, 0.30, 0.33, 0.5, 0.75};
    eps.delete();
    for (int i = -7; i <= 7; i++) eps.push_back(4.0 * i / 7.0);
    foreach (extra[i]) begin
      eps.push_back(extra[i]);
      eps.push_back(-extra[i]);
    end
    eps.sort();
  endfunction

  static function void points_of_seed(int seed, output real eps[$]);
    real all[$];
    sweep_points(all);
    eps.delete();
    for (int i = 0; i < OFFSETS_PER_RUN; i++)
    eps.push_back(all[(OFFSETS_PER_RUN * (seed - 1) + i) % all.size()]);
  endfunction

  // Renders the stream and passes every superframe whose offset differs
  // from the one before it through the channel again at its own offset,
  // with a noise stream of its own, up to the next such superframe. The
  // offset steps at a superframe start, where the receiver takes a new
  // estimate anyway. The model then runs over the final stream.
  static function void offsets_by_superframe(amr_tb_scenario sc, real eps[$]);
    longint unsigned base_seed = sc.channel.seed;
    int              starts[$];

    sc.stream.add_gap(sc.tail);
    sc.stream.render();
    for (int i = 1; i < eps.size(); i++) if (eps[i] != eps[i-1]) starts.push_back(i);
    foreach (starts[s]) begin
      int     i = starts[s];
      longint first = sc.stream.sf[i].start;
      longint last = (s + 1 < starts.size()) ? sc.stream.sf[starts[s+1]].start : sc.stream.length;
      cplx_r  tx  [];
      int     adc_i[], adc_q[];
      bit     ovr  [];
      tx = new[last - first];
      foreach (tx[n]) tx[n] = sc.stream.tx[first+n];
      sc.channel.eps  = eps[i];
      sc.channel.seed = base_seed + 64'(i);
      sc.channel.apply(tx, adc_i, adc_q, ovr);
      foreach (tx[n]) begin
        sc.stream.adc_i[first+n] = adc_i[n];
        sc.stream.adc_q[first+n] = adc_q[n];
        sc.stream.ovr[first+n]   = ovr[n];
      end
    end
    sc.channel.eps  = eps[0];
    sc.channel.seed = base_seed;
    foreach (eps[i]) $display("test: superframe %0d at offset %.3f", i, eps[i]);

    sc.rx_cfg.disable_at = sc.disable_sample();
    sc.run_model();
  endfunction

  // ==========================================================================
  // Sweep
  // ==========================================================================

  // Three offsets of the sweep a run, four superframes of 16 data symbols
  // each, so that the channel estimate's own error is drawn four times, DC of 15 to 40 codes on both rails, no echo and no phase noise,
  // so that what rises near DC is the DC residual alone. With evm_check set
  // the tones around the residual must equalize within 1 dB of the band.
  // Soft bits must stay calibrated, with no wrong sign at |LLR| 16 or more.
  static task sweep(amr_tb_env env, int snr, mod_e mod, bit evm_check);
    amr_tb_scenario sc = new(env.seed);
    amr_tb_dc_point points[$];
    real            eps_point[$], eps_sf[$];
    int             seed = $get_initial_random_seed();

    points_of_seed(seed, eps_point);
    sc.n_data = N_DATA;
    if (!sc.imp.randomize() with {
          n_echo == 0;
          pn_linewidth_hz == 0;
          irr_decidb inside {[150 : 244]};
          dc_re inside {[-40 : -15], [15 : 40]};
          dc_im inside {[-40 : -15], [15 : 40]};
        })
      $fatal(1, "impairment constraints failed");
    // The SNR may lie below the drawn range
    sc.imp.snr_db = snr;
    sc.imp.eps_milli = int'(eps_point[0] * 1000.0);
    sc.imp.apply(sc.channel);
    sc.channel.eps = eps_point[0];
    foreach (eps_point[p]) begin
      amr_tb_dc_point x = new();
      x.eps = eps_point[p];
      x.first_sf = SUPERFRAMES_PER_OFFSET * p;
      x.last_sf = x.first_sf + SUPERFRAMES_PER_OFFSET - 1;
      points.push_back(x);
      repeat (SUPERFRAMES_PER_OFFSET) begin
        void'(sc.add_sf(mod));
        eps_sf.push_back(x.eps);
      end
    end
    $display("test: seed %0d, offsets %.3f, %.3f and %.3f", seed, eps_point[0], eps_point[1],
             eps_point[2]);
    // At 10 dB SNR the pilot EVM lies near the erasure threshold, where design
    // and model can decide a symbol differently. Erasure by pilot EVM is then
    // off in both, so that every symbol's soft bits are judged.
    if (!evm_check) begin
      sc.rx_cfg.evm_erase = 65535.0 / 65536.0;
      sc.rx_cfg.evm_loss_count = 0;
    end
    offsets_by_superframe(sc, eps_sf);

    amr_tb_scenario_checks::start_without_holdover(env, sc, evm_check);
    foreach (points[p])
    void'(env.evm.add_group($sformatf("offset %.3f", points[p].eps), points[p].first_sf,
                            points[p].last_sf, 0.5));
    amr_tb_timing_log::keep_packets = 1;
    fork
      env.play();
      estimates(env);
    join
    env.drain();

    noise_ratios(env);
    coarse_offsets(env);
    foreach (points[p]) begin
      collect(env, points[p]);
      worst_sign(env, points[p]);
      report(env, points[p], evm_check);
    end
    void'(amr_tb_scenario_checks::llr_calibration(env, .confident_check(1)));
  endtask

  // The design's estimate of each superframe beside the model's, read while
  // the superframe's third data symbol arrives
  static task estimates(amr_tb_env env);
    foreach (env.sc.stream.sf[i]) begin
      amr_model_sf_result res = env.sc.rx.result[i];
      logic        [31:0] eps, beta_re, beta_im, reject;
      if (env.sc.stream.sf[i].n_data < 3 || res.est.size() == 0) continue;
      env.clock.wait_until(env.driver.cycle_of(env.sc.stream.sf[i].data_symbol(2).start));
      env.apb.read(REG_EST_EPS, eps);
      env.apb.read(REG_EST_BETA_RE, beta_re);
      env.apb.read(REG_EST_BETA_IM, beta_im);
      env.apb.read(REG_EST_REJECT, reject);
      $display(
          "dc: superframe %0d estimate, design eps_hat %.4f beta (%.5f, %.5f) checks 0x%02h, model eps_hat %.4f beta (%.5f, %.5f) rejected %0d",
          i, real'($signed(eps[15:0])) / 4096.0, real'($signed(beta_re[17:0])) / 65536.0,
          real'($signed(beta_im[17:0])) / 65536.0, reject[5:0], res.est[0].eps_hat,
          res.est[0].beta.re, res.est[0].beta.im, res.est[0].rejected);
    end
  endtask

  // The noise ratio q of each preamble estimate against the model's, to
  // the 8 significant bits that section 6.3 of the specification gives
  // down to 2^-20, taken as one unit of the eighth bit (2^-7 of q) either
  // way. The design's result must come within 1,100 cycles of the cycle
  // that drives the pair's last capture sample.
  static function void noise_ratios(amr_tb_env env);
    foreach (env.sc.rx.result[i]) begin
      amr_model_sf_result res = env.sc.rx.result[i];
      longint             capture, last;
      real                model_q, design_q, limit;
      int                 found = -1;
      if (!res.acquired || res.est.size() == 0) continue;
      capture = env.sc.rx.capture_start(env.sc.stream.sf[i].sym[1]);
      last = env.driver.cycle_of(capture + 2 * N_FFT - 1);
      foreach (amr_tb_est_probe::cycle[r])
      if (found < 0 && amr_tb_est_probe::cycle[r] > last &&
          amr_tb_est_probe::cycle[r] <= last + 1100)
        found = r;
      model_q = res.est[0].q;
      if (found < 0) begin
        env.sb.fail($sformatf("superframe %0d: no estimator result after its pair", i));
        continue;
      end
      design_q = amr_tb_est_probe::value(amr_tb_est_probe::ratio[found]);
      limit = ((model_q > $pow(2.0, -20)) ? model_q : $pow(2.0, -20)) * $pow(2.0, -7);
      $display("dc: superframe %0d noise ratio, design %.3f dB, model %.3f dB, difference %.2f %%",
               i, db10(design_q), db10(model_q), 100.0 * (design_q - model_q) / model_q);
      if (r_abs(design_q - model_q) > limit)
        env.sb.fail($sformatf(
                    "superframe %0d: noise ratio %.4g, model %.4g, more than 2^-7 of it apart",
                    i,
                    design_q,
                    model_q
                    ));
    end
  endfunction

  // The coarse offset that each preamble estimate started with against the
  // model's, which forms it from the sync as section 5.2 of the
  // specification gives. The two must be equal unless the model's angle lay
  // within 1/64 of a rounding step.
  static function void coarse_offsets(amr_tb_env env);
    foreach (env.sc.rx.result[i]) begin
      amr_model_sf_result res = env.sc.rx.result[i];
      longint             capture;
      int                 found = -1;
      int                 model_value;
      if (!res.acquired || res.est.size() == 0) continue;
      capture = env.driver.cycle_of(env.sc.rx.capture_start(env.sc.stream.sf[i].sym[1]));
      foreach (amr_tb_est_probe::start_cycle[r])
      if (found < 0 && amr_tb_est_probe::start_cycle[r] >= capture - 64 &&
          amr_tb_est_probe::start_cycle[r] <= capture + 256)
        found = r;
      model_value = round_int(res.est[0].eps_c * 256.0);
      if (found < 0) begin
        env.sb.fail($sformatf("superframe %0d: no estimator start at its pair", i));
        continue;
      end
      $display("dc: superframe %0d coarse offset, design %0d/256, model %0d/256 (%s)", i,
               amr_tb_est_probe::start_coarse[found], model_value, res.est[0].eps_c_note);
      if (amr_tb_est_probe::start_coarse[found] != model_value && !res.est[0].eps_c_tied)
        env.sb.fail($sformatf(
                    "superframe %0d: coarse offset %0d/256, model %0d/256",
                    i,
                    amr_tb_est_probe::start_coarse[found],
                    model_value
                    ));
    end
  endfunction

  // ==========================================================================
  // Measurement
  // ==========================================================================

  // Equalized tones of the design and the model against the sent points,
  // over the symbols that both leave unerased. A tone is guarded when the
  // model erases its soft bits.
  static function void collect(amr_tb_env env, amr_tb_dc_point x);
    foreach (amr_tb_eq_probe::symbols[i]) begin
      amr_tb_eq_symbol     s = amr_tb_eq_probe::symbols[i];
      amr_model_sf_result  res;
      amr_model_sym_result r;
      int sf, m;

      if (s.desc.slot_type != SLOT_DATA || !env.sb.seq_to_sf.exists(s.desc.sf_seq)) continue;
      sf = env.sb.seq_to_sf[s.desc.sf_seq];
      if (!x.holds(sf)) continue;
      res = env.sc.rx.result[sf];
      if (!res.header_ok || s.desc.data_index >= res.sym.size()) continue;
      r = res.sym[s.desc.data_index];
      if (r.dont_care || r.erased || s.erased || s.k.size() != N_DATA_TONE) continue;
      m = amr_model_seq::bits_of(res.modulation);
      if (x.symbols++ == 0) x.centre = r.dc_centre;

      foreach (s.k[t]) begin
        int    k = s.k[t];
        int    d;
        bit    guard;
        real   ed, em;
        cplx_r sent;
        if (!env.evm.data_of_k.exists(k)) continue;
        d = env.evm.data_of_k[k];
        guard = r.llr_erased[m*d];
        sent = amr_model_seq::map_point(r.bits, m * d, m);
        ed = c_abs2(c_sub(s.y[t], sent));
        em = c_abs2(c_sub(r.eq[d], sent));
        if (r.dc_ratio.exists(k)) begin
          if (!x.count.exists(k)) begin
            x.err_design[k] = 0.0;
            x.err_model[k] = 0.0;
            x.noise[k] = 0.0;
            x.dc_model[k] = 0.0;
            x.count[k] = 0;
            x.guarded[k] = 0;
          end
          x.err_design[k] += ed;
          x.err_model[k] += em;
          x.noise[k] += r.noise_var[d];
          x.dc_model[k] += r.dc_ratio[k];
          x.count[k]++;
          x.guarded[k] |= guard;
        end
        if (guard) continue;
        x.band_design += ed;
        x.band_model += em;
        x.band_noise += r.noise_var[d];
        x.band_tones++;
        if (k >= x.centre - NEAR_TONES && k <= x.centre + NEAR_TONES) begin
          x.near_design += ed;
          x.near_model += em;
          x.near_noise += r.noise_var[d];
          x.near_tones++;
        end
      end
    end
  endfunction

  // Largest |LLR| among the design's soft bits whose sign contradicts the
  // bit sent, over the unerased packets of the point's superframes
  static function void worst_sign(amr_tb_env env, amr_tb_dc_point x);
    int first_seq = -1;
    int sf_of_seq[int];
    x.worst_llr = 0;
    foreach (amr_tb_timing_log::packets[i]) begin
      amr_tb_llr_packet p = amr_tb_timing_log::packets[i];
      amr_model_symbol  sym;
      int               sf, m;
      if (first_seq < 0) first_seq = p.sf_seq;
      if (p.sym_erased || p.truncated) continue;
      if (!sf_of_seq.exists(p.sf_seq))
        sf_of_seq[p.sf_seq] = amr_tb_scenario_checks::sent_superframe(env, p, first_seq);
      sf = sf_of_seq[p.sf_seq];
      if (sf < 0 || !x.holds(sf)) continue;
      sym = env.sc.stream.sf[sf].data_symbol(p.data_index);
      if (sym == null) continue;
      m = amr_model_seq::bits_of(env.sc.stream.sf[sf].modulation);
      foreach (sym.bits[j]) begin
        int v, mag;
        if (j >= p.llr.size()) break;
        v = p.llr[j];
        if (v == amr_tb_llr_packet::ERASED || !(sym.bits[j] == 0 && v < 0 || sym.bits[j] == 1 && v > 0))
          continue;
        mag = (v < 0) ? -v : v;
        if (mag <= x.worst_llr) continue;
        x.worst_llr = mag;
        x.worst_k = amr_model_seq::data_k[j/m];
        x.worst_sf = sf;
        x.worst_index = p.data_index;
      end
    end
  endfunction

  // One line a tone from 8 below to 8 above the tone nearest -eps: the
  // excess error power of design and model over the tone's noise variance
  // after equalization, and the model's own residual of the data symbols
  // over sigma_n^2. Then the largest of each outside the guard, and the
  // model's residual inside the guard, beside it and further out.
  static function void report(amr_tb_env env, amr_tb_dc_point x, bit evm_check);
    real worst_design = -1.0, worst_model = -1.0, near_db, band_db;
    real ring[3] = '{0.0, 0.0, 0.0};
    int  worst_design_k = 0, worst_model_k = 0;
    int  guard = env.sc.rx_cfg.dc_guard;
    int  ring_k[3] = '{0, 0, 0};
    if (x.symbols == 0) begin
      env.sb.fail($sformatf("DC sweep, offset %.3f: no data symbol compared", x.eps));
      return;
    end
    $display("dc: offset %.3f, superframes %0d to %0d, %0d symbols, residual centred on k = %0d",
             x.eps, x.first_sf, x.last_sf, x.symbols, x.centre);
    $display("dc:    k  guard  design excess  model excess  model residual");
    for (int k = x.centre - NEAR_TONES; k <= x.centre + NEAR_TONES; k++) begin
      if (!x.count.exists(k)) continue;
      $display("dc: %4d  %5d  %13.2f  %12.2f  %14.2f", k, x.guarded[k], x.design_excess(k),
               x.model_excess(k), x.residual(k));
      if (x.guarded[k]) continue;
      if (x.design_excess(k) > worst_design) begin
        worst_design   = x.design_excess(k);
        worst_design_k = k;
      end
      if (x.model_excess(k) > worst_model) begin
        worst_model   = x.model_excess(k);
        worst_model_k = k;
      end
    end

    // Residual by distance from the guard's centre: 0 inside the guard, 1
    // on the tones just beside it, 2 further out
    foreach (x.count[k]) begin
      int from_centre = (k > x.centre) ? k - x.centre : x.centre - k;
      int ring_of = (from_centre <= guard) ? 0 : (from_centre == guard + 1) ? 1 : 2;
      if (x.residual(k) > ring[ring_of]) begin
        ring[ring_of]   = x.residual(k);
        ring_k[ring_of] = k;
      end
    end
    $display(
        "dc: offset %.3f: model residual over sigma_n^2, guard %.2f on k = %0d, beside it %.2f on k = %0d, further out %.2f on k = %0d",
        x.eps, ring[0], ring_k[0], ring[1], ring_k[1], ring[2], ring_k[2]);
    $display(
        "dc: offset %.3f: largest excess outside the guard, design %.2f on k = %0d, model %.2f on k = %0d",
        x.eps, worst_design, worst_design_k, worst_model, worst_model_k);

    near_db = db10(x.near_design / x.near_tones);
    band_db = db10(x.band_design / x.band_tones);
    $display(
        "dc: offset %.3f: EVM of %0d tones within %0d of k = %0d, design %.2f dB, model %.2f dB, predicted %.2f dB; band design %.2f dB, model %.2f dB, predicted %.2f dB",
        x.eps, x.near_tones / x.symbols, NEAR_TONES, x.centre, near_db,
        db10(x.near_model / x.near_tones), db10(x.near_noise / x.near_tones), band_db,
        db10(x.band_model / x.band_tones), db10(x.band_noise / x.band_tones));
    if (x.worst_llr > 0)
      $display("dc: offset %.3f: worst wrong sign |LLR| %0d on k = %0d, superframe %0d symbol %0d",
               x.eps, x.worst_llr, x.worst_k, x.worst_sf, x.worst_index);
    else $display("dc: offset %.3f: no wrong sign", x.eps);
    if (evm_check && near_db - band_db > NEAR_LIMIT_DB)
      env.sb.fail($sformatf(
                  "DC sweep, offset %.3f: EVM near DC %.2f dB against %.2f dB over the band",
                  x.eps,
                  near_db,
                  band_db
                  ));
  endfunction
endclass
