// ============================================================================
// test.sv : header at a gain where data just reaches full scale
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  class amr_test;

    // The largest data sample lands on code 2,046, one below the code that
    // marks a sample saturated.
    localparam real EDGE_CODE = 2046.4;

    // Largest value of a symbol's slots at unit gain that must stay inside a
    // rail's full scale: each rail at the converter, and the magnitude after
    // the corrector, because its NCO turns every sample to any phase
    static function real peak_of(amr_model_channel ch, amr_model_symbol s);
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
        if ($sqrt(c_abs2(z)) > peak) peak = $sqrt(c_abs2(z));
      end
      return peak;
    endfunction

    static function int largest_code(amr_model_stream st, longint first, longint count);
      int code = 0;
      for (longint n = first; n < first + count; n++) begin
        if (st.adc_i[n] > code) code = st.adc_i[n];
        if (-st.adc_i[n] > code) code = -st.adc_i[n];
        if (st.adc_q[n] > code) code = st.adc_q[n];
        if (-st.adc_q[n] > code) code = -st.adc_q[n];
      end
      return code;
    endfunction

    static task run(amr_tb_env env);
      amr_tb_scenario      sc = new(env.seed);
      amr_model_superframe sf;
      amr_model_symbol     header;
      real                 data_peak = 0.0;
      real                 header_peak;
      real                 other_peak = 0.0;
      real                 gain;
      int                  data_code = 0;
      int                  windows = 0;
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

      // Gain that puts the largest data sample at the edge
      foreach (sf.sym[i]) begin
        real peak = peak_of(sc.channel, sf.sym[i]);
        case (sf.sym[i].kind)
          KIND_DATA: if (peak > data_peak) data_peak = peak;
          KIND_HDR: begin
            header = sf.sym[i];
            header_peak = peak;
          end
          default: if (peak > other_peak) other_peak = peak;
        endcase
      end
      gain = EDGE_CODE / data_peak;
      sc.channel.backoff_db = 20.0 * $log10(
          (amr_model_channel::ADC_MAX + 1.0) / (gain * $sqrt(N_ACTIVE / 2.0))
      );
      sc.build();
      $display("modulation %0d: data back-off %.2f dB per rail", sf.modulation,
               sc.channel.backoff_db);
      $display("header peak %.2f dB below the largest data sample, other known symbols %.2f dB",
               20.0 * $log10(data_peak / header_peak), 20.0 * $log10(data_peak / other_peak));

      // No converter sample of the superframe saturated
      foreach (sf.sym[i]) begin
        longint count = longint'(sf.sym[i].n_slots) * N_SLOT;
        if (sf.sym[i].kind == KIND_DATA) begin
          int code = largest_code(sc.stream, sf.sym[i].start, count);
          if (code > data_code) data_code = code;
        end
        if (sc.stream.sat_in(sf.sym[i].start, count))
          env.sb.fail($sformatf("%s symbol %0d holds a saturated sample", sf.sym[i].kind.name(), i));
      end
      $display("largest data code %0d, largest header code %0d", data_code,
               largest_code(sc.stream, header.start, N_SLOT));

      // Run
      env.start(sc);
      env.sb.hard_check = 1;
      env.power_on_reset();
      env.configure();
      env.play();
      env.drain();

      // The header passes, and no window of the superframe is flagged
      env.apb.read(count_addr(EVENT_HDR_OK), hdr_ok);
      env.apb.read(count_addr(EVENT_HDR_FAIL), hdr_fail);
      if (hdr_ok != 1 || hdr_fail != 0)
        env.sb.fail($sformatf("%0d headers passed and %0d failed, expected 1 and 0", hdr_ok,
                              hdr_fail));
      foreach (amr_tb_timing_log::windows[i]) begin
        amr_tb_window_mark w = amr_tb_timing_log::windows[i];
        if (w.sf_seq != 0 || !(w.slot_type inside {SLOT_CE, SLOT_HDR, SLOT_DATA})) continue;
        windows++;
        if (w.flagged)
          env.sb.fail($sformatf("%s window %0d flagged", w.slot_type.name(), w.data_index));
      end
      if (windows != 2 + sc.n_data)
        env.sb.fail($sformatf("%0d CE, header and data windows seen, expected %0d", windows,
                              2 + sc.n_data));
    endtask
  endclass
endpackage
