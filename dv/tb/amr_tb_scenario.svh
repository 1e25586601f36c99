// ============================================================================
// amr_tb_scenario.svh : superframe sequences, impairments and expectations
// ============================================================================

typedef enum int {
  EXPECT_ALL,
  EXPECT_ANY,
  EXPECT_NONE
} expect_e;

// ============================================================================
// Random impairments
// ============================================================================

class amr_tb_impairments;
  rand int eps_milli;
  rand int psi_percent;
  rand int irr_decidb;
  rand int n_echo;
  rand int echo_delay[3];
  rand int echo_milli_re[3];
  rand int echo_milli_im[3];
  rand int dc_re;
  rand int dc_im;
  rand int snr_db;
  rand int pn_linewidth_hz;

  constraint c_ranges {
    eps_milli inside {[-4450 : 4450]};
    psi_percent inside {[-90 : 90]};
    irr_decidb inside {[60 : 244]};
    n_echo inside {[0 : 3]};
    foreach (echo_delay[i]) echo_delay[i] inside {[1 : 48]};
    foreach (echo_milli_re[i]) echo_milli_re[i] inside {[-300 : 300]};
    foreach (echo_milli_im[i]) echo_milli_im[i] inside {[-300 : 300]};
    dc_re inside {[-40 : 40]};
    dc_im inside {[-40 : 40]};
    snr_db inside {[25 : 45]};
    pn_linewidth_hz inside {[0 : 500]};
  }

  // Mild settings unless a test asks for more
  constraint c_mild {
    soft irr_decidb >= 200;
    soft n_echo <= 1;
    soft snr_db >= 35;
  }

  function void apply(amr_model_channel ch);
    int    delays[$] = '{0};
    cplx_r gains[$];
    gains.push_back(c_make(1.0, 0.0));
    ch.eps = eps_milli / 1000.0;
    ch.psi_deg = psi_deg();
    ch.set_image_rejection(irr_decidb / 10.0);
    for (int i = 0; i < n_echo; i++) begin
      delays.push_back(echo_delay[i]);
      gains.push_back(c_make(echo_milli_re[i] / 1000.0, echo_milli_im[i] / 1000.0));
    end
    ch.set_taps(delays, gains);
    ch.dc = c_make(dc_re, dc_im);
    ch.snr_db = snr_db;
    ch.pn_linewidth = pn_linewidth_hz;
  endfunction

  // Phase error as a share of the largest that the image rejection allows
  function real psi_deg();
    return psi_percent / 100.0 * $atan($pow(10.0, -irr_decidb / 200.0)) * 180.0 / PI;
  endfunction

  function string describe();
    return $sformatf(
        "eps %.3f psi %.2f deg IRR %.1f dB echoes %0d DC (%0d, %0d) SNR %0d dB phase noise %0d Hz",
        eps_milli / 1000.0,
        psi_deg(),
        irr_decidb / 10.0,
        n_echo,
        dc_re,
        dc_im,
        snr_db,
        pn_linewidth_hz
    );
  endfunction
endclass

// ============================================================================
// Superframe sequence
// ============================================================================

class amr_tb_scenario;
  amr_model_channel  channel;
  amr_model_stream   stream;
  amr_model_rx_cfg   rx_cfg;
  amr_model_rx       rx;
  amr_tb_impairments imp;
  amr_rng            rng;
  expect_e           expect_sf[$];
  bit                may_drop [$];
  bit                hard     [$];
  int                n_data        = 4;
  longint            lead_in       = 4 * N_SLOT;
  longint            tail          = 8 * N_SLOT;
  longint            sat_from [$];
  longint            sat_len  [$];

  function new(longint unsigned seed);
    rng = new(seed);
    channel = new();
    channel.seed = rng.next();
    stream = new(channel);
    rx_cfg = new();
    imp = new();
    imp.srandom(int'(seed));
  endfunction

  function void randomize_impairments();
    if (!imp.randomize()) $fatal(1, "impairment constraints failed");
    imp.apply(channel);
  endfunction

  function amr_model_superframe add_sf(int modulation, expect_e expect_ = EXPECT_ALL,
                                       bit corrupt = 0, int cut_after = -1);
    amr_model_superframe sf = new();
    if (stream.length == 0) stream.add_gap(lead_in);
    sf.n_data = n_data;
    sf.modulation = modulation;
    sf.far_seq = rng.range(0, 255);
    sf.payload_seed = rng.next();
    sf.corrupt_header = corrupt;
    sf.cut_after = cut_after;
    stream.add(sf);
    expect_sf.push_back(corrupt ? EXPECT_NONE : expect_);
    may_drop.push_back(0);
    hard.push_back(0);
    return sf;
  endfunction

  function void add_gap(longint samples);
    stream.add_gap(samples);
  endfunction

  // Drive a range of the converter stream to full scale with overrange
  function void saturate(longint first, longint count);
    sat_from.push_back(first);
    sat_len.push_back(count);
  endfunction

  // Render the converter stream and run the model over it
  function void build();
    stream.add_gap(tail);
    stream.render();
    foreach (sat_from[i])
    for (longint n = sat_from[i]; n < sat_from[i] + sat_len[i]; n++) begin
      stream.adc_i[n] = 2047;
      stream.ovr[n]   = 1'b1;
    end
    rx = new(stream, rx_cfg);
    rx.run();
    foreach (rx.result[i])
    if (!rx.result[i].acquired || !rx.result[i].header_ok) expect_sf[i] = EXPECT_NONE;
  endfunction

  function longint cycles();
    return (stream.length + LANES - 1) / LANES;
  endfunction

  function void report();
    $display("scenario: %0d superframes, %0d samples, %s", stream.sf.size(), stream.length,
             imp.describe());
    foreach (rx.result[i]) begin
      amr_model_sf_result r = rx.result[i];
      real                evm = 0.0;
      int                 errs = 0;
      foreach (r.sym[j]) begin
        evm += $pow(10.0, r.sym[j].evm_db / 10.0);
        foreach (r.sym[j].bits[b]) errs += (r.sym[j].llr[b] > 0.0) == r.sym[j].bits[b];
      end
      $display(
          "  superframe %0d at sample %0d: modulation %0d n_data %0d acquired %0d header %0d rejected %0d",
          i, stream.sf[i].start, stream.sf[i].modulation, stream.sf[i].n_data, r.acquired,
          r.header_ok, r.est_rejected);
      $display("    expect %s, model EVM %.1f dB, model bit errors %0d", expect_sf[i].name(),
               r.sym.size() ? db10(evm / r.sym.size()) : 0.0, errs);
    end
  endfunction
endclass
