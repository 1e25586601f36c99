// ============================================================================
// amr_tb_evm.svh : equalized EVM of the design against the model
// ============================================================================

// ============================================================================
// Equalizer output, filled by the bound monitor
// ============================================================================

class amr_tb_eq_symbol;
  slot_desc_t desc;
  bit         erased;
  int         k       [$];
  cplx_r      y       [$];
  bit         tone_bad[$];

  // Tones leave in Q2.13
  function void add(eq_beat_t beat, int t);
    logic [TONE_IDX_W-1:0] bin = beat.k[t];
    k.push_back((bin >= FFT_N / 2) ? int'(bin) - FFT_N : int'(bin));
    y.push_back(c_make(real'(beat.tone[t].re) / 8192.0, real'(beat.tone[t].im) / 8192.0));
    tone_bad.push_back(beat.erase[t]);
  endfunction
endclass

class amr_tb_eq_probe;
  static amr_tb_eq_symbol symbols[$];
endclass

// ============================================================================
// EVM over groups of superframes
// ============================================================================

class amr_tb_evm_group;
  string name;
  int    first_sf;
  int    last_sf;
  real   limit_db;
  int    first_index = 0;
  int    last_index  = N_DATA_MAX - 1;
  int    period      = 0;
  int    symbols;
  real   err_design;
  real   err_model;
  int    tones;
  real   dc_err_design;
  real   dc_err_model;
  int    dc_tones;

  // With a period, the index range applies to data_index modulo the period,
  // from the first period on (the symbols after each midamble)
  function bit holds(int sf, int data_index);
    int i = (period > 0) ? data_index % period : data_index;
    if (sf < first_sf || sf > last_sf) return 0;
    if (period > 0 && data_index < period) return 0;
    return i >= first_index && i <= last_index;
  endfunction

  function real design_db();
    return db10(err_design / tones);
  endfunction

  function real model_db();
    return db10(err_model / tones);
  endfunction

  function real dc_design_db();
    return db10(dc_err_design / dc_tones);
  endfunction

  function real dc_model_db();
    return db10(dc_err_model / dc_tones);
  endfunction
endclass

// Error sums of one compared symbol, for tests that group symbols themselves
class amr_tb_evm_symbol;
  int    sf;
  int    data_index;
  int    coef_id;
  int    tones;
  real   err_design;
  real   err_model;
  cplx_r cross_lower;
  cplx_r cross_upper;
  real   lower_design;
  real   lower_model;
endclass

