// ============================================================================
// amr_tb_fade.svh : soft bits of faded tones against the bits sent
// ============================================================================

// A data tone counts as faded when its tone number is a multiple of a null
// period, or, with no period, when its MMSE gain in the model lies below a
// bound. A gain below one half means less signal than noise on the tone.
class amr_tb_fade;
  localparam int CONFIDENT_LLR = 16;

  int  period;
  real gain_limit;

  // Results
  int  tones;
  int  former_errors;
  int  design_bits;
  int  design_errors;
  int  design_largest;
  int  model_largest;
  real model_gain_sum;

  function new(int period, real gain_limit = 0.5);
    this.period = period;
    this.gain_limit = gain_limit;
  endfunction

  function bit faded(amr_model_sym_result r, int d);
    int k = amr_model_seq::data_k[d];
    if (period > 0) return k % period == 0;
    return d < r.gain.size() && r.gain[d] < gain_limit;
  endfunction

  static function bit against(int value, int sent_bit);
    return value > 0 && sent_bit == 1 || value < 0 && sent_bit == 0;
  endfunction

  // Wrong signs at |LLR| 16 or more that the faded tones of the model's own
  // symbols would carry under the former metric, which measured the tone
  // against the unit points. A run that gives none does not reach the case.
  function int former_metric(amr_tb_scenario sc);
    tones = 0;
    former_errors = 0;
    model_gain_sum = 0.0;
    foreach (sc.rx.result[f]) begin
      foreach (sc.rx.result[f].sym[j]) begin
        amr_model_sym_result r = sc.rx.result[f].sym[j];
        int m = amr_model_seq::bits_of(r.modulation);
        if (r.erased || r.llr_var.size() == 0) continue;
        foreach (r.eq[d]) begin
          real l[];
          if (!faded(r, d) || r.llr_erased[m*d]) continue;
          tones++;
          model_gain_sum += r.gain[d];
          amr_model_seq::llr_tone(r.eq[d], m, r.llr_var[d], l);
          foreach (l[i]) begin
            int q = sc.rx.quantize(l[i]);
            if ((q >= CONFIDENT_LLR || q <= -CONFIDENT_LLR) && against(q, r.bits[m*d+i]))
              former_errors++;
          end
        end
      end
    end
    $display(
        "fade: %0d faded data tones in the model's symbols, mean gain %.3f, %0d wrong signs at |LLR| >= %0d under the former metric",
        tones, tones ? model_gain_sum / tones : 0.0, former_errors, CONFIDENT_LLR);
    return former_errors;
  endfunction

  // Soft bits of the faded tones in the packets that the design delivered
  // unerased. Every sign against the bit sent at |LLR| 16 or more fails.
  function void check_design(amr_tb_env env);
    int    first_seq = -1;
    string first = "";
    design_bits = 0;
    design_errors = 0;
    design_largest = 0;
    model_largest = 0;
    foreach (amr_tb_timing_log::packets[i]) begin
      amr_tb_llr_packet    p = amr_tb_timing_log::packets[i];
      amr_model_symbol     sym;
      amr_model_sf_result  res;
      amr_model_sym_result r;
      int                  sf;
      int                  m;
      if (first_seq < 0) first_seq = p.sf_seq;
      if (p.sym_erased || p.truncated) continue;
      sf = amr_tb_scenario_checks::sent_superframe(env, p, first_seq);
      if (sf < 0) continue;
      sym = env.sc.stream.sf[sf].data_symbol(p.data_index);
      res = env.sb.result_of(sf);
      if (sym == null || !res.header_ok || p.data_index >= res.sym.size()) continue;
      r = res.sym[p.data_index];
      if (r.erased || r.llr_var.size() == 0) continue;
      m = amr_model_seq::bits_of(r.modulation);
      foreach (r.eq[d]) begin
        if (!faded(r, d)) continue;
        for (int b = m * d; b < m * (d + 1); b++) begin
          int v = p.llr[b];
          int q = r.llr_q[b];
          if (v == amr_tb_llr_packet::ERASED) continue;
          design_bits++;
          if (v > design_largest || -v > design_largest) design_largest = (v < 0) ? -v : v;
          if (q > model_largest || -q > model_largest) model_largest = (q < 0) ? -q : q;
          if ((v >= CONFIDENT_LLR || v <= -CONFIDENT_LLR) && against(v, sym.bits[b])) begin
            if (design_errors++ == 0)
              first = $sformatf(
                  "superframe %0d symbol %0d tone %0d LLR %0d: %0d, bit sent %0d",
                  sf,
                  p.data_index,
                  amr_model_seq::data_k[d],
                  b,
                  v,
                  sym.bits[b]
              );
          end
        end
      end
    end
    $display(
        "fade: %0d soft bits of faded tones delivered, largest |LLR| %0d (model %0d), %0d wrong at |LLR| >= %0d",
        design_bits, design_largest, model_largest, design_errors, CONFIDENT_LLR);
    if (design_bits == 0) env.sb.fail("fade: no soft bit of a faded tone was delivered");
    if (design_errors > 0)
      env.sb.fail($sformatf(
                  "fade: %0d soft bits of faded tones against the bits sent at |LLR| %0d or more, first %s",
                  design_errors,
                  CONFIDENT_LLR,
                  first
                  ));
  endfunction
endclass
