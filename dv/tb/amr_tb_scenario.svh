// ============================================================================
// amr_tb_scenario.svh : superframe sequences, impairments and expectations
// ============================================================================

typedef enum int {
  EXPECT_ALL,
  EXPECT_ANY,
  EXPECT_NONE
} expect_e;

// Where a slip falls around the first midamble
typedef enum int {
  SLIP_LAST_DATA,
  SLIP_PAIR_PREFIX,
  SLIP_PAIR_T1
} slip_place_e;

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

  // Every drawn value, as the constraints that repeat the draw in another
  // simulator, whose solver draws differently from the same seed
  function string draw();
    string text = $sformatf(
        "eps_milli == %0d; psi_percent == %0d; irr_decidb == %0d; n_echo == %0d;",
        eps_milli,
        psi_percent,
        irr_decidb,
        n_echo
    );
    for (int i = 0; i < n_echo; i++)
      text = {
        text,
        $sformatf(
            " echo_delay[%0d] == %0d; echo_milli_re[%0d] == %0d; echo_milli_im[%0d] == %0d;",
            i,
            echo_delay[i],
            i,
            echo_milli_re[i],
            i,
            echo_milli_im[i]
        )
      };
    return {
      text,
      $sformatf(
          " dc_re == %0d; dc_im == %0d; snr_db == %0d; pn_linewidth_hz == %0d;",
          dc_re,
          dc_im,
          snr_db,
          pn_linewidth_hz
      )
    };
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
  amr_model_rx       rx_alt;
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
  bit                model_after_play;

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

  // At one SNR with at most one echo, the rest at random
  function void draw_impairments(int snr);
    if (!imp.randomize() with {
          snr_db == snr;
          n_echo <= 1;
        })
      $fatal(1, "impairment constraints failed");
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

  // Four superframes, the second cut after cut_after data symbols by a far
  // end that restarts gap samples later
  function void add_restart(int modulation, int cut_after, longint gap);
    void'(add_sf(modulation));
    void'(add_sf(modulation, EXPECT_ANY, 0, cut_after));
    add_gap(gap);
    void'(add_sf(modulation));
    void'(add_sf(modulation));
  endfunction

  // Drive a range of the converter stream to full scale with overrange
  function void saturate(longint first, longint count);
    sat_from.push_back(first);
    sat_len.push_back(count);
  endfunction

  // Render the converter stream and run the model over it. Where the
  // radio's gain steps change the stream as it is played, the model runs
  // on what was driven, after the stream.
  function void build();
    stream.add_gap(tail);
    stream.render();
    if (model_after_play && sat_from.size() > 0)
      $fatal(1, "forced saturation is not kept when the stream is converted again");
    foreach (sat_from[i])
    for (longint n = sat_from[i]; n < sat_from[i] + sat_len[i]; n++) begin
      stream.adc_i[n] = 2047;
      stream.ovr[n]   = 1'b1;
    end
    rx_cfg.disable_at = disable_sample();
    if (!model_after_play) run_model();
  endfunction

  // A superframe whose smoothing choice lies within the band of its bound
  // is also formed with the other choice, in a second run that flips every
  // such choice. A slip test decided within its band takes the other
  // outcome in the same run. A header that passes in one run only may pass
  // or fail.
  function void run_model();
    amr_model_rx_cfg alt_cfg;
    int              tied   [$];
    bit              either;
    rx_cfg.n_data = n_data;
    rx = new(stream, rx_cfg);
    rx.run();
    rx_alt = null;
    foreach (rx.result[i]) if (rx.result[i].choice_tied) tied.push_back(i);
    if (tied.size() > 0 || rx.slip_ties.size() > 0) begin
      alt_cfg = new rx_cfg;
      alt_cfg.choice_flip = tied;
      alt_cfg.slip_flip = rx.slip_ties;
      rx_alt = new(stream, alt_cfg);
      rx_alt.run();
    end
    foreach (rx.result[i]) begin
      either = rx_alt != null && i < rx_alt.result.size() && rx.result[i].slip_tied &&
          expect_sf[i] != EXPECT_NONE && rx_alt.result[i].acquired && rx_alt.result[i].header_ok;
      if (!rx.result[i].acquired || !rx.result[i].header_ok)
        expect_sf[i] = either ? EXPECT_ANY : EXPECT_NONE;
      else if (rx.result[i].lock_lost && expect_sf[i] == EXPECT_ALL) expect_sf[i] = EXPECT_ANY;
      // A coarse offset that the model could not form leaves the superframe
      // free
      if (rx.result[i].est.size() > 0 && rx.result[i].est[0].eps_c_missing)
        expect_sf[i] = EXPECT_ANY;
      if (rx_alt != null && i < rx_alt.result.size() && expect_sf[i] == EXPECT_ALL &&
          (!rx_alt.result[i].acquired || !rx_alt.result[i].header_ok || rx_alt.result[i].lock_lost))
        expect_sf[i] = EXPECT_ANY;
    end
  endfunction

  // The receiver is disabled once the last data slot has left the delay
  // line and taken its coefficient set, half a slot before the delay ends
  function longint disable_sample();
    amr_model_superframe last;
    if (stream.sf.size() == 0) return -1;
    last = stream.sf[stream.sf.size()-1];
    return last.start + last.samples() + longint'(DELAY_CYCLES - SLOT_CYCLES / 2) * LANES;
  endfunction

  function longint cycles();
    return (stream.length + LANES - 1) / LANES;
  endfunction

  function void report();
    $display("scenario: %0d superframes, %0d samples, %s", stream.sf.size(), stream.length,
             imp.describe());
    $display("scenario draw: %s", imp.draw());
    foreach (rx.result[i]) begin
      amr_model_sf_result r = rx.result[i];
      real                evm = 0.0;
      int                 errs = 0;
      foreach (r.sym[j]) begin
        evm += $pow(10.0, r.sym[j].evm_db / 10.0);
        foreach (r.sym[j].bits[b])
        if (b >= r.sym[j].llr_erased.size() || !r.sym[j].llr_erased[b])
          errs += (r.sym[j].llr[b] > 0.0) == r.sym[j].bits[b];
      end
      $display(
          "  superframe %0d at sample %0d: modulation %0d n_data %0d acquired %0d header %0d rejected %0d",
          i, stream.sf[i].start, stream.sf[i].modulation, stream.sf[i].n_data, r.acquired,
          r.header_ok, r.est_rejected);
      $display("    expect %s, model EVM %.1f dB, model bit errors %0d", expect_sf[i].name(),
               r.sym.size() ? db10(evm / r.sym.size()) : 0.0, errs);
      $display("    model noise variance %.2f dB, noise ratio %.2f dB, residual %.2f dB, smoothed %0d%s",
               db10(r.sigma2), db10(r.noise_ratio), db10(r.resid), r.smoothed,
               r.choice_tied ? ", choice within the band" : "");
    end
    report_holdover();
  endfunction

  // Superframes that the model carries forward in holdover, and its losses
  // of lock that no superframe of the stream causes
  function void report_holdover();
    $display("scenario: HOLDOVER_MAX %0d in the model, %0d superframes carried in holdover, %0d losses of lock at an unconfirmed prediction, %0d at a disable",
             rx_cfg.holdover_max, rx.held.size(), rx.holdover_losses, rx.disable_losses);
    foreach (rx.held[i]) begin
      amr_model_sf_result r = rx.held[i];
      $display("  held superframe %0d before superframe %0d: estimate %s, CE stored %0d, header %0d, residual over 2 sigma_n^2 %.1f dB",
               i, rx.held_before[i],
               (r.est.size() == 0) ? "not captured" : r.est[0].rejected ? "rejected" : "passed",
               r.ce_stored, r.header_ok,
               (r.ce_stored && r.sigma2 > 0.0) ? db10(r.resid / (2.0 * r.sigma2)) : 0.0);
    end
  endfunction

  // Predictions that no sync confirmed, in either run of the model
  function int unconfirmed();
    int count = 0;
    if (rx != null) count += rx.held.size() + rx.holdover_losses;
    if (rx_alt != null) count += rx_alt.held.size() + rx_alt.holdover_losses;
    return count;
  endfunction
endclass

// ============================================================================
// Slot timing log
// ============================================================================

// Filled by the bound amr_slot_timing_checker
typedef struct {
  longint     cycle;
  int         stamp;
  int         phase;
  int         sf_seq;
  slot_type_e slot_type;
  bit         midamble;
  int         data_index;
  int         slot_num;
  int         win_offset;
  int         epoch;
  bit         prefix_short;
  bit         lock_first;
  bit         erase;
} amr_tb_slot_mark;

typedef struct {
  longint     cycle;
  int         sf_seq;
  slot_type_e slot_type;
  int         data_index;
  int         win_offset;
  bit         flagged;
} amr_tb_window_mark;

typedef struct {
  longint     cycle;
  int         sf_seq;
  slot_type_e slot_type;
  int         data_index;
  int         evm;
  bit         evm_erase;
  int         slip;
  int         slope;
} amr_tb_eq_mark;

class amr_tb_llr_packet;
  localparam int ERASED = 99;
  longint cycle;
  int     sf_seq;
  int     data_index;
  int     modulation;
  bit     sym_erased;
  bit     est_rejected;
  bit     truncated;
  int     llr        [$];
endclass

class amr_tb_timing_log;
  static amr_tb_slot_mark   marks       [$];
  static amr_tb_window_mark windows     [$];
  static amr_tb_eq_mark     eq          [$];
  static bit                keep_packets     = 0;
  static amr_tb_llr_packet  packets     [$];
endclass

// DATA slots created by the frame controller's schedule since rst_n, and
// the cycle of each since time 0, which no reset clears
class amr_tb_count_probe;
  static longint framed;
  static longint framed_cycle[$];

  static function int framed_before(longint cycle);
    int n = 0;
    foreach (framed_cycle[k]) n += framed_cycle[k] < cycle;
    return n;
  endfunction
endclass

// Registers that the scenario tests set beyond the common configuration
localparam logic [11:0] SCN_REG_LIMITS = 12'h084;
localparam logic [11:0] SCN_REG_EQ_EVM = 12'h090;
localparam logic [11:0] SCN_REG_EQ_LOOP = 12'h094;
localparam logic [11:0] SCN_REG_EQ_TIMING = 12'h098;
localparam int SCN_EVENT_SYNC_FOUND = 2;
localparam int SCN_EVENT_CH_REFRESH_SKIPPED = 10;

// ============================================================================
// Window moves against the true arrival times
// ============================================================================

// Distance of one judged slot start from the true arrival
typedef struct {
  int         sf;
  slot_type_e slot_type;
  int         data_index;
  real        error;
} amr_tb_window_error;