class amr_tb_evm;
  amr_tb_scenario   sc;
  amr_tb_scoreboard sb;
  amr_tb_evm_group  groups     [$];
  amr_tb_evm_symbol compared   [$];
  int               data_of_k  [int];
  int               dc_limit         = 8;
  int               unmatched;
  int               erase_mismatch;
  int               short_symbols;

  function new(amr_tb_scenario sc, amr_tb_scoreboard sb);
    this.sc = sc;
    this.sb = sb;
    amr_model_seq::init();
    foreach (amr_model_seq::data_k[d]) data_of_k[amr_model_seq::data_k[d]] = d;
  endfunction

  // A negative limit reports the group without checking it
  function amr_tb_evm_group add_group(string name, int first_sf, int last_sf,
                                      real limit_db = -1.0);
    amr_tb_evm_group g = new();
    g.name = name;
    g.first_sf = first_sf;
    g.last_sf = last_sf;
    g.limit_db = limit_db;
    groups.push_back(g);
    return g;
  endfunction

  // ==========================================================================
  // Accumulation
  // ==========================================================================

  // Every data symbol that neither the design nor the model erased and that
  // the scoreboard compares is summed over its data tones, against the sent
  // point, for the design and the model alike
  function void collect();
    foreach (amr_tb_eq_probe::symbols[i]) begin
      amr_tb_eq_symbol     s = amr_tb_eq_probe::symbols[i];
      amr_model_sf_result  res;
      amr_model_sym_result r;
      int sf, m;

      if (s.desc.slot_type != SLOT_DATA) continue;
      if (!sb.seq_to_sf.exists(s.desc.sf_seq)) begin
        unmatched++;
        continue;
      end
      sf  = sb.seq_to_sf[s.desc.sf_seq];
      res = sc.rx.result[sf];
      if (!res.header_ok || s.desc.data_index >= res.sym.size()) continue;
      r = res.sym[s.desc.data_index];
      if (r.dont_care) continue;
      if (r.erased != s.erased) begin
        erase_mismatch++;
        $display(
            "evm: superframe %0d symbol %0d erased %0d by the design (descriptor erase %0d), %0d by the model (pilot EVM %.4f)",
            sf, s.desc.data_index, s.erased, s.desc.erase, r.erased, r.pilot_evm);
      end
      if (r.erased || s.erased) continue;
      if (s.k.size() != N_DATA_TONE) begin
        short_symbols++;
        continue;
      end

      m = amr_model_seq::bits_of(res.modulation);
      begin
        amr_tb_evm_symbol x = new();
        x.sf = sf;
        x.data_index = s.desc.data_index;
        x.coef_id = s.desc.coef_id;
        foreach (s.k[t]) begin
          int    d;
          real   ed, em;
          cplx_r sent;
          if (!data_of_k.exists(s.k[t])) begin
            short_symbols++;
            break;
          end
          d = data_of_k[s.k[t]];
          sent = amr_model_seq::map_point(r.bits, m * d, m);
          ed = c_abs2(c_sub(s.y[t], sent));
          em = c_abs2(c_sub(r.eq[d], sent));
          x.err_design += ed;
          x.err_model += em;
          x.tones++;
          if (s.k[t] < 0) begin
            x.lower_design += ed;
            x.lower_model += em;
          end
          if (s.k[t] < 0) x.cross_lower = c_add(x.cross_lower, c_mul(s.y[t], c_conj(r.eq[d])));
          else x.cross_upper = c_add(x.cross_upper, c_mul(s.y[t], c_conj(r.eq[d])));
          foreach (groups[g]) begin
            if (!groups[g].holds(sf, x.data_index)) continue;
            groups[g].err_design += ed;
            groups[g].err_model += em;
            groups[g].tones++;
            if (s.k[t] >= -dc_limit && s.k[t] <= dc_limit) begin
              groups[g].dc_err_design += ed;
              groups[g].dc_err_model += em;
              groups[g].dc_tones++;
            end
          end
        end
        compared.push_back(x);
        foreach (groups[g]) if (groups[g].holds(sf, x.data_index)) groups[g].symbols++;
      end
    end
  endfunction

  // ==========================================================================
  // Report and check
  // ==========================================================================

  function void report();
    $display("evm: %0d equalized symbols seen, %0d of unknown superframe, %0d erased on one side only",
             amr_tb_eq_probe::symbols.size(), unmatched, erase_mismatch);

    // The model's own figure over every symbol it compares, for reference
    foreach (sc.rx.result[i])
    if (sc.rx.result[i].header_ok)
      $display("evm: superframe %0d, model alone %.2f dB, tones within +-%0d of DC %.2f dB", i,
               sc.rx.evm_db(i), dc_limit, sc.rx.evm_db(i, dc_limit));
    foreach (groups[g]) begin
      amr_tb_evm_group x = groups[g];
      if (x.tones == 0) begin
        $display("evm: %s: no symbol compared", x.name);
        if (x.limit_db >= 0.0) sb.fail($sformatf("EVM group %s holds no compared symbol", x.name));
        continue;
      end
      $display("evm: %s: %0d symbols, design %.2f dB, model %.2f dB, difference %.2f dB", x.name,
               x.symbols, x.design_db(), x.model_db(), x.design_db() - x.model_db());
      if (x.dc_tones > 0)
        $display("evm: %s: tones within +-%0d of DC, design %.2f dB, model %.2f dB, difference %.2f dB",
                 x.name, dc_limit, x.dc_design_db(), x.dc_model_db(),
                 x.dc_design_db() - x.dc_model_db());
      if (x.limit_db >= 0.0 && r_abs(x.design_db() - x.model_db()) > x.limit_db)
        sb.fail($sformatf(
                "EVM of %s: design %.2f dB, model %.2f dB, more than %.1f dB apart",
                x.name,
                x.design_db(),
                x.model_db(),
                x.limit_db
                ));
    end
    if ($test$plusargs("EVM_SYMBOLS"))
      foreach (compared[i])
      $display(
          "evm: superframe %0d symbol %0d, coefficient set %0d, design %.2f dB, model %.2f dB, lower half %.2f and %.2f dB, phase to the model %.1f and %.1f mrad on the lower and upper half",
          compared[i].sf, compared[i].data_index, compared[i].coef_id,
          db10(compared[i].err_design / compared[i].tones),
          db10(compared[i].err_model / compared[i].tones),
          db10(2.0 * compared[i].lower_design / compared[i].tones),
          db10(2.0 * compared[i].lower_model / compared[i].tones),
          1000.0 * c_arg(compared[i].cross_lower), 1000.0 * c_arg(compared[i].cross_upper));
    if (short_symbols)
      sb.fail($sformatf("%0d equalized data symbols without exactly the %0d data tones", short_symbols,
                        N_DATA_TONE));
  endfunction
endclass
