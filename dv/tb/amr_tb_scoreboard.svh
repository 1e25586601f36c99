// ============================================================================
// amr_tb_scoreboard.svh : delivered symbols against the reference model
// ============================================================================

class amr_tb_scoreboard;
  amr_tb_scenario sc;
  amr_tb_driver   driver;

  // Checks
  int             margin                   = 8;
  int             tol_abs                  = 4;
  int             tol_div                  = 4;
  bit             hard_check               = 0;
  bit             first_seq_check          = 1;
  int             n_data_max;
  longint         truncate_from            = -1;
  longint         truncate_to              = -1;

  // Matching state
  int             seq_to_sf[int];
  int             seq_of_sf[int];
  int             last_sf                  = -1;
  int             last_index               = -1;
  bit             power_on_epoch           = 1;
  bit             seq_strict               = 1;
  longint         reset_at            [$];
  int             epoch;
  int             delivered[int][int];
  longint         delivered_cycle[int][int];
  longint         whole_cycle[$];
  longint         truncated_cycle[$];
  int             truncated_count;
  int             whole_packets;
  int             count_base;

  // Superframes whose smoothing choice was tied and that follow the
  // model's other choice
  bit             other_choice[int];

  // Results
  int             errors;
  int             packets;
  string          cases               [$];

  function new(amr_tb_scenario sc);
    this.sc = sc;
  endfunction

  function void fail(string msg);
    errors++;
    if (cases.size() < 40) cases.push_back(msg);
    $error("scoreboard: %s", msg);
  endfunction

  // A reset restarts the local superframe count
  // Packets that started before the reset still belong to the old count
  function void note_reset(longint cycle);
    reset_at.push_back(cycle);
  endfunction

  function void enter_epoch(amr_tb_packet p);
    int e = 0;
    foreach (reset_at[i]) if (p.first_cycle > reset_at[i]) e = i + 1;
    if (e == epoch) return;
    epoch = e;
    seq_to_sf.delete();
    seq_of_sf.delete();
    power_on_epoch = 0;
  endfunction

  static function int beats_of(int modulation);
    int m = amr_model_seq::bits_of(modulation);
    return (N_DATA_TONE * m + LLRS_PER_BEAT - 1) / LLRS_PER_BEAT;
  endfunction

  // ==========================================================================
  // Packet form
  // ==========================================================================

  function bit check_form(amr_tb_packet p, string tag);
    axis_user_t u0 = p.info(0);
    int         nb = p.data.size();
    int m, total;
    bit ok = 1, cut = 0;

    if (u0.modulation > 5) begin
      fail($sformatf("%s: modulation code %0d", tag, u0.modulation));
      return 0;
    end
    m = amr_model_seq::bits_of(u0.modulation);
    total = N_DATA_TONE * m;
    if (nb != beats_of(u0.modulation)) begin
      fail($sformatf(
           "%s: %0d beats, %0d expected for modulation %0d",
           tag,
           nb,
           beats_of(
               u0.modulation
           ),
           u0.modulation
           ));
      ok = 0;
    end
    for (int b = 0; b < nb; b++) begin
      axis_user_t u = p.info(b);
      if (u.first != (b == 0)) begin
        fail($sformatf("%s: first bit %0d on beat %0d", tag, u.first, b));
        ok = 0;
      end
      if (u.reserved != 0)
        fail($sformatf("%s: reserved TUSER bits 0x%02h on beat %0d", tag, u.reserved, b));
      if (u.sf_seq != u0.sf_seq || u.data_index != u0.data_index || u.modulation != u0.modulation ||
          u.sym_erased != u0.sym_erased || u.est_rejected != u0.est_rejected) begin
        fail($sformatf("%s: symbol fields change on beat %0d", tag, b));
        ok = 0;
      end
      if (cut && !u.truncated) fail($sformatf("%s: truncated bit drops on beat %0d", tag, b));
      cut |= u.truncated;
      for (int i = 0; i < LLRS_PER_BEAT; i++) begin
        int j = b * LLRS_PER_BEAT + i;
        int v = p.llr(j);
        if (v == -32) fail($sformatf("%s: LLR %0d is -32", tag, j));
        if (p.erased(j) && v != 0) fail($sformatf("%s: erased LLR %0d carries %0d", tag, j, v));
        if (j >= total && (!p.erased(j) || v != 0))
          fail($sformatf("%s: padding LLR %0d not zero and erased", tag, j));
        if ((u0.sym_erased || cut) && j < total && !p.erased(j))
          fail($sformatf(
               "%s: LLR %0d of an erased or truncated symbol without its erasure bit", tag, j));
      end
    end
    return ok;
  endfunction

  // ==========================================================================
  // Which superframe a packet belongs to
  // ==========================================================================

  function real agreement(amr_tb_packet p, amr_model_sym_result r);
    int hit = 0, seen = 0;
    foreach (r.llr_q[j]) begin
      int v = p.llr(j);
      if (r.llr_q[j] >= -margin && r.llr_q[j] <= margin) continue;
      if (p.erased(j)) continue;
      seen++;
      if ((v > 0) == (r.llr_q[j] > 0) && v != 0) hit++;
    end
    return seen ? real'(hit) / seen : -1.0;
  endfunction

  function int identify(amr_tb_packet p);
    axis_user_t u = p.info(0);
    int         first = (last_sf < 0) ? 0 : last_sf;
    int         fallback = -1;
    if (seq_to_sf.exists(u.sf_seq)) return seq_to_sf[u.sf_seq];
    if (seq_to_sf.size() > 0) first = last_sf + 1;
    for (int i = first; i < sc.rx.result.size(); i++) begin
      amr_model_sf_result res = sc.rx.result[i];
      real                a;
      if (sc.stream.sf[i].modulation != u.modulation || u.data_index >= sc.stream.sf[i].n_data)
        continue;
      if (!res.header_ok || u.data_index >= res.sym.size()) begin
        if (fallback < 0) fallback = i;
        continue;
      end
      a = agreement(p, res.sym[u.data_index]);
      if (a < 0.0 && fallback < 0) fallback = i;
      if (a >= 0.8) return i;
    end
    return fallback;
  endfunction

  // ==========================================================================
  // One delivered packet
  // ==========================================================================

  function void check_packet(amr_tb_packet p);
    axis_user_t u = p.info(0);
    string tag = $sformatf(
        "packet %0d (sf_seq %0d, data_index %0d, cycles %0d to %0d)",
        packets,
        u.sf_seq,
        u.data_index,
        p.first_cycle,
        p.last_cycle
    );
    int sf;
    amr_model_sf_result res;
    amr_model_sym_result r;
    bit cut = 0;

    packets++;
    if (!check_form(p, tag)) return;
    foreach (p.user[b]) cut |= p.info(b).truncated;

    // Truncated packets close a soft reset and count as dropped
    if (!cut) begin
      whole_packets++;
      whole_cycle.push_back(p.first_cycle);
    end
    if (cut) begin
      truncated_count++;
      truncated_cycle.push_back(p.first_cycle);
      if (!(p.last_cycle >= truncate_from && p.first_cycle <= truncate_to))
        fail($sformatf("%s: truncated outside a soft reset", tag));
    end

    enter_epoch(p);
    sf = identify(p);
    if (sf < 0) begin
      fail($sformatf("%s: matches no superframe that was sent", tag));
      return;
    end
    // The count advances by one a superframe, or at least rises where the
    // design may schedule superframes of its own
    if (!seq_to_sf.exists(u.sf_seq)) begin
      foreach (seq_of_sf[i])
      if (seq_strict ? ((u.sf_seq - seq_of_sf[i]) & 8'hFF) != ((sf - i) & 8'hFF) :
          (sf > i) != (((u.sf_seq - seq_of_sf[i]) & 8'hFF) inside {[1 : 127]}))
        fail($sformatf(
             "%s: sf_seq %0d for superframe %0d, but superframe %0d had %0d",
             tag,
             u.sf_seq,
             sf,
             i,
             seq_of_sf[i]
             ));
      if (power_on_epoch && seq_to_sf.size() == 0 && first_seq_check)
        check_first_seq(u.sf_seq, sf, tag);
      seq_to_sf[u.sf_seq] = sf;
      seq_of_sf[sf] = u.sf_seq;
    end
    tag = {tag, $sformatf(" = superframe %0d symbol %0d", sf, u.data_index)};

    // Order and count
    if (sf < last_sf || (sf == last_sf && int'(u.data_index) <= last_index))
      fail($sformatf("%s: out of order after superframe %0d symbol %0d", tag, last_sf, last_index));
    last_sf = sf;
    last_index = u.data_index;
    if (!delivered.exists(sf) || !delivered[sf].exists(u.data_index))
      delivered[sf][u.data_index] = 0;
    delivered[sf][u.data_index]++;
    delivered_cycle[sf][u.data_index] = p.first_cycle;
    if (delivered[sf][u.data_index] > 1) fail($sformatf("%s: delivered twice", tag));
    if (sc.expect_sf[sf] == EXPECT_NONE) begin
      fail($sformatf("%s: superframe should deliver nothing", tag));
      return;
    end
    if (cut) return;

    // A header whose slip test lay within its band may pass in one run of
    // the model only. The design passed it, so the superframe follows the
    // run in which it passes.
    if (header_split(sf) && !other_choice.exists(sf)) begin
      other_choice[sf] = sc.rx_alt.result[sf].header_ok;
      $display(
          "scoreboard: superframe %0d follows the model's %s slip test of the header, tied at its bound",
          sf, other_choice[sf] ? "other" : "own");
    end

    // A superframe whose header only the design passed has no symbols in
    // the model, and the test judges its soft bits against the bits sent
    res = result_of(sf);
    if (!res.header_ok) return;
    // Slots after a far-end restart carry the new preamble and must leave
    // erased if they leave at all
    if (u.data_index >= res.sym.size()) begin
      if (sc.stream.sf[sf].cut_after < 0 || !u.sym_erased)
        fail($sformatf("%s: data_index beyond the symbols sent, not erased", tag));
      return;
    end
    r = res.sym[u.data_index];
    if (sc.rx_alt != null && (sc.rx.result[sf].choice_tied || sc.rx.result[sf].slip_tied))
      r = tied_symbol(p, sf, r);
    if (r.dont_care) return;

    // Flags
    if (u.modulation != res.modulation) fail($sformatf("%s: modulation %0d", tag, u.modulation));
    if (u.est_rejected != r.est_rejected)
      fail($sformatf("%s: est_rejected %0d, model %0d", tag, u.est_rejected, r.est_rejected));
    if (u.sym_erased != r.erased) begin
      fail($sformatf("%s: sym_erased %0d, model %0d", tag, u.sym_erased, r.erased));
      return;
    end
    if (r.erased) return;
    check_llrs(p, r, tag, hard_check || sc.hard[sf]);
  endfunction

  // Every superframe that the schedule creates takes the next count, whether
  // its header passes or not. Each frames at most N_data data slots, so the
  // slots framed before the first packet's header need at least that many
  // superframes ahead of it. Short of a false sync, a prediction where
  // nothing was sent or a re-timed sync, a superframe is created only on a
  // sync slot sent, which bounds the count from above.
  function void check_first_seq(int sf_seq, int sf, string tag);
    amr_model_superframe sent = sc.stream.sf[sf];
    longint              header = -1;
    int                  n_data;
    int                  framed;
    int                  low;
    int                  high = sf;

    n_data = amr_model_seq::framed_n_data(n_data_max);
    foreach (sent.sym[i]) if (sent.sym[i].kind == KIND_HDR) header = sent.sym[i].start;
    if (header < 0) $fatal(1, "superframe %0d has no header symbol", sf);
    framed = amr_tb_count_probe::framed_before(driver.cycle_of(sc.stream.rx_pos(header)));
    low = (framed + n_data - 1) / n_data;
    foreach (sc.stream.lone[k]) high += sc.stream.lone[k].start < sent.start;

    $display("scoreboard: first sf_seq %0d, bounds %0d to %0d, %0d data slots framed before it",
             sf_seq, low, high, framed);
    if (((sf_seq - low) & 8'hFF) > high - low)
      fail($sformatf(
           "%s: first sf_seq after the power-on reset is %0d, not %0d to %0d",
           tag,
           sf_seq,
           low,
           high
           ));
  endfunction

  // A superframe with a tied smoothing choice or slip test follows the run
  // of the model that its first deciding packet lies nearer to. A packet
  // decides when the runs erase it differently in a slip tie, or when it
  // lies nearer one run's soft bits. A packet as near to both decides
  // nothing, because saturated soft bits of a dense constellation can hide
  // the choice for several symbols.
  function amr_model_sym_result tied_symbol(amr_tb_packet p, int sf, amr_model_sym_result r);
    amr_model_sf_result  other = sc.rx_alt.result[sf];
    amr_model_sym_result q;
    int                  index = p.info(0).data_index;
    int                  near_own;
    int                  near_other;
    bit                  slip_tied = sc.rx.result[sf].slip_tied;
    if (other_choice.exists(sf))
      return (other_choice[sf] && index < other.sym.size()) ? other.sym[index] : r;
    if (!other.header_ok || index >= other.sym.size()) return r;
    q = other.sym[index];
    if (r.dont_care || q.dont_care) return r;
    if (slip_tied && r.erased != q.erased) begin
      other_choice[sf] = (p.info(0).sym_erased == q.erased);
      $display(
          "scoreboard: superframe %0d follows the model's %s slip test, tied at its bound, from symbol %0d",
          sf, other_choice[sf] ? "other" : "own", index);
      return other_choice[sf] ? q : r;
    end
    if (p.info(0).sym_erased || r.erased || q.erased) return r;
    near_own   = distance(p, r);
    near_other = distance(p, q);
    if (near_own == near_other) return r;
    other_choice[sf] = near_other < near_own;
    $display("scoreboard: superframe %0d follows the model's %s %s, tied at its bound", sf,
             other_choice[sf] ? "other" : "own",
             sc.rx.result[sf].choice_tied ? "smoothing choice" : "slip test");
    return other_choice[sf] ? q : r;
  endfunction

  // A superframe whose header passes in one run of the model only, because
  // of a slip test within its band
  function bit header_split(int sf);
    if (sc.rx_alt == null || sf >= sc.rx_alt.result.size() || !sc.rx.result[sf].slip_tied) return 0;
    return sc.rx.result[sf].acquired && sc.rx_alt.result[sf].acquired &&
        sc.rx.result[sf].header_ok != sc.rx_alt.result[sf].header_ok;
  endfunction

  // LLRs of a packet outside the tolerance of a model symbol
  function int distance(amr_tb_packet p, amr_model_sym_result r);
    int n = 0;
    foreach (r.llr_q[j]) begin
      int v = p.llr(j);
      int q = r.llr_q[j];
      if (p.erased(j) || j < r.llr_erased.size() && r.llr_erased[j]) continue;
      n += (v - q > tol_abs + ((q < 0) ? -q : q) / tol_div) ||
          (q - v > tol_abs + ((q < 0) ? -q : q) / tol_div);
    end
    return n;
  endfunction

  // Model results of a superframe, from the run whose smoothing choice it
  // follows
  function amr_model_sf_result result_of(int sf);
    if (other_choice.exists(sf) && other_choice[sf]) return sc.rx_alt.result[sf];
    return sc.rx.result[sf];
  endfunction

  // Signs where the model is confident, magnitudes within tolerance
  function void check_llrs(amr_tb_packet p, amr_model_sym_result r, string tag, bit hard);
    int n_erase = 0, n_sign = 0, n_mag = 0, n_bit = 0, n_near_dc = 0;
    string first_sign = "", first_mag = "", first_bit = "", first_near_dc = "";
    foreach (r.llr_q[j]) begin
      int v = p.llr(j);
      int q = r.llr_q[j];
      int tol = tol_abs + ((q < 0) ? -q : q) / tol_div;
      if (j < r.llr_erased.size() && r.llr_erased[j]) begin
        if (!p.erased(j) && n_near_dc++ == 0)
          first_near_dc = $sformatf("LLR %0d seen %0d", j, v);
        continue;
      end
      if (p.erased(j)) begin
        n_erase++;
        continue;
      end
      if ((q > margin || q < -margin) && ((v > 0) != (q > 0) || v == 0)) begin
        if (n_sign++ == 0) first_sign = $sformatf("LLR %0d model %0d seen %0d", j, q, v);
      end
      if (v - q > tol || q - v > tol) begin
        if (n_mag++ == 0)
          first_mag = $sformatf("LLR %0d model %0d (%.2f) seen %0d", j, q, r.llr[j], v);
      end
      // A zero LLR decides nothing, and it is a wrong decision only where
      // the model's own LLR is confident
      if (hard && (v != 0 && (v > 0) == r.bits[j] || v == 0 && (q > margin || q < -margin))) begin
        if (n_bit++ == 0) first_bit = $sformatf("LLR %0d sent bit %0d seen %0d", j, r.bits[j], v);
      end
    end
    if (n_erase) fail($sformatf("%s: %0d LLRs erased, none expected", tag, n_erase));
    if (n_near_dc)
      fail($sformatf(
           "%s: %0d LLRs near DC not erased, first %s", tag, n_near_dc, first_near_dc));
    if (n_sign)
      fail($sformatf(
           "%s: %0d confident LLR signs differ from the model, first %s", tag, n_sign, first_sign));
    if (n_mag)
      fail($sformatf("%s: %0d LLR magnitudes outside tolerance, first %s", tag, n_mag, first_mag));
    if (n_bit)
      fail($sformatf(
           "%s: %0d hard decisions differ from the sent bits, first %s", tag, n_bit, first_bit));
  endfunction

  // ==========================================================================
  // Accounting
  // ==========================================================================

  function int corrupt_headers();
    int n = 0;
    foreach (sc.stream.sf[i]) n += sc.stream.sf[i].corrupt_header;
    return n;
  endfunction

  // A split header that no packet has decided counts as the design took it
  function int headers_passed();
    int n = 0;
    foreach (sc.rx.result[i]) begin
      amr_model_sf_result res = result_of(i);
      if (header_split(i) && !other_choice.exists(i)) n += delivered.exists(i);
      else n += res.acquired && res.header_ok;
    end
    return n;
  endfunction

  function int complete_packets();
    return whole_packets;
  endfunction

  // Data slots of a superframe whose corrupt header fails, all of which
  // must be counted as dropped. A failed header whose verdict gives up the
  // lock before the next sync leaves the later data slots unframed, so
  // their number is not known here, and the next superframe is then
  // acquired from SEARCH.
  function int header_drops(int sf_index);
    amr_model_sf_result res;
    if (!sc.stream.sf[sf_index].corrupt_header) return 0;
    res = sc.rx.result[sf_index];
    if (!res.acquired || res.header_ok) return 0;
    if (res.lock_lost && (sf_index + 1 >= sc.rx.result.size() ||
                          sc.rx.result[sf_index+1].lock_first))
      return 0;
    return sc.stream.sf[sf_index].n_data;
  endfunction

  // Symbols that must have been counted as dropped: truncated packets, every
  // symbol of a superframe whose header fails and that is framed whole, and
  // symbols missing from a superframe where drops are allowed. A model that
  // runs after the stream has no results during it, which only the corrupt
  // headers need.
  function int expected_drops();
    int n = truncated_count;
    foreach (sc.stream.sf[i]) begin
      if (sc.stream.sf[i].corrupt_header && sc.rx == null)
        $fatal(1, "drops of a corrupt header needed before the model has run");
      n += header_drops(i);
      if (sc.may_drop[i])
        for (int d = 0; d < sc.stream.sf[i].n_data; d++)
        if (!delivered.exists(i) || !delivered[i].exists(d)) n++;
    end
    return n;
  endfunction

  // The same two figures as they stood at a cycle, formed after the stream
  // for a model that ran after it
  function int complete_packets_before(longint cycle);
    int n = 0;
    foreach (whole_cycle[k]) n += whole_cycle[k] < cycle;
    return n;
  endfunction

  function int expected_drops_before(longint cycle);
    int n = 0;
    foreach (truncated_cycle[k]) n += truncated_cycle[k] < cycle;
    foreach (sc.stream.sf[i]) begin
      n += header_drops(i);
      if (sc.may_drop[i])
        for (int d = 0; d < sc.stream.sf[i].n_data; d++)
        if (!delivered_cycle.exists(i) || !delivered_cycle[i].exists(d) || delivered_cycle[i][d] >= cycle)
          n++;
    end
    return n;
  endfunction

  // ==========================================================================
  // End of test
  // ==========================================================================

  function void final_check();
    foreach (sc.rx.result[i]) begin
      int n = 0, missing = 0, first_missing = -1;
      int n_data = sc.stream.sf[i].n_data;
      if (delivered.exists(i)) n = delivered[i].size();
      if (sc.expect_sf[i] == EXPECT_ALL && !sc.may_drop[i]) begin
        for (int d = 0; d < n_data; d++)
        if (!delivered.exists(i) || !delivered[i].exists(d)) begin
          if (first_missing < 0) first_missing = d;
          missing++;
        end
        if (missing)
          fail($sformatf(
               "superframe %0d: %0d of %0d data symbols not delivered, first missing %0d",
               i,
               missing,
               n_data,
               first_missing
               ));
      end
      $display("scoreboard: superframe %0d expect %s delivered %0d of %0d", i,
               sc.expect_sf[i].name(), n, n_data);
    end
    $display("scoreboard: %0d packets, %0d truncated, %0d errors", packets, truncated_count,
             errors);
  endfunction
endclass