// Input-side slot starts are checked against the rules of sample-clock
// timing. A move is a slot start one sample off the previous one's grid.
class amr_tb_timing_check;
  amr_tb_scenario sc;
  string          failures         [$];

  // Results
  int             moves_up;
  int             moves_down;
  int             wraps;
  int             wraps_after_pair;
  int             deferred;
  int             retimes;
  int             offset_errors;
  int             flagged_windows;
  int             input_flagged_windows;
  int             eq_slips;
  real            max_error;
  int             marks_judged;

  // Every slot start judged, in order
  amr_tb_window_error judged[$];

  // Limit on the distance between a window and the true arrival, in samples
  real            error_limit           = 1.25;

  localparam int POSITION_MOD = 1 << (CYCLE_W + LANE_W);

  function new(amr_tb_scenario sc);
    this.sc = sc;
  endfunction

  function void fail(string msg);
    if (failures.size() < 20) failures.push_back(msg);
    else if (failures.size() == 20) failures.push_back("further timing failures not listed");
  endfunction

  // A slot start that wraps the lane is marked one cycle after its first
  // sample (prefix_short)
  static function int position(amr_tb_slot_mark m);
    return m.stamp * LANES + m.phase - (m.prefix_short ? LANES : 0);
  endfunction

  static function int wrap_diff(int a, int b);
    int d = (a - b) % POSITION_MOD;
    if (d < 0) d += POSITION_MOD;
    if (d >= POSITION_MOD / 2) d -= POSITION_MOD;
    return d;
  endfunction

  static function bit single(slot_type_e t);
    return t inside {SLOT_SYNC, SLOT_CE, SLOT_HDR, SLOT_DATA};
  endfunction

  // Superframe index of a local sf_seq, counted from the first mark seen
  function int sf_index(int sf_seq, int first_seq);
    return (sf_seq - first_seq) & 8'hFF;
  endfunction

  function void run();
    amr_tb_slot_mark m, prev;
    bit have_prev = 0;
    int first_seq = -1;
    longint p = 0, prev_p = 0;
    longint sync_pos            [int];
    longint ce_pos              [int];
    int     ce_slot             [int];
    real    anchor = 0.0;
    bit     anchored = 0;
    real    e_before_prev = 0.0;

    foreach (amr_tb_timing_log::marks[i]) begin
      int dev = 0, expected, sf, slot;
      bit sync_implied;
      real truth, e;
      m = amr_tb_timing_log::marks[i];

      // The stamps wrap, so positions are unwrapped with the cycle of each
      // start, which follows its stamp at a nearly fixed distance
      if (!have_prev) p = position(m);
      else begin
        longint step = (m.cycle - prev.cycle) * LANES;
        p += step + wrap_diff(position(m) - position(prev), int'(step % POSITION_MOD));
      end
      if (first_seq < 0) first_seq = m.sf_seq;
      sf = sf_index(m.sf_seq, first_seq);
      if (m.slot_type == SLOT_SYNC) sync_pos[sf] = p;

      // Spacing from the previous slot start. Where the sync slot has no
      // start of its own, the pair's start carries the sync's move.
      sync_implied = m.slot_type == SLOT_PAIR && !m.midamble && prev.slot_type != SLOT_SYNC;
      if (have_prev && !(m.lock_first && m.sf_seq != prev.sf_seq)) begin
        expected = N_SLOT;
        if (prev.slot_type == SLOT_PAIR && m.slot_type != SLOT_PAIR2) expected = 2 * N_SLOT;
        if (sync_implied) expected += N_SLOT;
        dev = int'(p - prev_p) - expected;
        if (dev == 1) moves_up++;
        if (dev == -1) moves_down++;
        if (dev > 1 || dev < -1) begin
          retimes++;
          fail($sformatf(
               "slot start of %s (sf_seq %0d) %0d samples off the previous grid",
               m.slot_type.name(),
               m.sf_seq,
               dev
               ));
        end
        if (dev != 0 && !single(m.slot_type) && !sync_implied)
          fail($sformatf("window move of %0d on %s (sf_seq %0d)", dev, m.slot_type.name(), m.sf_seq
               ));
        if (dev == -1 && prev.phase == 0 && !sync_implied) begin
          wraps++;
          if (prev.slot_type inside {SLOT_PAIR, SLOT_PAIR2, SLOT_CE}) wraps_after_pair++;
          if (!m.prefix_short)
            fail($sformatf(
                 "lane wrap on %s (sf_seq %0d) without prefix_short", m.slot_type.name(), m.sf_seq
                 ));
        end else if (m.prefix_short)
          fail($sformatf(
               "prefix_short on %s (sf_seq %0d) without a lane wrap", m.slot_type.name(), m.sf_seq
               ));

        // A crossing inside a pair must wait for the slot after it
        if (dev != 0 && prev.slot_type inside {SLOT_PAIR, SLOT_PAIR2} &&
            (dev > 0 ? e_before_prev > 0.675 : e_before_prev < -0.675))
          deferred++;
      end

      // Window offset against the CE slot of the same superframe
      if (m.slot_type == SLOT_CE) begin
        ce_pos[sf]  = p;
        ce_slot[sf] = m.slot_num;
        if (m.win_offset != 0)
          fail($sformatf("CE slot (sf_seq %0d) with win_offset %0d", m.sf_seq, m.win_offset));
      end else if (ce_pos.exists(sf) && m.slot_type != SLOT_SYNC) begin
        longint d = p - ce_pos[sf];
        longint n = (d >= 0) ? (d + N_SLOT / 2) / N_SLOT : -((-d + N_SLOT / 2) / N_SLOT);
        if (d - n * N_SLOT != m.win_offset) begin
          offset_errors++;
          fail($sformatf(
               "%s %0d (sf_seq %0d): win_offset %0d, slot start %0d samples off the CE grid",
               m.slot_type.name(),
               m.data_index,
               m.sf_seq,
               m.win_offset,
               d - n * N_SLOT
               ));
        end
        if (((m.slot_num - ce_slot[sf]) & 8'hFF) != (n & 8'hFF))
          fail($sformatf(
               "%s %0d (sf_seq %0d): slot_num %0d, %0d slots after CE slot_num %0d",
               m.slot_type.name(),
               m.data_index,
               m.sf_seq,
               m.slot_num,
               n,
               ce_slot[sf]
               ));
      end

      // Distance from the true arrival of the slot, with the integer offset
      // between stamps and stream samples taken from the first slot judged
      slot = -1;
      if (sf < sc.stream.sf.size()) begin
        if (sync_pos.exists(sf)) slot = int'((p - sync_pos[sf] + N_SLOT / 2) / N_SLOT);
        else if (ce_pos.exists(sf)) slot = 3 + int'((p - ce_pos[sf] + N_SLOT / 2) / N_SLOT);
      end
      if (slot >= 0) begin
        truth = sc.stream.rx_time(sc.stream.sf[sf].start + longint'(slot) * N_SLOT);
        if (!anchored) begin
          anchor   = $floor(truth - p + 0.5);
          anchored = 1;
        end
        e = truth - p - anchor;
        if (r_abs(e) > max_error) max_error = r_abs(e);
        marks_judged++;
        judged.push_back('{sf, m.slot_type, m.data_index, e});
        if (r_abs(e) > error_limit)
          fail($sformatf(
               "%s %0d (sf_seq %0d): window %.2f samples from the true arrival",
               m.slot_type.name(),
               m.data_index,
               m.sf_seq,
               e
               ));
        e_before_prev = e;
      end
      prev = m;
      prev_p = p;
      have_prev = 1;
    end

    foreach (amr_tb_timing_log::windows[i])
    if (amr_tb_timing_log::windows[i].flagged) begin
      if (input_flagged(amr_tb_timing_log::windows[i], first_seq)) input_flagged_windows++;
      else flagged_windows++;
    end
    foreach (amr_tb_timing_log::eq[i]) if (amr_tb_timing_log::eq[i].slip != 0) eq_slips++;
  endfunction

  // A DATA window that the model finds a flagged input sample in, or near
  // enough to either edge that the design's window may hold it
  function bit input_flagged(amr_tb_window_mark w, int first_seq);
    int sf = sf_index(w.sf_seq, first_seq);
    amr_model_sym_result r;
    if (w.slot_type != SLOT_DATA || sf >= sc.rx.result.size() ||
        w.data_index >= sc.rx.result[sf].sym.size())
      return 0;
    r = sc.rx.result[sf].sym[w.data_index];
    return r.window_flagged || r.edge_flagged;
  endfunction

  // Moves expected from the true drift between the first and last slot start
  function real true_shift();
    longint first = sc.stream.sf[0].start;
    amr_model_superframe last = sc.stream.sf[sc.stream.sf.size()-1];
    longint final_ = last.start + longint'(last.slots() - 1) * N_SLOT;
    return (sc.stream.rx_time(final_) - sc.stream.rx_time(first)) - (final_ - first);
  endfunction

  function string summary();
    return $sformatf(
        "timing: %0d slot starts, %0d moves up, %0d down, %0d lane wraps (%0d after a pair), %0d deferred past a pair, %0d re-times, true drift %.2f samples, largest window error %.2f, %0d flagged windows without a flagged input sample, %0d with one, %0d slips from the equalizer",
        amr_tb_timing_log::marks.size(),
        moves_up,
        moves_down,
        wraps,
        wraps_after_pair,
        deferred,
        retimes,
        true_shift(),
        max_error,
        flagged_windows,
        input_flagged_windows,
        eq_slips
    );
  endfunction
endclass

// ============================================================================
// Common checks of the scenario tests
// ============================================================================

typedef class amr_tb_env;
typedef class amr_tb_evm_group;
typedef class amr_tb_packet;

class amr_tb_scenario_checks;

  static task count(amr_tb_env env, int event_index, output int unsigned value);
    logic [31:0] data;
    env.apb.read(count_addr(event_index), data);
    value = data;
  endtask

  static task expect_count(amr_tb_env env, int event_index, string name, int unsigned low,
                           int unsigned high);
    int unsigned value;
    count(env, event_index, value);
    $display("counter %s: %0d", name, value);
    if (value < low || value > high)
      env.sb.fail($sformatf("counter %s is %0d, expected %0d to %0d", name, value, low, high));
  endtask

  // Two paths spread samples apart, the first 6 dB below the later, at
  // 35 dB SNR with image and phase noise kept small
  static function void two_path_stream(amr_tb_scenario sc, int spread, int superframes,
                                       mod_e mod);
    int    delays[$] = '{0, spread};
    cplx_r gains [$];
    if (!sc.imp.randomize() with {
          snr_db == 35;
          irr_decidb >= 200;
          pn_linewidth_hz <= 100;
        })
      $fatal(1, "impairment constraints failed");
    sc.imp.apply(sc.channel);
    gains.push_back(c_make(0.5, 0.0));
    gains.push_back(c_make(0.0, 1.0));
    sc.channel.set_taps(delays, gains);
    repeat (superframes) void'(sc.add_sf(mod));
  endfunction

  // The spread of 240 samples is the prefix less the back-off, the largest
  // that leaves every window free of the neighbouring symbols. The receiver
  // keeps its reset configuration and chooses the smoothing itself. With
  // bits set, the soft bits are also judged against the bits sent: every
  // hard decision up to 64-QAM, and for denser constellations no confident
  // sign against the bit and no more wrong signs than the magnitudes admit.
  static task two_path(amr_tb_env env, int n_data, int superframes, mod_e mod, bit bits = 0);
    amr_tb_scenario sc = new(env.seed);

    sc.n_data = n_data;
    two_path_stream(sc, N_CP - 16, superframes, mod);
    sc.build();

    start_without_holdover(env, sc);
    env.sb.hard_check = bits && mod <= MOD_QAM64;
    amr_tb_timing_log::keep_packets = bits;
    env.play();
    env.drain();

    expect_count(env, EVENT_SYM_ERASED, "SYM_ERASED", 0, 0);
    if (bits) void'(llr_calibration(env, .confident_check(1)));
  endtask

  // Channel smoothing off in the design. The model must have been run with
  // it off too. The EQ_LOOP value clears only SMOOTH_ENABLE.
  localparam logic [31:0] EQ_LOOP_UNSMOOTHED = 32'h0014_0F28;

  static task start_unsmoothed(amr_tb_env env, amr_tb_scenario sc);
    if (sc.rx_cfg.smooth_enable) $fatal(1, "the model was run with smoothing on");
    start_without_holdover(env, sc);
    env.apb.write(SCN_REG_EQ_LOOP, EQ_LOOP_UNSMOOTHED);
  endtask

  // Three QPSK superframes over a first path 6 dB below the strongest and
  // spread samples ahead of it, with no back-off, so both paths stay inside
  // the prefix only when the windows follow the first path. With bits set
  // the soft bits are also judged against the bits sent. With unsmoothed set
  // SMOOTH_ENABLE is cleared in design and model, otherwise the reset
  // configuration chooses.
  static task first_path_ahead(amr_tb_env env, int spread, bit bits = 0, bit unsmoothed = 1);
    amr_tb_scenario sc = new(env.seed);

    sc.n_data = 20;
    two_path_stream(sc, spread, 3, MOD_QPSK);
    sc.rx_cfg.backoff = 0;
    sc.rx_cfg.smooth_enable = !unsmoothed;
    sc.build();

    if (unsmoothed) start_unsmoothed(env, sc);
    else start_without_holdover(env, sc);
    amr_tb_timing_log::keep_packets = bits;
    env.play();
    env.drain();

    expect_count(env, EVENT_SYM_ERASED, "SYM_ERASED", 0, 0);
    if (bits) void'(llr_calibration(env));
  endtask


  // Resets and enables the receiver for a run without holdover after the
  // last superframe, which would take longer than the run itself. With
  // evm_checks off, neither the pilot-EVM erasure nor the EVM loss of lock
  // can fire.
  static task start_without_holdover(amr_tb_env env, amr_tb_scenario sc, bit evm_checks = 1);
    env.start(sc);
    env.power_on_reset();
    env.configure();
    if (evm_checks) env.write_limits(32'h0000_1030);
    else begin
      if (sc.rx_cfg.evm_loss_count != 0)
        $fatal(1, "the model runs the EVM-loss rule that this run turns off");
      env.apb.write(SCN_REG_EQ_EVM, 32'hFFFF_FFFF);
      env.write_limits(32'h0000_0030);
    end
  endtask

  // Plays the stream and reads LOCK_LOST where the last superframe ends,
  // before the missing next sync takes the lock away. The losses that the
  // model's EVM-loss rule gives are expected on top of the scenario's own.
  static task play_counting_losses(amr_tb_env env, int unsigned expected_losses);
    amr_model_superframe last = env.sc.stream.sf[env.sc.stream.sf.size()-1];
    int unsigned         lost;
    expected_losses += env.sc.rx.lock_losses;
    env.play_in_background();
    env.clock.wait_until(env.driver.cycle_of(last.start + last.samples()));
    count(env, EVENT_LOCK_LOST, lost);
    $display("counter LOCK_LOST at the end of the last superframe: %0d", lost);
    if (lost != expected_losses)
      env.sb.fail(
          $sformatf(
          "LOCK_LOST is %0d at the end of the last superframe, expected %0d", lost, expected_losses
          ));
    wait (!env.driver.playing);
  endtask

  // Symbols erased for a flagged input sample alone: each one whose window
  // holds such a sample in the model, and at most those with one within a
  // prefix of either edge, where the design's window may start elsewhere
  static task expect_input_erasures(amr_tb_env env);
    int low = 0, high = 0;
    foreach (env.sc.rx.result[i])
    foreach (env.sc.rx.result[i].sym[j]) begin
      amr_model_sym_result r = env.sc.rx.result[i].sym[j];
      low  += r.window_flagged;
      high += r.window_flagged || r.edge_flagged;
    end
    expect_count(env, EVENT_SYM_ERASED, "SYM_ERASED", low, high);
  endtask

  // Window moves follow the drift, never on a pair, no window flagged
  // without a flagged input sample, no slip and no re-time
  // A slip adds one move of its own direction (slip_dir), which the count
  // of moves against the drift allows for.
  static function amr_tb_timing_check timing(amr_tb_env env, bit flags_allowed = 0);
    amr_tb_timing_check tc = new(env.sc);
    real                shift;
    int net, slip = 0, against;
    if (env.sc.channel.slip_at >= 0) tc.error_limit += 1.0;
    tc.run();
    $display("%s", tc.summary());
    foreach (tc.failures[i]) env.sb.fail(tc.failures[i]);
    if (env.sc.channel.slip_at >= 0) slip = env.sc.channel.slip_dir;
    shift = tc.true_shift() + slip;
    net   = tc.moves_up - tc.moves_down;
    if (tc.marks_judged == 0) env.sb.fail("timing: no slot start was seen");
    if (r_abs(net - shift) > 1.5)
      env.sb.fail($sformatf(
                  "timing: net window moves %0d for a true drift of %.2f samples", net, shift));
    against = (tc.true_shift() < 0.0) ? tc.moves_up - (slip > 0) : tc.moves_down - (slip < 0);
    if (r_abs(tc.true_shift()) > 0.5 && against > 0)
      env.sb.fail($sformatf("timing: %0d moves against the drift", against));
    if (!flags_allowed && tc.flagged_windows > 0)
      env.sb.fail($sformatf(
                  "timing: %0d FFT windows flagged without a saturated sample", tc.flagged_windows
                  ));
    if (tc.eq_slips != (slip != 0))
      env.sb.fail($sformatf(
                  "timing: %0d slips reported by the equalizer, %0d sent", tc.eq_slips, slip != 0));
    return tc;
  endfunction

  // Every delivered symbol that is not erased agrees with the model's
  // confident signs, also where the scoreboard compares nothing (around a
  // slip), so that no wrong LLR leaves untagged. Packets are matched to
  // superframes by sf_seq from the first one seen.
  static function void no_untagged_errors(amr_tb_env env, int margin = 8);
    int first_seq = -1, judged = 0, erased = 0;
    foreach (amr_tb_timing_log::packets[i]) begin
      amr_tb_llr_packet    p = amr_tb_timing_log::packets[i];
      amr_model_sym_result r;
      int sf, wrong = 0, first_wrong = -1;
      if (first_seq < 0) first_seq = p.sf_seq;
      sf = (p.sf_seq - first_seq) & 8'hFF;
      if (p.sym_erased || p.truncated) begin
        erased++;
        continue;
      end
      if (sf >= env.sc.rx.result.size() || p.data_index >= env.sb.result_of(sf).sym.size())
        continue;
      r = env.sb.result_of(sf).sym[p.data_index];
      judged++;
      foreach (r.llr_q[j]) begin
        int v = p.llr[j];
        if (v == amr_tb_llr_packet::ERASED) continue;
        if (r.llr_q[j] > margin && v <= 0 || r.llr_q[j] < -margin && v >= 0) begin
          if (wrong++ == 0) first_wrong = j;
        end
      end
      if (wrong)
        env.sb.fail($sformatf(
                    "superframe %0d symbol %0d left untagged with %0d confident LLR signs against the model, first LLR %0d",
                    sf,
                    p.data_index,
                    wrong,
                    first_wrong
                    ));
    end
    $display("untagged check: %0d packets judged, %0d erased", judged, erased);
  endfunction

  // Soft bits state their own reliability. Over the unerased packets of each
  // superframe the number of LLRs whose sign contradicts the bit sent is
  // compared with the number that their magnitudes predict, the sum of
  // 1 / (1 + exp(|L|)) at the default LLR scale. Returns the largest ratio.
  // A wrong sign at |L| of CONFIDENT_LLR or more has odds of about 1 in
  // 9 x 10^6, so none is expected in a run of a few 10^5 soft bits, and with
  // confident_check set any such sign fails.
  localparam int CONFIDENT_LLR = 16;

  static function real llr_calibration(amr_tb_env env, real limit = 2.0, int allowance = 20,
                                       bit confident_check = 0);
    real predicted[int], magnitude[int], ratio, worst = 0.0;
    int wrong[int], confident[int], count_[int], seq_sf[int], nonzero[int];
    int first_seq = -1;
    foreach (amr_tb_timing_log::packets[i]) begin
      amr_tb_llr_packet p = amr_tb_timing_log::packets[i];
      amr_model_symbol sym;
      int sf;
      if (first_seq < 0) first_seq = p.sf_seq;
      if (p.sym_erased || p.truncated) continue;
      if (!seq_sf.exists(p.sf_seq)) seq_sf[p.sf_seq] = sent_superframe(env, p, first_seq);
      sf = seq_sf[p.sf_seq];
      if (sf < 0) continue;
      sym = env.sc.stream.sf[sf].data_symbol(p.data_index);
      if (sym == null) continue;
      if (!count_.exists(sf)) begin
        predicted[sf] = 0.0;
        magnitude[sf] = 0.0;
        nonzero[sf] = 0;
        wrong[sf] = 0;
        confident[sf] = 0;
        count_[sf] = 0;
      end
      count_[sf]++;
      foreach (sym.bits[j]) begin
        int v;
        if (j >= p.llr.size()) break;
        v = p.llr[j];
        if (v == amr_tb_llr_packet::ERASED || v == 0) continue;
        predicted[sf] += wrong_sign_odds(v);
        magnitude[sf] += (v < 0) ? -v : v;
        nonzero[sf]++;
        if (sym.bits[j] == 0 && v < 0 || sym.bits[j] == 1 && v > 0) begin
          wrong[sf]++;
          if (v >= CONFIDENT_LLR || v <= -CONFIDENT_LLR) confident[sf]++;
        end
      end
    end
    if (count_.size() == 0) env.sb.fail("LLR calibration: no unerased packet was kept");
    foreach (count_[sf]) begin
      mod_e mod = mod_e'(env.sc.stream.sf[sf].modulation);
      ratio = (wrong[sf] + 1.0) / (predicted[sf] + 1.0);
      if (ratio > worst) worst = ratio;
      $display(
          "LLR calibration, superframe %0d (%s): %0d packets, %0d signs against the bits sent, %.1f predicted by the magnitudes, ratio %.2f, %0d wrong with |LLR| >= %0d, mean |LLR| %.3f",
          sf, mod.name(), count_[sf], wrong[sf], predicted[sf], ratio,
          confident[sf], CONFIDENT_LLR, nonzero[sf] ? magnitude[sf] / nonzero[sf] : 0.0);
      if (wrong[sf] > limit * predicted[sf] + allowance)
        env.sb.fail($sformatf(
                    "superframe %0d: %0d LLR signs against the bits sent where the magnitudes predict %.1f",
                    sf,
                    wrong[sf],
                    predicted[sf]
                    ));
      if (confident_check && confident[sf] > 0)
        env.sb.fail($sformatf(
                    "superframe %0d: %0d LLR signs against the bits sent with |LLR| of %0d or more",
                    sf,
                    confident[sf],
                    CONFIDENT_LLR
                    ));
    end
    if ($test$plusargs("LLR_DETAIL")) llr_detail(env);
    return worst;
  endfunction

  // Calibration by magnitude, design beside model, for diagnosis. Every
  // soft bit whose sign contradicts the bit sent at |L| of CONFIDENT_LLR or
  // more, in the design or in the model, is listed with the model's tone.
  static function void llr_detail(amr_tb_env env);
    int  design_bits [32];
    int  design_wrong[32];
    real design_odds [32];
    int  model_bits  [32];
    int  model_wrong [32];
    real model_odds  [32];
    real confident_odds = 0.0;
    int  first_seq = -1;

    foreach (design_bits[i]) begin
      design_bits[i]  = 0;
      design_wrong[i] = 0;
      design_odds[i]  = 0.0;
      model_bits[i]   = 0;
      model_wrong[i]  = 0;
      model_odds[i]   = 0.0;
    end

    foreach (amr_tb_timing_log::packets[i]) begin
      amr_tb_llr_packet    p = amr_tb_timing_log::packets[i];
      amr_model_symbol     sym;
      amr_model_sym_result r;
      int                  sf, m;
      if (first_seq < 0) first_seq = p.sf_seq;
      if (p.sym_erased || p.truncated) continue;
      sf = sent_superframe(env, p, first_seq);
      if (sf < 0 || sf >= env.sc.rx.result.size()) continue;
      if (p.data_index >= env.sb.result_of(sf).sym.size()) continue;
      sym = env.sc.stream.sf[sf].data_symbol(p.data_index);
      r   = env.sb.result_of(sf).sym[p.data_index];
      if (sym == null || r.llr.size() == 0) continue;
      m = amr_model_seq::bits_of(r.modulation);

      foreach (sym.bits[j]) begin
        int  v, design_level, model_level;
        real l;
        bit  design_against, model_against;
        if (j >= p.llr.size() || j >= r.llr.size()) break;
        v = p.llr[j];
        l = r.llr[j];
        if (v == amr_tb_llr_packet::ERASED || r.llr_erased[j]) continue;
        design_level   = (v < 0) ? -v : v;
        model_level    = (r_abs(l) > 31.0) ? 31 : round_int(r_abs(l));
        design_against = sym.bits[j] == 0 && v < 0 || sym.bits[j] == 1 && v > 0;
        model_against  = sym.bits[j] == 0 && l < 0.0 || sym.bits[j] == 1 && l > 0.0;

        if (v != 0) begin
          design_bits[design_level]++;
          design_wrong[design_level] += design_against;
          design_odds[design_level] += wrong_sign_odds(v);
          if (design_level >= CONFIDENT_LLR) confident_odds += wrong_sign_odds(v);
        end
        model_bits[model_level]++;
        model_wrong[model_level] += model_against;
        model_odds[model_level] += wrong_sign_odds(l);

        if (design_against && design_level >= CONFIDENT_LLR ||
            model_against && r_abs(l) >= CONFIDENT_LLR) begin
          int    d = j / m;
          real   g = r.gain[d];
          cplx_r z = c_scale(r.eq[d], 1.0 / g);
          cplx_r s = amr_model_seq::map_point(sym.bits, m * d, m);
          $display(
              "LLR detail: superframe %0d symbol %0d tone %0d bit %0d sent %0d: design %0d, model %0d (%.2f), y / g (%.4f, %.4f) for (%.4f, %.4f), gain %.5f, variance %.3e, noise factor %.3f",
              sf, p.data_index, amr_model_seq::data_k[d], j % m, sym.bits[j], v, r.llr_q[j], l,
              z.re, z.im, s.re, s.im, g, r.llr_var[d], r.noise_factor);
        end
      end
    end

    for (int level = 1; level < 32; level++)
      $display(
          "LLR detail, |L| %2d: design %0d soft bits, %0d wrong, %.3f predicted; model %0d, %0d wrong, %.3f predicted",
          level, design_bits[level], design_wrong[level], design_odds[level], model_bits[level],
          model_wrong[level], model_odds[level]);
    $display("LLR detail: %.4f wrong signs predicted at |L| >= %0d by the design's magnitudes",
             confident_odds, CONFIDENT_LLR);
  endfunction

  // Superframe of a packet's sf_seq, counted from the first packet seen or
  // as the scoreboard matched it, whichever sent bits its signs contradict
  // less often. The count fails where the first superframes deliver nothing,
  // and the scoreboard's match where a superframe's first packet is erased.
  static function int sent_superframe(amr_tb_env env, amr_tb_llr_packet p, int first_seq);
    int candidates[$] = '{(p.sf_seq - first_seq) & 8'hFF};
    int best = -1, best_wrong = 0;
    if (env.sb.seq_to_sf.exists(p.sf_seq)) candidates.push_back(env.sb.seq_to_sf[p.sf_seq]);
    foreach (candidates[c]) begin
      amr_model_symbol sym;
      int wrong = 0;
      if (candidates[c] >= env.sc.stream.sf.size()) continue;
      sym = env.sc.stream.sf[candidates[c]].data_symbol(p.data_index);
      if (sym == null) continue;
      foreach (sym.bits[j]) begin
        int v = (j < p.llr.size()) ? p.llr[j] : 0;
        if (v != amr_tb_llr_packet::ERASED && (sym.bits[j] == 0 && v < 0 || sym.bits[j] == 1 && v > 0))
          wrong++;
      end
      if (best < 0 || wrong < best_wrong) begin
        best = candidates[c];
        best_wrong = wrong;
      end
    end
    return best;
  endfunction

  // Smallest distance in cycles from the first beat of an FFT window to the
  // first beat of the second window after it. Below 538 the earlier symbol
  // is not safe in the FFT output buffer (specification section 4.3).
  static function int closest_windows(output int sf_seq);
    int closest = -1;
    sf_seq = -1;
    for (int i = 2; i < amr_tb_timing_log::windows.size(); i++) begin
      int spacing = int'(amr_tb_timing_log::windows[i].cycle - amr_tb_timing_log::windows[i-2].cycle);
      if (closest < 0 || spacing < closest) begin
        closest = spacing;
        sf_seq  = amr_tb_timing_log::windows[i-2].sf_seq;
      end
    end
    return closest;
  endfunction

  // Every data slot that the input-side schedule created leaves once or is
  // counted as dropped, including the slots of a superframe carried forward
  // in holdover
  static task framed_count(amr_tb_env env);
    int unsigned delivered, dropped;
    int    framed = 0;
    int    per_seq    [int];
    string line = "";
    foreach (amr_tb_timing_log::marks[i]) begin
      amr_tb_slot_mark m = amr_tb_timing_log::marks[i];
      if (m.slot_type != SLOT_DATA) continue;
      if (!per_seq.exists(m.sf_seq)) per_seq[m.sf_seq] = 0;
      per_seq[m.sf_seq]++;
      framed++;
    end
    foreach (per_seq[q]) line = {line, $sformatf(" %0d:%0d", q, per_seq[q])};
    count(env, EVENT_SYM_DELIVERED, delivered);
    count(env, EVENT_SYM_DROPPED, dropped);
    $display("framed data slots %0d (by sf_seq%s), delivered %0d, dropped %0d", framed, line,
             delivered, dropped);
    if (framed != delivered + dropped)
      env.sb.fail($sformatf(
                  "%0d data slots framed, %0d delivered and %0d counted as dropped",
                  framed,
                  delivered,
                  dropped
                  ));
  endtask

  // Pilot EVM of the design against the model over the first symbols after
  // each midamble, and over all data symbols
  static function void pilot_evm(amr_tb_env env, int after_midamble = 10, real limit_db = 0.5);
    real design_sum[int], model_sum[int];
    int count_[int];
    int first_seq = -1;
    foreach (amr_tb_timing_log::eq[i]) begin
      amr_tb_eq_mark      e = amr_tb_timing_log::eq[i];
      amr_model_sf_result r;
      int sf, group;
      if (e.slot_type != SLOT_DATA) continue;
      if (first_seq < 0) first_seq = e.sf_seq;
      sf = (e.sf_seq - first_seq) & 8'hFF;
      if (sf >= env.sc.rx.result.size()) continue;
      r = env.sc.rx.result[sf];
      if (e.data_index >= r.sym.size() || r.sym[e.data_index].erased || e.evm_erase) continue;
      group = (e.data_index % 64 < after_midamble && e.data_index >= 64) ? e.data_index / 64 : 0;
      if (!design_sum.exists(group)) begin
        design_sum[group] = 0.0;
        model_sum[group] = 0.0;
        count_[group] = 0;
      end
      design_sum[group] += e.evm / 65536.0;
      model_sum[group] += r.sym[e.data_index].pilot_evm;
      count_[group]++;
    end
    foreach (count_[g]) begin
      real design_db = db10(design_sum[g] / count_[g]);
      real model_db = db10(model_sum[g] / count_[g]);
      string what = g ? $sformatf(
          "first %0d data symbols after midamble %0d", after_midamble, g
      ) : "other data symbols";
      $display("pilot EVM, %s: design %.2f dB, model %.2f dB over %0d symbols", what, design_db,
               model_db, count_[g]);
      if (g && r_abs(design_db - model_db) > limit_db)
        env.sb.fail($sformatf(
                    "pilot EVM of the %s %.2f dB, model %.2f dB", what, design_db, model_db));
    end
  endfunction
  // One 1024-QAM superframe of 1,024 data symbols at a sample-clock
  // offset, with every impairment on. Drift alone erases nothing, and the
  // soft bits stay calibrated. At 10.3 dB image rejection the I rail can
  // reach the converter's full scale now and then, and a symbol whose
  // window holds such a sample is erased (specification, section 8). With
  // confident_check set, no soft bit may carry a confident sign against the
  // bit sent.
  static task full_superframe_drift(amr_tb_env env, real ppm, bit confident_check = 0);
    amr_tb_scenario sc = new(env.seed);
    if (!sc.imp.randomize() with {
          snr_db == 32;
          irr_decidb == 103;
          eps_milli inside {[1100 : 1450], [-3450 : -2100]};
          n_echo == 2;
          pn_linewidth_hz inside {[100 : 300]};
          dc_re inside {[10 : 40]};
          dc_im inside {[-40 : -10]};
        })
      $fatal(1, "impairment constraints failed");
    full_superframe_drift_drawn(env, sc, ppm, confident_check);
  endtask

  // The same on impairments the caller has drawn
  static task full_superframe_drift_drawn(amr_tb_env env, amr_tb_scenario sc, real ppm,
                                          bit confident_check = 0);
    amr_tb_timing_check tc;
    amr_tb_evm_group    after_midamble;

    sc.n_data = 1024;
    sc.imp.apply(sc.channel);
    sc.channel.ppm = ppm;
    void'(sc.add_sf(MOD_QAM1024));
    sc.build();

    start_without_holdover(env, sc);
    void'(env.evm.add_group("all data symbols", 0, 0, 0.5));
    after_midamble = env.evm.add_group("first ten data symbols after each midamble", 0, 0, 0.5);
    after_midamble.first_index = 0;
    after_midamble.last_index = 9;
    after_midamble.period = 64;
    amr_tb_timing_log::keep_packets = 1;
    play_counting_losses(env, 0);
    env.drain();

    expect_count(env, EVENT_SLIP, "SLIP", 0, 0);
    expect_input_erasures(env);
    expect_count(env, SCN_EVENT_CH_REFRESH_SKIPPED, "CH_REFRESH_SKIPPED", 0, 0);
    tc = timing(env);
    pilot_evm(env);
    void'(llr_calibration(env, .confident_check(confident_check)));
  endtask

  // Six superframes of 64 data symbols under 450 Hz of phase noise at
  // 40 dB, 1024-QAM and 256-QAM in turn. Each data symbol carries its own
  // intercarrier interference, which the per-symbol noise factor must bring
  // into its soft bits.
  static task pn_calib(amr_tb_env env, bit confident_check = 0);
    localparam int SUPERFRAMES = 6;
    amr_tb_scenario sc = new(env.seed);

    sc.n_data = 64;
    if (!sc.imp.randomize() with {
          snr_db == 40;
          pn_linewidth_hz == 450;
          irr_decidb inside {[60 : 244]};
          eps_milli % 1000 inside {[-450 : -50], [50 : 450]};
          n_echo inside {[2 : 3]};
          dc_re inside {[-40 : -15], [15 : 40]};
          dc_im inside {[-40 : -15], [15 : 40]};
        })
      $fatal(1, "impairment constraints failed");
    sc.imp.apply(sc.channel);
    for (int i = 0; i < SUPERFRAMES; i++) void'(sc.add_sf(i % 2 ? MOD_QAM256 : MOD_QAM1024));
    sc.build();

    start_without_holdover(env, sc);
    for (int i = 0; i < SUPERFRAMES; i++)
      void'(env.evm.add_group($sformatf("superframe %0d", i), i, i, 0.5));
    amr_tb_timing_log::keep_packets = 1;
    env.play();
    env.drain();

    expect_count(env, EVENT_SYM_ERASED, "SYM_ERASED", 0, 0);
    void'(llr_calibration(env, .confident_check(confident_check)));
  endtask

  // Back-to-back superframes at a sample-clock offset with one echo; drift
  // alone erases nothing and takes no slip
  static task back_to_back_drift(amr_tb_env env, real ppm, int n_data, int superframes, mod_e mod);
    amr_tb_scenario sc = new(env.seed);
    if (!sc.imp.randomize() with {
          snr_db == 36;
          n_echo == 1;
          pn_linewidth_hz inside {[50 : 200]};
        })
      $fatal(1, "impairment constraints failed");
    back_to_back_drift_drawn(env, sc, ppm, n_data, superframes, mod);
  endtask

  // The same on impairments the caller has drawn
  static task back_to_back_drift_drawn(amr_tb_env env, amr_tb_scenario sc, real ppm, int n_data,
                                       int superframes, mod_e mod);
    sc.n_data = n_data;
    sc.imp.apply(sc.channel);
    sc.channel.ppm = ppm;
    for (int i = 0; i < superframes; i++) void'(sc.add_sf(mod));
    sc.build();

    start_without_holdover(env, sc);
    play_counting_losses(env, 0);
    env.drain();

    expect_count(env, EVENT_SLIP, "SLIP", 0, 0);
    expect_count(env, EVENT_SYM_ERASED, "SYM_ERASED", 0, 0);
  endtask

  // The lock is held throughout, with one sync found a superframe, and the
  // windows follow the drift
  static task lock_held(amr_tb_env env, int superframes);
    expect_count(env, SCN_EVENT_SYNC_FOUND, "SYNC_FOUND", superframes, superframes);
    void'(timing(env));
  endtask

  // A one-sample slip around the first midamble of a 256-QAM superframe, in
  // the last data slot, in the pair's prefix or in its T1 window, with the
  // pilot-EVM erasure off; the pair in the slip interval refreshes nothing
  static task slip_before_midamble(amr_tb_env env, slip_place_e place);
    amr_tb_scenario sc = new(env.seed);
    if (!sc.imp.randomize() with {
          snr_db == 40;
          n_echo <= 1;
        })
      $fatal(1, "impairment constraints failed");
    slip_before_midamble_drawn(env, sc, place);
  endtask

  // The same on impairments the caller has drawn
  static task slip_before_midamble_drawn(amr_tb_env env, amr_tb_scenario sc, slip_place_e place);
    amr_model_superframe sf;

    sc.n_data = 130;
    sc.imp.apply(sc.channel);
    sc.rx_cfg.evm_erase = 65535.0 / 65536.0;
    sc.rx_cfg.evm_loss_count = 0;
    sf = sc.add_sf(MOD_QAM256);
    void'(sc.add_sf(MOD_QAM256));
    if (sf.sym[68].kind != KIND_PAIR) $fatal(1, "slot 68 is not the first midamble");

    // The pair's prefix holds its first 512 samples, and T1 the next 2,048
    case (place)
      SLIP_PAIR_PREFIX: sc.channel.slip_at = sf.sym[68].start + 300;
      SLIP_PAIR_T1:     sc.channel.slip_at = sf.sym[68].start + 1600;
      default:          sc.channel.slip_at = sf.data_symbol(63).start + 1200;
    endcase
    sc.build();

    amr_tb_timing_log::keep_packets = 1;
    start_without_holdover(env, sc, 0);
    play_counting_losses(env, 0);
    env.drain();

    // A slip inside T1 may leave the pair's slope inside the bound, and the
    // store is then given up after the pair
    expect_count(env, EVENT_SLIP, "SLIP", 1, 1);
    expect_count(env, SCN_EVENT_CH_REFRESH_SKIPPED, "CH_REFRESH_SKIPPED",
                 (place == SLIP_PAIR_T1) ? 0 : 1, 1);
    no_untagged_errors(env);
    no_wrong_bits_after_slip(env, sf);
  endtask

  // One-sample slip in the CE window of superframe 1 of four, which has no
  // midamble, so its data are equalized with a channel taken across the
  // slip. In the middle of the window the channel is half before and half
  // after it. Within 200 samples of an edge, early in the window the header
  // passes with a channel taken mostly after the slip, and late in it the
  // header shows the slip. What leaves unerased must not contradict the
  // bits sent more often than its soft bits admit, and with confident_check
  // set none of it may carry a confident sign against the bit sent.
  static task slip_in_ce(amr_tb_env env, bit near_edge, bit confident_check = 0);
    amr_tb_scenario      sc = new(env.seed);
    amr_model_superframe slipped;
    int                  offset;
    int                  dir;

    slipped = slip_in_ce_stream(sc, 40, MOD_QAM256);
    if (near_edge)
      offset = sc.rng.range(
          0, 1
      ) ? N_CP - 16 + int'(sc.rng.range(
          8, 200
      )) : N_CP + N_FFT - 16 - int'(sc.rng.range(
          8, 200
      ));
    else offset = N_CP + 824 + int'(sc.rng.range(0, 400));
    dir = sc.rng.range(0, 1) ? 1 : -1;
    slip_in_ce_at(env, sc, slipped, offset, dir, confident_check);
  endtask

  // Four superframes of 40 data symbols at one SNR and modulation. Returns
  // superframe 1, whose CE window takes the slip.
  // The slip swept across the CE window by seed. Seeds 1 to 66 run 256-QAM
  // at 40 dB, 101 to 166 1024-QAM at 40 dB and 201 to 266 256-QAM at 30 dB.
  // Inside each hundred, seed pair k puts the slip at sample
  // min(64 k, 2,040) of the CE window, late (+1) on the odd seed and early
  // (-1) on the even one.
  // A caller that repeats another simulator's draw passes its scenario,
  // with the impairments drawn, and that run's seed.
  static task slip_in_ce_sweep(amr_tb_env env, amr_tb_scenario drawn = null, int seed = 0,
                               bit confident_check = 0);
    int                  sweep;
    int                  step;
    int                  place;
    int                  dir;
    amr_tb_scenario      sc = drawn;
    amr_model_superframe slipped;

    if (sc == null) sc = new(env.seed);
    if (seed == 0) seed = $get_initial_random_seed();
    sweep = ((seed - 1) / 100) % 3;
    step  = ((seed - 1) % 100 / 2) % 33;
    place = (step < 32) ? 64 * step : N_FFT - 8;
    dir   = (seed % 2) ? 1 : -1;
    slipped = slip_in_ce_stream(sc, (sweep == 2) ? 30 : 40,
                                (sweep == 1) ? MOD_QAM1024 : MOD_QAM256, drawn != null);
    $display("test: sweep %0d, slip of %0d at sample %0d of the CE window", sweep, dir, place);
    slip_in_ce_at(env, sc, slipped, N_CP - 16 + place, dir, confident_check);
  endtask

  static function amr_model_superframe slip_in_ce_stream(amr_tb_scenario sc, int snr, mod_e mod,
                                                        bit drawn = 0);
    amr_model_superframe slipped;

    sc.n_data = 40;
    if (drawn && (sc.imp.snr_db != snr || sc.imp.n_echo > 1))
      $fatal(1, "the drawn impairments are not those of the sweep");
    if (!drawn && !sc.imp.randomize() with {
          snr_db == snr;
          n_echo <= 1;
        })
      $fatal(1, "impairment constraints failed");
    sc.imp.apply(sc.channel);
    void'(sc.add_sf(mod));
    slipped = sc.add_sf(mod, EXPECT_ANY);
    void'(sc.add_sf(mod));
    void'(sc.add_sf(mod));
    return slipped;
  endfunction

  // Slip of dir at sample offset of the slipped superframe's CE slot
  static task slip_in_ce_at(amr_tb_env env, amr_tb_scenario sc, amr_model_superframe slipped,
                            int offset, int dir, bit confident_check = 0);
    sc.channel.slip_at  = slipped.sym[2].start + offset;
    sc.channel.slip_dir = dir;
    sc.build();
    $display("test: slip of %0d at sample %0d of the CE slot", sc.channel.slip_dir, offset);
    header_figures(sc.rx.result[1]);

    // A header taken across its own slip decides by a CRC over copies that
    // sum close to zero, so design and model can round to different
    // verdicts. Either may pass it, and what leaves is judged by its soft
    // bits below.
    if (sc.expect_sf[1] == EXPECT_NONE) sc.expect_sf[1] = EXPECT_ANY;

    env.start(sc);
    void'(env.evm.add_group("all superframes", 0, sc.stream.sf.size() - 1));
    void'(env.evm.add_group("slipped superframe", 1, 1));
    amr_tb_timing_log::keep_packets = 1;
    env.exact_drops = 0;
    env.power_on_reset();
    env.configure();
    env.write_limits(32'h0000_1030);
    play_counting_losses(env, 0);
    env.drain();
    void'(llr_calibration(env, .confident_check(confident_check)));
    slipped_calibration(env, 1);
  endtask

  // One-sample slip in the prefix of the header slot of superframe 1 of
  // four 256-QAM superframes at 38 dB, so the CE window holds the old
  // timing and the header window the new. The header's tones can be turned
  // back by the moved timing and its CRC protects it, so the slip must not
  // cost the whole superframe, only the data symbols before the window
  // moves.
  static task slip_in_header(amr_tb_env env, bit confident_check = 0);
    localparam int LOSS_ALLOWED = 10;
    amr_tb_scenario      sc = new(env.seed);
    amr_model_superframe sf                 [4];
    int unsigned         failed_headers;
    int unsigned         dropped;

    sc.n_data = 100;
    sc.draw_impairments(38);
    sf[0] = sc.add_sf(MOD_QAM256);
    sf[1] = sc.add_sf(MOD_QAM256, EXPECT_ANY);
    sf[2] = sc.add_sf(MOD_QAM256);
    sf[3] = sc.add_sf(MOD_QAM256);
    sc.channel.slip_at = sf[1].sym[3].start + 100;
    sc.channel.slip_dir = sc.rng.range(0, 1) ? 1 : -1;
    sc.rx_cfg.slip_guard = 2;
    sc.build();
    $display("test: slip of %0d in the header slot", sc.channel.slip_dir);

    amr_tb_timing_log::keep_packets = 1;
    env.exact_drops = 0;
    start_without_holdover(env, sc);
    play_counting_losses(env, 0);
    env.drain();

    count(env, EVENT_HDR_FAIL, failed_headers);
    count(env, EVENT_SYM_DROPPED, dropped);
    $display("failed headers %0d, dropped symbols %0d", failed_headers, dropped);
    if (failed_headers != 0 || dropped > LOSS_ALLOWED)
      env.sb.fail($sformatf(
                  "a slip before the header window cost %0d failed headers and %0d dropped symbols",
                  failed_headers,
                  dropped
                  ));
    void'(llr_calibration(env, .confident_check(confident_check)));
  endtask

  // The model's figures of a header that may show a slip
  static function void header_figures(amr_model_sf_result res);
    amr_model_sym_result h = res.hdr;
    if (h == null) return;
    $display(
        "model header: slope %.0f, slip %0d, slip test fit %.4f, pilot EVM %.4f, moved EVM %.4f, fine %.3f, erased %0d, channel given up %0d",
        h.slope, h.slip, h.slip_fit, h.pilot_evm, h.moved_evm, h.fine, h.erased, res.ch_given_up);
  endfunction

  // The unerased soft bits of the slipped superframe must not contradict
  // the bits sent more often than their magnitudes predict, plus an
  // allowance. Such data are then marked unreliable by their own soft
  // values, where llr_calibration allows twice the prediction.
  static function void slipped_calibration(amr_tb_env env, int sf_index, int allowance = 20);
    real predicted = 0.0;
    int wrong = 0, packets = 0, unerased = 0, first_seq = -1;
    foreach (amr_tb_timing_log::packets[i]) begin
      amr_tb_llr_packet p = amr_tb_timing_log::packets[i];
      amr_model_symbol  sym;
      if (first_seq < 0) first_seq = p.sf_seq;
      if (((p.sf_seq - first_seq) & 8'hFF) != sf_index) continue;
      packets++;
      if (p.sym_erased || p.truncated) continue;
      sym = env.sc.stream.sf[sf_index].data_symbol(p.data_index);
      if (sym == null) continue;
      unerased++;
      foreach (sym.bits[j]) begin
        int v;
        if (j >= p.llr.size()) break;
        v = p.llr[j];
        if (v == amr_tb_llr_packet::ERASED || v == 0) continue;
        predicted += wrong_sign_odds(v);
        if (sym.bits[j] == 0 && v < 0 || sym.bits[j] == 1 && v > 0) wrong++;
      end
    end
    $display(
        "slipped superframe %0d: header %s by the design (%0d packets, %0d unerased), %s by the model, %0d signs against the bits sent, %.1f predicted",
        sf_index, (packets > 0) ? "passed" : "failed", packets, unerased,
        env.sc.rx.result[sf_index].header_ok ? "passed" : "failed", wrong, predicted);
    if (wrong > predicted + allowance)
      env.sb.fail($sformatf(
                  "slipped superframe %0d: %0d LLR signs against the bits sent where the magnitudes predict %.1f",
                  sf_index,
                  wrong,
                  predicted
                  ));
  endfunction

  // Every data symbol of the slipped superframe that starts after the slip
  // and leaves without its erasure tag must decode against the sent bits,
  // or carry soft bits weak enough to admit its errors. The untagged check
  // ties the design to the model, and this ties the model to the truth.
  // Phase noise on an unsmoothed CE can cost a symbol more than 1 % of its
  // bits with no slip at all, so a symbol only fails when its wrong signs
  // also exceed twice what its magnitudes predict, plus 20.
  static function void no_wrong_bits_after_slip(amr_tb_env env, amr_model_superframe sf);
    amr_model_sf_result res = env.sc.rx.result[0];
    foreach (res.sym[j]) begin
      amr_model_sym_result r = res.sym[j];
      int                  wrong = 0;
      real                 predicted = 0.0;
      if (r.erased || sf.data_symbol(r.data_index).start < env.sc.channel.slip_at) continue;
      foreach (r.bits[b]) begin
        if (r.llr_erased[b]) continue;
        wrong += (r.llr[b] > 0.0) == r.bits[b];
        predicted += wrong_sign_odds(r.llr[b]);
      end
      if (wrong * 100 > r.bits.size() && wrong > 2.0 * predicted + 20)
        env.sb.fail($sformatf(
                    "data symbol %0d after the slip leaves untagged with %0d of %0d bits wrong, %.1f predicted",
                    r.data_index,
                    wrong,
                    r.bits.size(),
                    predicted
                    ));
    end
  endfunction

  // Slot starts of the design against the model's schedule. Every SYNC,
  // preamble PAIR, CE, HDR and DATA marker must lie at the model's position
  // (up to one constant offset between stamps and stream samples) and carry
  // its window offset, epoch and erase bit. Superframes are matched by
  // sf_seq from the first marker seen. Up to lag_allowed slot starts may lie
  // one sample from the model's with the window offset to match, where a
  // hysteresis move falls a few slots apart because the measured timing
  // differs from the model's in its last bits.
  static function int placement(amr_tb_env env, int lag_allowed = 0, int max_reported = 12);
    amr_tb_slot_mark prev;
    longint          p = 0;
    longint          anchor = 0;
    bit              anchored = 0;
    int              first_seq = -1;
    int              compared = 0;
    int              mismatches = 0;
    int              lagging = 0;

    foreach (amr_tb_timing_log::marks[i]) begin
      amr_tb_slot_mark     m = amr_tb_timing_log::marks[i];
      amr_model_superframe sf;
      amr_model_symbol     sym = null;
      amr_model_place      pl;
      string               what;
      int                  index;

      if (i == 0) p = amr_tb_timing_check::position(m);
      else begin
        longint step = (m.cycle - prev.cycle) * LANES;
        int here = amr_tb_timing_check::position(m);
        int earlier = amr_tb_timing_check::position(prev);
        p += step + amr_tb_timing_check::wrap_diff(
            here - earlier, int'(step % amr_tb_timing_check::POSITION_MOD)
        );
      end
      prev = m;
      if (first_seq < 0) first_seq = m.sf_seq;
      index = (m.sf_seq - first_seq) & 8'hFF;
      if (index >= env.sc.stream.sf.size()) continue;
      sf = env.sc.stream.sf[index];

      // Symbol of the model for this marker
      case (m.slot_type)
        SLOT_SYNC: sym = sf.sym[0];
        SLOT_PAIR: if (!m.midamble) sym = sf.sym[1];
        SLOT_CE:   sym = sf.sym[2];
        SLOT_HDR:  sym = sf.sym[3];
        SLOT_DATA: sym = sf.data_symbol(m.data_index);
        default:   sym = null;
      endcase
      if (sym == null || !env.sc.rx.place.exists(sym)) continue;
      pl = env.sc.rx.place[sym];
      if (!anchored) begin
        anchor   = pl.start - p;
        anchored = 1;
      end
      compared++;

      what = $sformatf("%s %0d of superframe %0d", m.slot_type.name(), m.data_index, index);
      if (lagging < lag_allowed && m.epoch == (pl.epoch & 3) && m.erase == pl.erase &&
          p + anchor - pl.start inside {-1, 1} &&
          p + anchor - pl.start == m.win_offset - pl.win_offset) begin
        lagging++;
        continue;
      end
      if (p + anchor != pl.start || m.win_offset != pl.win_offset ||
          m.epoch != (pl.epoch & 3) || m.erase != pl.erase) begin
        mismatches++;
        if (mismatches <= max_reported)
          env.sb.fail($sformatf(
                      "%s: start %0d, win_offset %0d, epoch %0d, erase %0d; model %0d, %0d, %0d, %0d",
                      what,
                      p + anchor - sf.start,
                      m.win_offset,
                      m.epoch,
                      m.erase,
                      pl.start - sf.start,
                      pl.win_offset,
                      pl.epoch & 3,
                      pl.erase
                      ));
      end
    end
    $display("placement: %0d slot starts compared with the model, %0d one sample apart, %0d differ",
             compared, lagging, mismatches);
    if (compared == 0) env.sb.fail("placement: no slot start was compared");
    return mismatches;
  endfunction

  // Back-to-back 64-QAM superframes of N_data 8 whose far end steps by
  // whole samples at the sync slot of superframe 3. A step of up to two
  // samples is confirmed and reaches the windows only through the sync
  // correction, and not at all with timing off. A step of up to one prefix
  // re-times its superframe, and a larger one drops the lock and acquires.
  // A caller that repeats another simulator's draw passes its scenario, with
  // the impairments drawn at 36 dB.
  static task sync_step(amr_tb_env env, int step, int superframes = 12, bit timing_off = 0,
                        amr_tb_scenario drawn = null);
    amr_tb_scenario      sc = drawn;
    amr_tb_timing_check  tc;
    amr_model_superframe sf                                         [$];
    int                  retimes_expected = (step > 2 || step < -2);
    int                  losses = (step > N_CP || step < -N_CP);
    int                  net;

    if (sc == null) sc = new(env.seed);
    sc.n_data = 8;
    if (drawn == null) sc.draw_impairments(36);
    else if (sc.imp.snr_db != 36) $fatal(1, "the drawn impairments are not at 36 dB");
    else sc.imp.apply(sc.channel);
    for (int i = 0; i < superframes; i++) sf.push_back(sc.add_sf(MOD_QAM64));

    // The channel's slip shifts every later sample by the step. It falls in
    // the last eight samples of the previous superframe, which no window
    // holds, so that the model sees it at the whole sync.
    sc.channel.slip_at = sf[3].start - 8;
    sc.channel.slip_dir = step;
    sc.rx_cfg.slip_guard = 0;
    sc.rx_cfg.timing_enable = !timing_off;
    sc.build();
    $display("test: far end steps by %0d samples at sample %0d", step, sc.channel.slip_at);

    start_without_holdover(env, sc);

    // An acquisition from a far-off sync takes a new sequence number,
    // because the predicted superframe has already issued its sync slot
    if (losses) env.sb.seq_strict = 0;
    if (timing_off) env.apb.write(SCN_REG_EQ_TIMING, 32'h0000_0410);
    play_counting_losses(env, losses);
    env.drain();

    expect_count(env, EVENT_SLIP, "SLIP", 0, 0);
    expect_count(env, EVENT_SYM_ERASED, "SYM_ERASED", 0, 0);
    expect_count(env, SCN_EVENT_SYNC_FOUND, "SYNC_FOUND", superframes, superframes);
    // Both the schedule check and the window check match superframes by
    // sequence number, which a far-off sync skips. There the scoreboard,
    // which matches packets by content, checks the data alone.
    if (losses) return;
    void'(placement(env));

    // Right after a confirmed step the windows lie up to the step plus half
    // a sample from the true arrival
    tc = new(sc);
    tc.error_limit = (retimes_expected ? 0 : r_abs(step)) + 1.25;
    tc.run();
    $display("%s", tc.summary());
    foreach (tc.failures[i])
      if (!(retimes_expected && tc.failures[i].substr(0, 12) == "slot start of"))
        env.sb.fail(tc.failures[i]);
    if (tc.retimes != retimes_expected)
      env.sb.fail($sformatf("timing: %0d re-times, expected %0d", tc.retimes, retimes_expected));
    net = tc.moves_up - tc.moves_down;
    if (!retimes_expected && net != (timing_off ? 0 : step))
      env.sb.fail($sformatf("timing: net window moves %0d after a step of %0d", net, step));
    if (step > 0 ? tc.moves_down > 0 : tc.moves_up > 0)
      env.sb.fail(
          $sformatf(
          "timing: %0d moves up and %0d down after a step of %0d", tc.moves_up, tc.moves_down, step
          ));
  endtask

  // A one-sample slip whose report arrives after the schedule has moved on
  // to the next superframe, so that the window is not moved for it. The
  // slip falls before data symbol data_index of superframe 1 (N_data 8),
  // or with at_pair in the prefix of the only midamble of superframe 1
  // (N_data 65), whose report comes from the channel estimator. Later
  // superframes are timed from their own syncs, one sample off, and the
  // sync correction pulls the windows over. The pilot-EVM erasure is off.
  // A caller that repeats another simulator's draw passes its scenario,
  // with the impairments drawn at 38 dB.
  static task stale_slip(amr_tb_env env, bit at_pair, int data_index, int dir, int superframes = 6,
                         real ppm = 0.0, amr_tb_scenario drawn = null);
    amr_tb_scenario      sc = drawn;
    amr_tb_timing_check  tc;
    amr_model_superframe sf                 [$];

    if (sc == null) sc = new(env.seed);
    sc.n_data = at_pair ? 65 : 8;
    if (drawn == null) sc.draw_impairments(38);
    else if (sc.imp.snr_db != 38) $fatal(1, "the drawn impairments are not at 38 dB");
    else sc.imp.apply(sc.channel);
    sc.channel.ppm = ppm;
    sc.rx_cfg.evm_erase = 65535.0 / 65536.0;
    sc.rx_cfg.evm_loss_count = 0;
    for (int i = 0; i < superframes; i++) sf.push_back(sc.add_sf(MOD_QAM256));
    if (at_pair) begin
      if (sf[1].sym[68].kind != KIND_PAIR) $fatal(1, "slot 68 is not the midamble");
      sc.channel.slip_at = sc.stream.rx_pos(sf[1].sym[68].start + 300);
    end else sc.channel.slip_at = sc.stream.rx_pos(sf[1].data_symbol(data_index).start + 100);
    sc.channel.slip_dir  = dir;
    sc.rx_cfg.slip_guard = 2;
    sc.build();
    $display("test: slip of %0d at sample %0d", dir, sc.channel.slip_at);

    amr_tb_timing_log::keep_packets = 1;
    start_without_holdover(env, sc, 0);
    play_counting_losses(env, 0);
    env.drain();

    expect_count(env, SCN_EVENT_CH_REFRESH_SKIPPED, "CH_REFRESH_SKIPPED", at_pair, at_pair);
    expect_count(env, SCN_EVENT_SYNC_FOUND, "SYNC_FOUND", superframes, superframes);
    no_untagged_errors(env);
    framed_count(env);

    // Under drift a move can fall one slot apart from the model's, where
    // the detector's whole-sample sync position differs from the model's
    if (ppm == 0.0) void'(placement(env));

    // No re-time, and the windows follow the slip by moves alone
    tc = new(sc);
    tc.error_limit += 1.0;
    tc.run();
    $display("%s", tc.summary());
    foreach (tc.failures[i]) env.sb.fail(tc.failures[i]);
    if (r_abs(tc.moves_up - tc.moves_down - tc.true_shift()) > 0.5)
      env.sb.fail($sformatf(
                  "timing: net window moves %0d for a true shift of %.2f samples",
                  tc.moves_up - tc.moves_down,
                  tc.true_shift()
                  ));
  endtask

  // Four 64-QAM superframes, of which the first and the third carry a sync
  // moved by eight subcarriers against their pairs, so the detector takes
  // the coarse offset a whole branch off. The true offset lies within half
  // a subcarrier of the edge that the move crosses. Both estimates are
  // rejected. The first acquisition returns to search, and the intact
  // superframe after it is acquired. The third keeps the set of the second
  // and leaves whole with est_rejected set on every symbol, which the
  // scoreboard compares with the model.
  static task branch_off(amr_tb_env env);
    amr_tb_scenario      sc = new(env.seed);
    amr_model_superframe sf                 [4];
    int                  dir;
    int unsigned         rejected;
    int                  flagged = 0;

    dir = sc.rng.range(0, 1) ? 1 : -1;
    sc.n_data = 12;
    if (!sc.imp.randomize() with {
          snr_db == 35;
          n_echo <= 1;
          (dir > 0) -> eps_milli inside {[-4450 : -3550]};
          (dir < 0) -> eps_milli inside {[3550 : 4450]};
        })
      $fatal(1, "impairment constraints failed");
    sc.imp.apply(sc.channel);
    foreach (sf[i]) sf[i] = sc.add_sf(MOD_QAM64);
    amr_model_tx::set_sync(sf[0].sym[0], 8 * dir);
    amr_model_tx::set_sync(sf[2].sym[0], 8 * dir);
    sc.build();
    $display("test: sync moved by %0d bins, offset %.3f", 8 * dir, sc.channel.eps);

    // The first superframe delivers nothing, so the first packet seen
    // belongs to the second. Its schedule ends at the return to search,
    // after its header slot, so it frames fewer than N_data data slots.
    amr_tb_timing_log::keep_packets = 1;
    start_without_holdover(env, sc);
    env.exact_headers = 0;
    foreach (sc.rx.result[i]) begin
      amr_model_sf_result r = sc.rx.result[i];
      foreach (r.est[j])
        $display("model superframe %0d estimate %0d: eps_c %.3f, eps_hat %.3f, rejected%s", i, j,
                 r.est[j].eps_c, r.est[j].eps_hat, r.est[j].rejected ? r.est[j].reason : " no");
      if ((i == 0 || i == 2) && (r.est.size() == 0 || !r.est[0].rejected))
        env.sb.fail($sformatf(
                    "superframe %0d: the model accepts an estimate on the wrong branch", i));
    end
    env.play();
    env.drain();

    // The capture at the sync predicted after the last superframe, where
    // nothing is sent, may add a rejected estimate
    expect_count(env, EVENT_EST_REJECTED, "EST_REJECTED", 2, 3);
    foreach (amr_tb_timing_log::packets[i]) flagged += amr_tb_timing_log::packets[i].est_rejected;
    $display("packets with est_rejected %0d", flagged);
    if (flagged != sc.n_data)
      env.sb.fail($sformatf(
                  "%0d packets carry est_rejected, the %0d of the superframe taken on the wrong branch expected",
                  flagged,
                  sc.n_data
                  ));
  endtask

  // Twelve 16-QAM superframes of N_data 8 with a fault or an intact
  // superframe in turn, on impairments the caller has drawn
  static task recovery_faults(amr_tb_env env, amr_tb_scenario sc);
    amr_model_superframe sf[12];

    // 0: reference, 1: saturated T1, 2: intact
    sf[0] = sc.add_sf(MOD_QAM16);
    sf[1] = sc.add_sf(MOD_QAM16);
    sf[2] = sc.add_sf(MOD_QAM16);

    // 3: corrupted header, 4: intact
    sf[3] = sc.add_sf(MOD_QAM16, EXPECT_NONE, 1);
    sf[4] = sc.add_sf(MOD_QAM16);

    // 5: saturated CE, 6: intact
    sf[5] = sc.add_sf(MOD_QAM16);
    sf[6] = sc.add_sf(MOD_QAM16);

    // 7: arrives 100 samples late, as after a change of multipath timing
    sc.add_gap(100);
    sf[7] = sc.add_sf(MOD_QAM16);

    // 8: far end restarts after three data symbols, 9: its new preamble
    sf[8] = sc.add_sf(MOD_QAM16, EXPECT_ANY, 0, 3);
    sf[9] = sc.add_sf(MOD_QAM16);

    // 10: one-sample slip at data symbol 3, 11: intact
    sf[10] = sc.add_sf(MOD_QAM16);
    sf[11] = sc.add_sf(MOD_QAM16);

    // Faults at fixed positions
    sc.channel.burst_start = sf[1].sym[1].window_nominal(0) + 300;
    sc.channel.burst_len = 400;
    sc.channel.burst_gain = 8.0;
    sc.saturate(sf[5].sym[2].window_nominal(0) + 500, 64);
    sc.channel.slip_at = sf[10].data_symbol(3).start + 1000;
    sc.build();

    env.start(sc);

    // The far-end restart loses lock part way through superframe 8, whose
    // later data slots are never framed
    env.allow_cut_superframe();
    env.power_on_reset();
    env.configure();
    env.play();
    env.drain();
  endtask

  // Six 64-QAM superframes of N_data 10 with gain steps enabled, on
  // impairments the caller has drawn. rst_n cuts the second and a soft
  // reset the fourth, whose open packet must end truncated.
  static task resets_in_traffic(amr_tb_env env, amr_tb_scenario sc, bit close_loop = 0);
    amr_tb_packet cut_packet;

    sc.n_data = 10;
    for (int i = 0; i < 6; i++)
      void'(sc.add_sf(MOD_QAM64, (i == 1 || i == 3) ? EXPECT_ANY : EXPECT_ALL));
    sc.rx_cfg.fresh_sf = '{2, 4};
    sc.model_after_play = close_loop;
    sc.build();

    // With the loop closed, GAIN_HIGH at 0.6 and GAIN_LOW at 0.4 of the
    // signal's power keep a request open whenever steps are allowed. Each
    // step down is followed by one up, so the level stays within 6 dB.
    if (close_loop) begin
      real power = data_power(sc, 0);
      env.write_gain_levels = 1;
      env.gain_levels = (32'(int'(0.6 * power)) << 16) | 32'(int'(0.4 * power));
      $display("test: signal power figure %.1f, levels 0x%08h", power, env.gain_levels);
    end

    env.start(sc);
    if (close_loop) env.close_gain_loop();
    env.allow_cut_superframe();
    env.gain_steps = 1;
    env.power_on_reset();
    env.configure();
    env.play_in_background();
    env.rst_n_in_data(1);
    env.soft_reset_mid_packet(3, cut_packet);
    wait (!env.driver.playing);
    env.drain();
    env.check_truncated(cut_packet);
  endtask

  // Power figure of the data symbols of a superframe, from the codes before
  // any step, in units of 2,048 code^2
  static function real data_power(amr_tb_scenario sc, int sf_index);
    amr_model_superframe sf = sc.stream.sf[sf_index];
    longint              first = sf.data_symbol(0).start;
    longint              last = sf.start + sf.samples();
    real                 sum = 0.0;
    for (longint n = first; n < last; n++)
      sum += real'(sc.stream.adc_i[n]) ** 2 + real'(sc.stream.adc_q[n]) ** 2;
    return sum / real'(last - first) / 2048.0;
  endfunction

  // A far end that restarts after cut_after data symbols of the second of
  // four superframes, with its new sync first_gap to last_gap samples after
  // the cut in steps of a cycle. The cut superframe passes its header and
  // then loses its lock to the far-off sync, once.
  static task retime_after_cut(amr_tb_env env, int n_data, int modulation, int cut_after,
                               int first_gap, int last_gap);
    amr_tb_scenario sc = new(env.seed);
    int             gap;

    sc.n_data = n_data;
    sc.draw_impairments(35);
    gap = first_gap + LANES * sc.rng.range(0, (last_gap - first_gap) / LANES);
    sc.add_restart(modulation, cut_after, longint'(gap));
    $display("test: new superframe %0d samples after the cut", gap);
    sc.build();

    env.start(sc);
    env.allow_cut_superframe();
    env.power_on_reset();
    env.configure();
    play_counting_losses(env, 1);
    env.drain();
    framed_count(env);
  endtask

  // QPSK and 16-QAM superframes in turn at 16 dB SNR, which lies below the
  // drawn range
  static function void staged_stream(amr_tb_scenario sc, int n_data, int superframes);
    sc.n_data = n_data;
    if (!sc.imp.randomize() with {
          n_echo <= 1;
          irr_decidb >= 200;
          pn_linewidth_hz <= 100;
        })
      $fatal(1, "impairment constraints failed");

    sc.imp.snr_db = 16;
    sc.imp.apply(sc.channel);
    for (int i = 0; i < superframes; i++) void'(sc.add_sf((i % 2) ? MOD_QAM16 : MOD_QPSK));
  endfunction

  // Plays the stream and writes a staged register while data symbol 1 to 8
  // of superframe written_in arrives, the symbol chosen by the seed
  static task play_with_staged_write(amr_tb_env env, int written_in, logic [11:0] addr,
                                     logic [31:0] data, string written);
    int seed = $get_initial_random_seed();
    int written_at = 1 + 3 * (seed - 1) % 8;

    env.play_in_background();
    env.clock.wait_until(env.driver.cycle_of(
                         env.sc.stream.sf[written_in].data_symbol(written_at).start) + 100);
    env.apb.write(addr, data);
    $display("test: %s written at cycle %0d, in the slot of data symbol %0d of superframe %0d",
             written, env.clock.cycle, written_at, written_in);
    if (env.clock.cycle >= env.driver.cycle_of(env.sc.stream.sf[written_in+1].start))
      $fatal(1, "the write falls after the data slots of superframe %0d", written_in);
    wait (!env.driver.playing);
    env.drain();
  endtask

  // Superframe and model symbol of a kept packet that is unerased and whose
  // symbol the model delivers unerased after a passed header. Returns 0 for
  // any other packet. The first call sets first_seq.
  static function bit judged_symbol(amr_tb_env env, amr_tb_llr_packet p, ref int first_seq,
                                    output int sf, output amr_model_sym_result r);
    amr_model_sf_result res;

    if (first_seq < 0) first_seq = p.sf_seq;
    if (p.sym_erased || p.truncated) return 0;
    sf = sent_superframe(env, p, first_seq);
    if (sf < 0) return 0;
    res = env.sb.result_of(sf);
    if (!res.header_ok || p.data_index >= res.sym.size() || res.sym[p.data_index].erased)
      return 0;
    r = res.sym[p.data_index];
    return 1;
  endfunction

  // One superframe of n_data symbols at a drawn modulation, with offset and
  // image but no noise, echo or DC, so that the converter input is known
  // exactly
  static function amr_model_superframe noise_free_superframe(amr_tb_scenario sc, int n_data);
    sc.n_data = n_data;
    sc.imp.eps_milli = int'(sc.rng.range(0, 3000)) - 1500;
    sc.imp.psi_percent = int'(sc.rng.range(0, 180)) - 90;
    sc.imp.irr_decidb = 250;
    sc.imp.n_echo = 0;
    sc.imp.dc_re = 0;
    sc.imp.dc_im = 0;
    sc.imp.snr_db = 300;
    sc.imp.pn_linewidth_hz = 0;
    sc.imp.apply(sc.channel);
    return sc.add_sf(sc.rng.range(0, 5));
  endfunction

  // Largest value of a symbol's slots at unit gain: each rail at the
  // converter and, with corrected set, the magnitude after the corrector,
  // because its NCO turns every sample to any phase
  static function real symbol_peak(amr_model_channel ch, amr_model_symbol s, bit corrected);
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
      if (corrected && $sqrt(c_abs2(z)) > peak) peak = $sqrt(c_abs2(z));
    end
    return peak;
  endfunction

  // The largest data sample lands on code 2,046, one below the code that
  // marks a sample saturated
  localparam real EDGE_CODE = 2046.4;

  // Converter back-off that puts the largest data value at EDGE_CODE
  static function void data_peak_at(amr_tb_scenario sc, real data_peak);
    real gain = EDGE_CODE / data_peak;
    sc.channel.backoff_db = 20.0 * $log10(
        (amr_model_channel::ADC_MAX + 1.0) / (gain * $sqrt(N_ACTIVE / 2.0))
    );
  endfunction

  static task play_hard_checked(amr_tb_env env, amr_tb_scenario sc);
    env.start(sc);
    env.sb.hard_check = 1;
    env.power_on_reset();
    env.configure();
    env.play();
    env.drain();
  endtask

  static task one_header_passed(amr_tb_env env);
    logic [31:0] hdr_ok;
    logic [31:0] hdr_fail;
    env.apb.read(count_addr(EVENT_HDR_OK), hdr_ok);
    env.apb.read(count_addr(EVENT_HDR_FAIL), hdr_fail);
    if (hdr_ok != 1 || hdr_fail != 0)
      env.sb.fail($sformatf("%0d headers passed and %0d failed, expected 1 and 0", hdr_ok,
                            hdr_fail));
  endtask
endclass
