// ============================================================================
// ctrl_env.sv : frame-controller test environment and stand-ins
// ============================================================================

package ctrl_env_pkg;
  import amr_pkg::*;

  localparam int unsigned SLOT = 2304;
  localparam int unsigned DELAY = 1152;

  // ==========================================================================
  // Expected slot list from the superframe layout
  // ==========================================================================

  typedef struct {
    longint     p;
    slot_type_e slot_type;
    bit         midamble;
    bit         lower_half;
    int         data_index;
    bit         last_data;
  } slot_t;

  typedef struct {
    longint cycle;
    bit     lower_half;
    int     coarse;
    bit     acquire;
  } capture_t;

  typedef struct {
    longint     stamp;
    int         phase;
    slot_desc_t desc;
  } marker_t;

  // Slots of one superframe whose pair starts at sample e, and the next e
  function automatic longint superframe_slots(longint e, int n_data, ref slot_t slots[$]);
    int pos = 4;
    slots.push_back('{e, SLOT_PAIR, 0, 0, 0, 0});
    slots.push_back('{e + SLOT, SLOT_PAIR2, 0, 0, 0, 0});
    slots.push_back('{e + 2 * SLOT, SLOT_CE, 0, 0, 0, 0});
    slots.push_back('{e + 3 * SLOT, SLOT_HDR, 0, 0, 0, 0});
    for (int i = 0; i < n_data; i++) begin
      if (i > 0 && i % 64 == 0) begin
        bit lower = ((i / 64) % 2) == 1;
        slots.push_back('{e + pos * SLOT, SLOT_PAIR, 1, lower, i, 0});
        slots.push_back('{e + (pos + 1) * SLOT, SLOT_PAIR2, 1, lower, i, 0});
        pos += 2;
      end
      slots.push_back('{e + pos * SLOT, SLOT_DATA, 0, 0, i, i == n_data - 1});
      pos++;
    end
    return e + (pos + 1) * SLOT;
  endfunction

  function automatic longint floor_div8(longint x);
    return (x >= 0) ? x / 8 : -((-x + 7) / 8);
  endfunction

  // ==========================================================================
  // Header words and LLRs
  // ==========================================================================

  class header_source;
    bit scrambler[1064];

    function new();
      bit [14:0] state = 15'h6A1F;
      for (int d = 0; d < 1064; d++) begin
        bit b;
        b = state[14] ^ state[13];
        state = {state[13:0], b};
        scrambler[d] = b;
      end
    endfunction

    function bit [15:0] crc16(bit [47:0] info);
      bit [15:0] crc = 16'hFFFF;
      for (int i = 47; i >= 0; i--) begin
        bit fb;
        fb  = crc[15] ^ info[i];
        crc = {crc[14:0], 1'b0} ^ (fb ? 16'h1021 : 16'h0);
      end
      return crc;
    endfunction

    function bit [63:0] word(int n_data, int modulation, int seq, bit corrupt);
      bit [63:0] w = '0;
      w[63:54] = 10'(n_data - 1);
      w[53:51] = 3'(modulation);
      w[50:43] = 8'(seq);
      w[15:0]  = crc16(w[63:16]);
      if (corrupt) w[20] ^= 1'b1;
      return w;
    endfunction

    function logic [5:0] llr(bit [63:0] w, int d);
      int b = (d < 1024) ? w[63-(d%64)] : 0;
      int v = (1 - 2 * b) * (scrambler[d] ? -1 : 1);
      return 6'(12 * v);
    endfunction
  endclass

  // ==========================================================================
  // Stand-ins for the units around the controller
  // ==========================================================================

  // Far end, estimator and demapper jobs
  typedef struct {
    longint e;
    longint report_cycle;
    int     coarse;
  } sync_report_t;

  typedef struct {
    longint when;
    est_result_t result;
  } est_reply_t;

  typedef struct {
    longint when;
    bit [63:0] word;
    int seq;
  } hdr_job_t;

  typedef struct {
    longint when;
    slot_desc_t desc;
  } drop_job_t;

  typedef struct {
    longint cycle;
    hdr_verdict_t verdict;
  } verdict_seen_t;

  class ctrl_env;
    virtual ctrl_if vif;
    longint now;
    int errors;

    // Far end: detection reports to send
    sync_report_t sync_q[$];

    // Estimates: outcome of each capture in order, pass when empty
    bit reject_q[$];
    int eps_q[$];
    int last_pass_eps;
    int est_latency_min = 100;
    int est_latency_max = 900;
    est_reply_t est_reply_q[$];

    // Headers: corrupt flags in order, good when empty
    bit hdr_corrupt_q[$];
    bit hdr_enable = 1;
    int hdr_delay = 1800;
    hdr_job_t hdr_job_q[$];
    header_source hdr_src;

    // FFT window drops: one flag per CE or HDR marker in order, none when
    // empty, reported drop_delay cycles after the marker. A dropped HDR
    // window sends no header.
    bit drop_ce_q[$];
    bit drop_hdr_q[$];
    int drop_delay = 600;
    drop_job_t drop_job_q[$];
    slot_desc_t dropped[$];
    longint drop_cycles[$];
    verdict_seen_t verdicts[$];
    int win_drops, refresh_skips;

    // Observed outputs
    marker_t markers[$];
    capture_t captures[$];
    longint marker_issue_cycle[$];
    int arms, keeps, lock_losts, watchdogs, slips, hdr_oks, hdr_fails;
    bit [1:0] set_id = 0;

    function new(virtual ctrl_if vif);
      this.vif = vif;
      hdr_src  = new();
    endfunction

    function void add_drop(longint when, slot_desc_t desc);
      drop_job_t job;
      job.when = when;
      job.desc = desc;
      drop_job_q.push_back(job);
      drop_job_q.sort() with (item.when);
    endfunction

    function void add_sync(longint e, int latency, int coarse);
      sync_report_t r;
      r.e = e;
      r.report_cycle = floor_div8(e) + latency;
      r.coarse = coarse;
      sync_q.push_back(r);
    endfunction

    // Runs every cycle on the negative edge and sets the inputs
    task automatic drive();
      est_result_t res;
      vif.det_valid = 1'b0;
      vif.det_sync  = '0;
      if (sync_q.size() > 0 && sync_q[0].report_cycle == now) begin
        vif.det_valid       = 1'b1;
        vif.det_sync.cycle  = CYCLE_W'(sync_q[0].e >> 3);
        vif.det_sync.lane   = LANE_W'(sync_q[0].e & 7);
        vif.det_sync.coarse = COARSE_W'(sync_q[0].coarse);
        vif.det_sync.metric = 16'hBEEF;
        void'(sync_q.pop_front());
      end

      vif.est_valid  = 1'b0;
      vif.est_result = '0;
      if (est_reply_q.size() > 0 && est_reply_q[0].when == now) begin
        vif.est_valid  = 1'b1;
        vif.est_result = est_reply_q[0].result;
        void'(est_reply_q.pop_front());
      end

      vif.hdr_valid = 1'b0;
      vif.hdr       = '0;
      if (hdr_job_q.size() > 0 && now >= hdr_job_q[0].when) begin
        int beat = int'(now - hdr_job_q[0].when);
        vif.hdr_valid  = 1'b1;
        vif.hdr.index  = 11'(4 * beat);
        vif.hdr.first  = beat == 0;
        vif.hdr.last   = beat == 265;
        vif.hdr.sf_seq = SF_SEQ_W'(hdr_job_q[0].seq);
        for (int lane = 0; lane < 4; lane++) begin
          vif.hdr.llr[lane] = hdr_src.llr(hdr_job_q[0].word, 4 * beat + lane);
        end
        if (beat == 265) void'(hdr_job_q.pop_front());
      end

      vif.win_dropped = 1'b0;
      vif.drop_desc   = '0;
      if (drop_job_q.size() > 0 && now >= drop_job_q[0].when) begin
        vif.win_dropped = 1'b1;
        vif.drop_desc   = drop_job_q[0].desc;
        dropped.push_back(drop_job_q[0].desc);
        drop_cycles.push_back(now);
        void'(drop_job_q.pop_front());
      end
    endtask

    // Runs every cycle on the positive edge and records the outputs
    task automatic monitor();
      if (!vif.rst_n) return;
      if (vif.slot_start) begin
        marker_t m;
        m.stamp = vif.slot_cycle;
        m.phase = vif.slot_phase;
        m.desc  = vif.slot_desc;
        markers.push_back(m);
        marker_issue_cycle.push_back(now);
        if (vif.slot_desc.slot_type == SLOT_CE && drop_ce_q.size() > 0) begin
          if (drop_ce_q.pop_front()) add_drop(now + drop_delay, vif.slot_desc);
        end
        if (vif.slot_desc.slot_type == SLOT_HDR && drop_hdr_q.size() > 0) begin
          if (drop_hdr_q.pop_front()) add_drop(now + drop_delay, vif.slot_desc);
          else if (hdr_enable) begin
            hdr_job_t job;
            job.when = now + hdr_delay;
            job.seq = vif.slot_desc.sf_seq;
            job.word = hdr_src.word(
                vif.slot_desc.cfg_n_data,
                0,
                vif.slot_desc.sf_seq,
                hdr_corrupt_q.size() > 0 ? hdr_corrupt_q.pop_front() : 1'b0
            );
            hdr_job_q.push_back(job);
          end
        end else if (hdr_enable && vif.slot_desc.slot_type == SLOT_HDR) begin
          hdr_job_t job;
          bit corrupt = hdr_corrupt_q.size() > 0 ? hdr_corrupt_q.pop_front() : 1'b0;
          job.when = now + hdr_delay;
          job.seq  = vif.slot_desc.sf_seq;
          job.word = hdr_src.word(vif.slot_desc.cfg_n_data, 0, vif.slot_desc.sf_seq, corrupt);
          hdr_job_q.push_back(job);
        end
      end
      if (vif.est_start) begin
        capture_t c;
        est_reply_t r;
        bit reject = reject_q.size() > 0 ? reject_q.pop_front() : 1'b0;
        int eps = eps_q.size() > 0 ? eps_q.pop_front() : 1000;
        c.cycle      = now;
        c.lower_half = vif.est_lower_half;
        c.acquire    = vif.est_acquire;
        c.coarse     = vif.est_coarse;
        captures.push_back(c);
        r.when = now + 516 + $urandom_range(est_latency_min, est_latency_max);
        r.result = '0;
        r.result.set.c11 = 18'($urandom);
        r.result.set.c22 = 18'($urandom);
        r.result.set.nco_step = $urandom;
        r.result.eps_hat = EPS_W'(eps);
        r.result.reject.spread = reject;
        est_reply_q.push_back(r);
        est_reply_q.sort() with (item.when);
      end
      if (vif.corr_arm) begin
        arms++;
        if (vif.corr_keep) keeps++;
        else set_id++;
        if (vif.corr_set_id != set_id || vif.loop_clear != !vif.corr_keep) begin
          $error("arm with set id %0d and loop clear %0d, expected %0d and %0d", vif.corr_set_id,
                 vif.loop_clear, set_id, !vif.corr_keep);
          errors++;
        end
      end
      if (vif.ev_lock_lost) lock_losts++;
      if (vif.ev_watchdog) watchdogs++;
      if (vif.ev_slip) slips++;
      if (vif.ev_hdr_ok) hdr_oks++;
      if (vif.ev_hdr_fail) hdr_fails++;
      if (vif.ev_win_dropped) win_drops++;
      if (vif.ev_refresh_skipped) refresh_skips++;
      if (vif.verdict_valid) verdicts.push_back('{now, vif.verdict});
    endtask

    // Compares observed markers with the expected ones in order
    function void check_markers(marker_t expected[$], string label);
      if (expected.size() != markers.size()) begin
        $error("%s: %0d markers, expected %0d", label, markers.size(), expected.size());
        errors++;
      end
      // The slot count and the lock_first bit are checked by the timing tests.
      for (int i = 0; i < expected.size() && i < markers.size(); i++) begin
        expected[i].desc.slot_num   = markers[i].desc.slot_num;
        expected[i].desc.lock_first = markers[i].desc.lock_first;
        if (markers[i].stamp != (expected[i].stamp & 16'hFFFF)
            || markers[i].phase != expected[i].phase
            || markers[i].desc != expected[i].desc) begin
          $error("%s: marker %0d stamp %0d phase %0d desc %p, expected stamp %0d phase %0d desc %p",
                 label, i, markers[i].stamp, markers[i].phase, markers[i].desc,
                 expected[i].stamp & 16'hFFFF, expected[i].phase, expected[i].desc);
          errors++;
          break;
        end
      end
    endfunction

    function void check_captures(capture_t expected[$], string label);
      if (expected.size() != captures.size()) begin
        $error("%s: %0d captures, expected %0d", label, captures.size(), expected.size());
        errors++;
      end
      for (int i = 0; i < expected.size() && i < captures.size(); i++) begin
        if (captures[i] != expected[i]) begin
          $error(
              "%s: capture %0d at %0d lower %0d coarse %0d acquire %0d, expected %0d %0d %0d %0d",
              label, i, captures[i].cycle, captures[i].lower_half, captures[i].coarse,
              captures[i].acquire, expected[i].cycle, expected[i].lower_half, expected[i].coarse,
              expected[i].acquire);
          errors++;
        end
      end
    endfunction
  endclass

  // Markers and captures that the layout predicts for a list of slots
  function automatic void expected_for(slot_t slots[$], int backoff, int sf_seq, int n_data,
                                       bit [5:0] mod_mask, ref marker_t markers[$]);
    foreach (slots[i]) begin
      marker_t m;
      longint  start = slots[i].p - backoff;
      m.stamp             = floor_div8(start);
      m.phase             = int'(start - 8 * floor_div8(start));
      m.desc              = '0;
      m.desc.sf_seq       = SF_SEQ_W'(sf_seq);
      m.desc.slot_type    = slots[i].slot_type;
      m.desc.midamble     = slots[i].midamble;
      m.desc.lower_half   = slots[i].lower_half;
      m.desc.data_index   = DATA_IDX_W'(slots[i].data_index);
      m.desc.last_data    = slots[i].last_data;
      m.desc.cfg_n_data   = N_DATA_W'(n_data);
      m.desc.cfg_mod_mask = mod_mask;
      m.desc.backoff      = 8'(backoff);
      markers.push_back(m);
    end
  endfunction

endpackage
