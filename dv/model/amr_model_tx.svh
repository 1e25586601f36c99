// ============================================================================
// amr_model_tx.svh : superframe transmitter
// ============================================================================

typedef enum int {
  KIND_SYNC,
  KIND_PAIR,
  KIND_CE,
  KIND_HDR,
  KIND_DATA
} slot_kind_e;

// ============================================================================
// One symbol of a superframe
// ============================================================================

class amr_model_symbol;
  slot_kind_e kind;
  int         n_slots        = 1;
  bit         midamble;
  bit         lower_half;
  int         data_index     = -1;
  longint     start;
  cplx_r      freq       [];
  int         bits       [];

  function new(slot_kind_e kind);
    this.kind = kind;
    freq = new[N_FFT];
    foreach (freq[i]) freq[i] = c_make(0.0, 0.0);
  endfunction

  function void set_tone(int k, cplx_r v);
    freq[bin_of(k)] = v;
  endfunction

  function longint window_nominal(int which = 0);
    return start + ((kind == KIND_PAIR) ? 2 * N_CP : N_CP) + which * N_FFT;
  endfunction
endclass

// ============================================================================
// Superframe settings and content
// ============================================================================

class amr_model_superframe;
  rand int unsigned        n_data;
  rand int unsigned        modulation;
  rand int unsigned        far_seq;
  bit                      corrupt_header;
  int                      cut_after           = -1;
  longint unsigned         payload_seed;
  bit               [63:0] word;
  longint                  start;
  amr_model_symbol         sym            [$];

  constraint c_legal {
    n_data inside {[1 : 1024]};
    modulation inside {[0 : 5]};
    far_seq < 256;
  }

  function int unsigned slots();
    return 5 + n_data + 2 * ((n_data - 1) / MID_PERIOD);
  endfunction

  function longint samples();
    return longint'(slots()) * N_SLOT;
  endfunction

  function amr_model_symbol data_symbol(int index);
    foreach (sym[i]) if (sym[i].kind == KIND_DATA && sym[i].data_index == index) return sym[i];
    return null;
  endfunction
endclass

// ============================================================================
// Transmitter
// ============================================================================

class amr_model_tx;

  // Fill sf.sym with the frequency-domain content of every symbol
  static function void build(amr_model_superframe sf);
    amr_rng          rng = new(sf.payload_seed);
    amr_model_symbol s;
    int              m = amr_model_seq::bits_of(sf.modulation);
    int              midambles = 0;
    int              bits                                      [];

    amr_model_seq::init();
    sf.sym.delete();
    sf.word = amr_model_seq::header_word(sf.n_data, sf.modulation, sf.far_seq);
    if (sf.corrupt_header) sf.word[0] = ~sf.word[0];

    // Sync
    s = new(KIND_SYNC);
    set_sync(s);
    sf.sym.push_back(s);

    // Preamble pair
    sf.sym.push_back(pair(0, 0));

    // CE
    s = new(KIND_CE);
    foreach (amr_model_seq::active_k[a])
    s.set_tone(amr_model_seq::active_k[a], c_make(amr_model_seq::ce_value(a), 0.0));
    sf.sym.push_back(s);

    // Header
    s = new(KIND_HDR);
    add_pilots(s);
    for (int d = 0; d < N_DATA_TONE; d++) begin
      int hbit = (d < 1024) ? (d % 64) : 0;
      real v = amr_model_seq::bpsk(
          sf.word[63-hbit]
      ) * amr_model_seq::bpsk(
          amr_model_seq::hdr_scr[d]
      );
      s.set_tone(amr_model_seq::data_k[d], c_make(v, 0.0));
    end
    sf.sym.push_back(s);

    // Data, with a midamble after every 64 symbols when more follow
    for (int i = 0; i < int'(sf.n_data); i++) begin
      if (i > 0 && i % MID_PERIOD == 0) begin
        midambles++;
        sf.sym.push_back(pair(1, midambles % 2));
      end
      s = new(KIND_DATA);
      s.data_index = i;
      bits = new[m * N_DATA_TONE];
      foreach (bits[b]) bits[b] = rng.bit_();
      s.bits = bits;
      add_pilots(s);
      for (int d = 0; d < N_DATA_TONE; d++)
      s.set_tone(amr_model_seq::data_k[d], amr_model_seq::map_point(bits, m * d, m));
      sf.sym.push_back(s);
    end

    // A far end that restarts sends only the first cut_after data symbols
    if (sf.cut_after >= 0)
      while (sf.sym[$].kind != KIND_DATA || sf.sym[$].data_index >= sf.cut_after)
      void'(sf.sym.pop_back());
  endfunction

  // Sync tones, moved by shift bins for a far end whose sync and pair
  // disagree. A move of 8 keeps the sync periodic in its segments and puts
  // the coarse offset one whole branch away from the pair's.
  static function void set_sync(amr_model_symbol s, int shift = 0);
    foreach (s.freq[i]) s.freq[i] = c_make(0.0, 0.0);
    for (int j = 1; j <= N_SYNC_TONE; j++)
    s.set_tone(8 * j + shift, c_make(amr_model_seq::bpsk(amr_model_seq::sync_bit[j-1]), 0.0));
  endfunction

  static function amr_model_symbol pair(bit midamble, bit lower);
    amr_model_symbol s = new(KIND_PAIR);
    s.n_slots = 2;
    s.midamble = midamble;
    s.lower_half = lower;
    for (int k = 1; k <= K_MAX; k++) begin
      int kk = lower ? -k : k;
      s.set_tone(kk, c_make(amr_model_seq::train_value(kk, lower), 0.0));
    end
    return s;
  endfunction

  static function void add_pilots(amr_model_symbol s);
    foreach (amr_model_seq::pilot_k[p])
    s.set_tone(amr_model_seq::pilot_k[p], c_make(amr_model_seq::pilot_value(p), 0.0));
  endfunction

  // Time samples of one symbol's slots. A delay in samples (fractional
  // allowed) is applied as a phase ramp, which is exact for the periodic
  // symbol.
  static function void synth(amr_model_symbol s, real delay, ref cplx_r out[]);
    cplx_r x[];
    int    cp = (s.kind == KIND_PAIR) ? 2 * N_CP : N_CP;
    x = new[N_FFT];
    for (int b = 0; b < N_FFT; b++) begin
      int k = (b < N_FFT / 2) ? b : b - N_FFT;
      x[b] = s.freq[b];
      if (delay != 0.0 && c_abs2(x[b]) != 0.0)
        x[b] = c_mul(x[b], c_expj(-2.0 * PI * k * delay / N_FFT));
    end
    amr_fft::transform(x, 1);
    out = new[s.n_slots * N_SLOT];
    foreach (out[m]) out[m] = x[((m-cp)%N_FFT+N_FFT)%N_FFT];
  endfunction
endclass
