// ============================================================================
// tb.sv : peak-to-average of header and data symbols
// ============================================================================

module tb;
  import amr_model_pkg::*;

  localparam int FRAMES_PER_MODULATION = 4;
  localparam int DATA_PER_FRAME = 1024;
  localparam int VALID_WORDS = 1000;
  localparam int RANDOM_WORDS = 1000;
  localparam int CHECKED_BUILDS = 40;
  localparam real PERCENTILE = 99.9;

  // A header may exceed the data symbols' 99.9th percentile by this much.
  // At a gain that clips one data symbol in 1,000, such a header loses at
  // most 11 % of its highest peaks, an error near -40 dB that sixteen BPSK
  // copies do not notice.
  localparam real HEADER_MARGIN_DB = 1.0;

  typedef struct {
    real papr;
    real rail;
  } peak_t;

  int errors = 0;

  function automatic void fail(string text);
    $error("%s", text);
    errors++;
  endfunction

  // ==========================================================================
  // Measurement
  // ==========================================================================

  // Peak power of the symbol body against its mean power, complex and per
  // rail, in dB. The rail figure compares the larger rail's peak with the
  // mean power of one rail. The converter clips a rail, but the corrector's
  // derotation turns every sample to any phase and clips on the magnitude,
  // so the limit is set on the complex figure.
  function automatic peak_t measure(amr_model_symbol s, int which = 0);
    cplx_r x[];
    int    first = ((s.kind == KIND_PAIR) ? 2 * N_CP : N_CP) + which * N_FFT;
    real   power = 0.0;
    real   peak = 0.0;
    real   rail = 0.0;
    peak_t result;

    amr_model_tx::synth(s, 0.0, x);
    for (int m = first; m < first + N_FFT; m++) begin
      real p = c_abs2(x[m]);
      power += p;
      if (p > peak) peak = p;
      if (x[m].re * x[m].re > rail) rail = x[m].re * x[m].re;
      if (x[m].im * x[m].im > rail) rail = x[m].im * x[m].im;
    end
    power /= N_FFT;
    result.papr = db10(peak / power);
    result.rail = db10(2.0 * rail / power);
    return result;
  endfunction

  // Peak power against a given mean power, for the sync and the training
  // pair, whose own mean power is below the data's
  function automatic real peak_to_data_db(amr_model_symbol s, real data_power);
    cplx_r x[];
    real   peak = 0.0;
    amr_model_tx::synth(s, 0.0, x);
    foreach (x[m]) if (c_abs2(x[m]) > peak) peak = c_abs2(x[m]);
    return db10(peak / data_power);
  endfunction

  function automatic real mean_power(amr_model_symbol s);
    cplx_r x[];
    real   power = 0.0;
    amr_model_tx::synth(s, 0.0, x);
    for (int m = N_CP; m < N_CP + N_FFT; m++) power += c_abs2(x[m]);
    return power / N_FFT;
  endfunction

  // Power lost when the symbol's magnitude is limited to a level given in dB
  // above its mean power, against that mean power, and -999 dB when no
  // sample reaches the level
  function automatic real clip_error_db(amr_model_symbol s, real level_db);
    cplx_r x[];
    real   power = mean_power(s);
    real   level = $sqrt(power * $pow(10.0, level_db / 10.0));
    real   error = 0.0;
    amr_model_tx::synth(s, 0.0, x);
    for (int m = N_CP; m < N_CP + N_FFT; m++) begin
      real magnitude = $sqrt(c_abs2(x[m]));
      if (magnitude > level) error += (magnitude - level) ** 2;
    end
    return (error > 0.0) ? db10(error / (N_FFT * power)) : -999.0;
  endfunction

  function automatic real percentile(real values[$], real p);
    real sorted[$] = values;
    int  index;
    sorted.sort();
    index = int'($ceil(p / 100.0 * sorted.size())) - 1;
    if (index < 0) index = 0;
    return sorted[index];
  endfunction

  function automatic real max_of(real values[$]);
    real m = values[0];
    foreach (values[i]) if (values[i] > m) m = values[i];
    return m;
  endfunction

  function automatic real min_of(real values[$]);
    real m = values[0];
    foreach (values[i]) if (values[i] < m) m = values[i];
    return m;
  endfunction

  function automatic real mean_of(real values[$]);
    real sum = 0.0;
    foreach (values[i]) sum += values[i];
    return sum / values.size();
  endfunction

  // ==========================================================================
  // Header symbols for any word
  // ==========================================================================

  // The transmitter builds only words with valid fields. This builder takes
  // any word, and is compared with the transmitter's header below.
  function automatic amr_model_symbol header_symbol(bit [63:0] word, bit scrambled = 1);
    amr_model_symbol s = new(KIND_HDR);
    amr_model_seq::init();
    amr_model_tx::add_pilots(s);
    for (int d = 0; d < N_DATA_TONE; d++) begin
      int  bit_index = (d < 1024) ? (d % 64) : 0;
      real v = amr_model_seq::bpsk(word[63-bit_index]);
      if (scrambled) v *= amr_model_seq::bpsk(amr_model_seq::hdr_scr[d]);
      s.set_tone(amr_model_seq::data_k[d], c_make(v, 0.0));
    end
    return s;
  endfunction

  function automatic amr_model_symbol find_kind(amr_model_superframe sf, slot_kind_e kind);
    foreach (sf.sym[i]) if (sf.sym[i].kind == kind) return sf.sym[i];
    return null;
  endfunction

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin : main
    automatic amr_rng rng = new(11);
    real   data_papr [6][$];
    real   data_rail [6][$];
    real   all_papr  [$];
    real   all_rail  [$];
    real   valid_papr[$];
    real   valid_rail[$];
    real   any_papr  [$];
    real   any_rail  [$];
    real   data_limit;
    real   rail_limit;
    real   data_power;
    peak_t p;
    bit [63:0] worst_word;
    automatic real worst_papr = -1.0;
    amr_model_symbol worst_data;
    automatic real worst_data_papr = -1.0;
    amr_model_superframe sf;

    // Header builder against the transmitter
    for (int i = 0; i < CHECKED_BUILDS; i++) begin
      amr_model_symbol tx_header, own_header;
      sf = new();
      sf.n_data       = rng.range(1, 3);
      sf.modulation   = rng.range(0, 5);
      sf.far_seq      = rng.range(0, 255);
      sf.payload_seed = rng.next();
      amr_model_tx::build(sf);
      tx_header  = find_kind(sf, KIND_HDR);
      own_header = header_symbol(sf.word);
      foreach (tx_header.freq[b]) begin
        if (tx_header.freq[b] != own_header.freq[b]) begin
          fail($sformatf("header of word %h differs from the transmitter's at bin %0d",
                         sf.word, b));
          break;
        end
      end
    end

    // Data symbols of every modulation
    for (int modulation = 0; modulation < 6; modulation++) begin
      for (int frame = 0; frame < FRAMES_PER_MODULATION; frame++) begin
        sf = new();
        sf.n_data       = DATA_PER_FRAME;
        sf.modulation   = modulation;
        sf.far_seq      = frame;
        sf.payload_seed = rng.next();
        amr_model_tx::build(sf);
        foreach (sf.sym[i]) begin
          if (sf.sym[i].kind != KIND_DATA) continue;
          p = measure(sf.sym[i]);
          if (p.papr > worst_data_papr) begin
            worst_data_papr = p.papr;
            worst_data = sf.sym[i];
          end
          data_papr[modulation].push_back(p.papr);
          data_rail[modulation].push_back(p.rail);
          all_papr.push_back(p.papr);
          all_rail.push_back(p.rail);
        end
      end
      $display("data %0d-bit: %0d symbols, PAPR mean %.2f, 99th %.2f, 99.9th %.2f, max %.2f dB",
               amr_model_seq::bits_of(modulation), data_papr[modulation].size(),
               mean_of(data_papr[modulation]), percentile(data_papr[modulation], 99.0),
               percentile(data_papr[modulation], PERCENTILE), max_of(data_papr[modulation]));
    end
    data_limit = percentile(all_papr, PERCENTILE);
    rail_limit = percentile(all_rail, PERCENTILE);
    $display("data, all modulations: %0d symbols, PAPR 99.9th %.2f dB, rail 99.9th %.2f dB",
             all_papr.size(), data_limit, rail_limit);

    // Header words with valid fields, then any 64 bits
    for (int i = 0; i < VALID_WORDS; i++) begin
      automatic bit [63:0] word = amr_model_seq::header_word(
          rng.range(1, 1024), rng.range(0, 5), rng.range(0, 255)
      );
      p = measure(header_symbol(word));
      valid_papr.push_back(p.papr);
      valid_rail.push_back(p.rail);
      if (p.papr > worst_papr) begin
        worst_papr = p.papr;
        worst_word = word;
      end
    end
    for (int i = 0; i < RANDOM_WORDS; i++) begin
      automatic bit [63:0] word = rng.next();
      p = measure(header_symbol(word));
      any_papr.push_back(p.papr);
      any_rail.push_back(p.rail);
      if (p.papr > worst_papr) begin
        worst_papr = p.papr;
        worst_word = word;
      end
    end
    foreach (valid_papr[i]) begin
      any_papr.push_back(valid_papr[i]);
      any_rail.push_back(valid_rail[i]);
    end
    for (int i = 0; i < 2; i++) begin
      automatic bit [63:0] word = (i == 1) ? ~64'h0 : 64'h0;
      p = measure(header_symbol(word));
      $display("header %h: PAPR %.2f dB, rail %.2f dB", word, p.papr, p.rail);
      any_papr.push_back(p.papr);
      any_rail.push_back(p.rail);
      if (p.papr > worst_papr) begin
        worst_papr = p.papr;
        worst_word = word;
      end
    end
    $display("header, %0d valid words: PAPR min %.2f, mean %.2f, max %.2f dB, rail max %.2f dB",
             valid_papr.size(), min_of(valid_papr), mean_of(valid_papr), max_of(valid_papr),
             max_of(valid_rail));
    $display("header, all %0d words: PAPR max %.2f dB (word %h), rail max %.2f dB",
             any_papr.size(), worst_papr, worst_word, max_of(any_rail));

    // Without the scrambler, for comparison
    p = measure(header_symbol(amr_model_seq::header_word(65, 5, 17), 0));
    $display("header without the scrambler, N_data 65, 1024-QAM: PAPR %.2f dB", p.papr);
    p = measure(header_symbol(64'h0, 0));
    $display("header without the scrambler, all-zero word: PAPR %.2f dB", p.papr);

    // Known symbols at the data gain
    sf = new();
    sf.n_data = 65;
    sf.modulation = 5;
    sf.payload_seed = 3;
    amr_model_tx::build(sf);
    data_power = mean_power(sf.data_symbol(0));
    p = measure(find_kind(sf, KIND_CE));
    $display("CE: PAPR %.2f dB, rail %.2f dB", p.papr, p.rail);
    $display("sync: peak %.2f dB against the data mean power",
             peak_to_data_db(find_kind(sf, KIND_SYNC), data_power));
    foreach (sf.sym[i]) begin
      if (sf.sym[i].kind == KIND_PAIR) begin
        $display("pair, %s half: peak %.2f dB against the data mean power",
                 sf.sym[i].lower_half ? "lower" : "upper",
                 peak_to_data_db(sf.sym[i], data_power));
      end
    end

    // Clipping at the data's 99.9th percentile, and the limit
    $display("clipped at the data's 99.9th percentile: worst data symbol loses %.1f dB, worst header %.1f dB",
             clip_error_db(worst_data, data_limit),
             clip_error_db(header_symbol(worst_word), data_limit));
    $display("header limit: PAPR %.2f dB", data_limit + HEADER_MARGIN_DB);
    foreach (any_papr[i]) begin
      if (any_papr[i] > data_limit + HEADER_MARGIN_DB)
        fail($sformatf("header PAPR %.2f dB above the limit", any_papr[i]));
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end
endmodule
