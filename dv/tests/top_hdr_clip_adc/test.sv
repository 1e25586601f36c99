// ============================================================================
// test.sv : header with data at the converter's full scale
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  class amr_test;

    // The largest data sample lands on code 2,046, one below the code that
    // marks a sample saturated.
    localparam real EDGE_CODE = 2046.4;

    // Largest rail of a symbol's slots at the converter, at unit gain
    static function real rail_peak(amr_model_channel ch, amr_model_symbol s);
      cplx_r x[];
      cplx_r a = ch.alpha(), b = ch.beta();
      real   peak = 0.0;
      amr_model_tx::synth(s, 0.0, x);
      foreach (x[m]) begin
        longint n = s.start + m;
        cplx_r  z = c_mul(x[m], c_expj(2.0 * PI * ch.eps * real'(n) / N_FFT));
        cplx_r  r = c_add(c_mul(a, z), c_mul(b, c_conj(z)));
        if (r_abs(r.re) > peak) peak = r_abs(r.re);
        if (r_abs(r.im) > peak) peak = r_abs(r.im);
      end
      return peak;
    endfunction

    static task run(amr_tb_env env);
      amr_tb_scenario      sc = new(env.seed);
      amr_model_superframe sf;
      real                 data_peak = 0.0;
      real                 header_peak;
      real                 gain;
      logic         [31:0] hdr_ok;
      logic         [31:0] hdr_fail;

      // Offset and image without noise, so that the converter input is known
      // exactly
      sc.n_data = 64;
      sc.imp.eps_milli = int'(sc.rng.range(0, 3000)) - 1500;
      sc.imp.psi_percent = int'(sc.rng.range(0, 180)) - 90;
      sc.imp.irr_decidb = 250;
      sc.imp.n_echo = 0;
      sc.imp.dc_re = 0;
      sc.imp.dc_im = 0;
      sc.imp.snr_db = 300;
      sc.imp.pn_linewidth_hz = 0;
      sc.imp.apply(sc.channel);
      sf = sc.add_sf(sc.rng.range(0, 5));

      // Gain that puts the largest data rail at the edge
      foreach (sf.sym[i]) begin
        real peak = rail_peak(sc.channel, sf.sym[i]);
        if (sf.sym[i].kind == KIND_DATA && peak > data_peak) data_peak = peak;
        if (sf.sym[i].kind == KIND_HDR) header_peak = peak;
      end
      gain = EDGE_CODE / data_peak;
      sc.channel.backoff_db = 20.0 * $log10(
          (amr_model_channel::ADC_MAX + 1.0) / (gain * $sqrt(N_ACTIVE / 2.0))
      );
      sc.build();
      $display("modulation %0d: data back-off %.2f dB per rail, header peak %.2f dB below",
               sf.modulation, sc.channel.backoff_db, 20.0 * $log10(data_peak / header_peak));

      // No converter sample of the superframe saturated
      foreach (sf.sym[i]) begin
        if (sc.stream.sat_in(sf.sym[i].start, longint'(sf.sym[i].n_slots) * N_SLOT))
          env.sb.fail($sformatf("%s symbol %0d holds a saturated sample", sf.sym[i].kind.name(), i));
      end

      // Run
      env.start(sc);
      env.sb.hard_check = 1;
      env.power_on_reset();
      env.configure();
      env.play();
      env.drain();

      env.apb.read(count_addr(EVENT_HDR_OK), hdr_ok);
      env.apb.read(count_addr(EVENT_HDR_FAIL), hdr_fail);
      if (hdr_ok != 1 || hdr_fail != 0)
        env.sb.fail($sformatf("%0d headers passed and %0d failed, expected 1 and 0", hdr_ok,
                              hdr_fail));
    endtask
  endclass
endpackage
