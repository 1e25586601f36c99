// ============================================================================
// tb.sv : equalizer timing loop and slip erasure against the specification
// ============================================================================

`timescale 1ns / 1ps

module tb;
  import amr_pkg::*;
  import amr_seq_pkg::*;
  import amr_eq_tb_pkg::*;

  localparam int unsigned WATCHDOG = 400000;
  localparam real H_AMP = 8192.0;
  localparam real GAIN = 67108864.0 / (67108864.0 + 65536.0);

  // Channel stream of every tone: |H|^2 = 2^26, sigma_n^2 = 2^16, no
  // smoothing, so v = 2 sigma_n^2 and the estimate's share is one half. A
  // pilot's predicted error is v |H|^2 / (|H|^2 + sigma_n^2)^2 and its
  // MMSE bias (sigma_n^2 / (|H|^2 + sigma_n^2))^2.
  localparam real TONE_WEIGHT = 512.0;
  localparam real ESTIMATE_SHARE = 0.5;
  localparam real PILOT_PREDICTED = 2.0 * 65536.0 * 67108864.0 / (67108864.0 + 65536.0) ** 2;
  localparam real PILOT_BIAS = (65536.0 / (67108864.0 + 65536.0)) ** 2;

  logic                   clk;
  logic                   rst_n;
  cfg_eq_t                cfg;
  logic                   ch_eq_valid;
  ch_beat_t               ch_eq_beat;
  logic                   ch_eq_status_valid;
  ch_status_t             ch_eq_status;
  logic                   ctrl_eq_loop_clear;
  logic                   eq_dmp_valid;
  eq_beat_t               eq_dmp_beat;
  logic                   eq_corr_delta_valid;
  logic       [NCO_W-1:0] eq_corr_delta;
  logic                   eq_ctrl_valid;
  eq_status_t             eq_ctrl_status;
  timing_t                eq_timing;

  logic                   eq_ch_ce_lost;

  amr_equalizer u_eq (
      .clk                (clk),
      .rst_n              (rst_n),
      .sf_cfg             ({SF_CFGS{cfg}}),
      .ch_eq_valid        (ch_eq_valid),
      .ch_eq_beat         (ch_eq_beat),
      .ch_eq_guard        (amr_ch_guard_pkg::GUARD_NONE),
      .ch_eq_status_valid (ch_eq_status_valid),
      .ch_eq_status       (ch_eq_status),
      .ctrl_eq_loop_clear (ctrl_eq_loop_clear),
      .eq_dmp_valid       (eq_dmp_valid),
      .eq_dmp_beat        (eq_dmp_beat),
      .eq_corr_delta_valid(eq_corr_delta_valid),
      .eq_corr_delta      (eq_corr_delta),
      .eq_ctrl_valid      (eq_ctrl_valid),
      .eq_ctrl_status     (eq_ctrl_status),
      .eq_ch_ce_lost      (eq_ch_ce_lost),
      .eq_timing          (eq_timing)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int          order      [1120];
  int unsigned errors = 0;

  function automatic void fail(string text);
    errors++;
    if (errors < 30) $error("%s", text);
  endfunction

  // ==========================================================================
  // Far end and window schedule
  // ==========================================================================

  // Timing of the far end's symbols in samples, on an absolute slot count.
  // The window position follows it with the schedule's 5/8 hysteresis, and a
  // slip is a jump of the far end that the window follows two symbols later.
  real         far_rate = 0.0;
  real         far_base = 0.0;
  real         far_jump = 0.0;
  int          window = 0;
  int          window_ce = 0;
  real         timing_ce = 0.0;
  int          epoch = 0;
  int          move_pending = 0;
  int          move_delay = 0;
  int          moves_up = 0;
  int          moves_down = 0;
  int unsigned slot_abs = 0;
  int unsigned sf_seq = 0;
  bit          lock_first = 1'b1;

  function automatic real far_timing(int unsigned slot);
    return far_base + far_rate * slot + far_jump;
  endfunction

  function automatic void schedule_slot(int unsigned slot);
    real t = far_timing(slot);
    if (move_pending != 0) begin
      if (move_delay == 0) begin
        window += move_pending;
        epoch = (epoch + 1) % 4;
        move_pending = 0;
      end else begin
        move_delay--;
      end
    end else if (t - window > 0.625) begin
      window++;
      moves_up++;
    end else if (t - window < -0.625) begin
      window--;
      moves_down++;
    end
  endfunction

  // ==========================================================================
  // Reference loop, from the specification's equations
  // ==========================================================================

  // Loop state in the specification's formats: tau in 2^-16 samples, r in
  // 2^-22 samples a slot
  longint ref_tau = 0;
  longint ref_rate = 0;
  int     ref_slot = 0;
  int     ref_sf = -1;
  bit     ref_slip_seen = 0;
  int     ref_slip_sf = 0;
  int     ref_slip_epoch = 0;

  typedef struct {
    bit     publish;
    int     sf;
    int     slot;
    longint tau;
    longint rate;
  } timing_expect_t;

  typedef struct {
    slot_desc_t desc;
    bit         erase;
    int         slip;
    bit         is_short;
    cplx_r      y[DATA_TONES];
    cplx_r      x[DATA_TONES];
    real        weight[DATA_TONES];
    real        divisor[DATA_TONES];
  } symbol_expect_t;

  timing_expect_t timing_queue  [$];
  int             straddles = 0;
  symbol_expect_t status_queue  [$];
  symbol_expect_t output_queue  [$];

  function automatic void ref_ch_slip(int slip, slot_desc_t desc);
    timing_expect_t t;
    ref_slip_seen  = 1'b1;
    ref_slip_sf    = desc.sf_seq;
    ref_slip_epoch = desc.epoch;
    if (cfg.timing_enable) ref_tau += longint'(slip) * 65536;
    t.publish = 1'b1;
    t.sf      = ref_sf;
    t.slot    = ref_slot;
    t.tau     = ref_tau;
    t.rate    = ref_rate;
    if (cfg.timing_enable) timing_queue.push_back(t);
  endfunction

  // y: the equalized tones in active-tone order, as sent. Fills the
  // expected status, output and loop publication of the symbol.
  function automatic void ref_symbol(slot_desc_t desc, cplx_r y[1120], bit h_bad[1120]);
    symbol_expect_t e;
    timing_expect_t t;
    longint         tau_p;
    longint         distance;
    real            ramp;
    cplx_r          z                       [56];
    bit             ok                      [56];
    cplx_r          s = '{0.0, 0.0};
    cplx_r          s_moved = '{0.0, 0.0};
    cplx_r          slope_sum = '{0.0, 0.0};
    real            power = 0.0;
    real            a_sum = 0.0;
    real            b_sum = 0.0;
    int             n = 0;
    real            theta;
    real            evm;
    real            slope;
    real            fine;
    longint         fine22;
    bit             epoch_erase;
    bit             straddle;
    bit             update;
    longint         tau_used;
    longint         published;
    real            factor;

    // CE event at the first symbol of a superframe
    if (int'(desc.sf_seq) != ref_sf) begin
      int ce_slot;
      if (desc.slot_type == SLOT_HDR) ce_slot = desc.slot_num - 1;
      else ce_slot = desc.slot_num - 2 - desc.data_index - 2 * (desc.data_index / 64);
      ref_sf   = desc.sf_seq;
      ref_tau  = 0;
      ref_slot = ce_slot & 255;
      if (desc.lock_first || !cfg.timing_enable) ref_rate = 0;
    end

    // Prediction
    distance = (int'(desc.slot_num) - ref_slot) & 255;
    tau_p = ref_tau + longint'($floor((real'(ref_rate * distance) + 32.0) / 64.0));
    if (!cfg.timing_enable) tau_p = 0;
    ramp = real'(tau_p) / 65536.0 - $signed(desc.win_offset);
    if (!cfg.timing_enable) ramp = 0.0;

    // Pilots with the known sign and the predicted ramp removed
    for (int p = 0; p < 56; p++) begin
      int a = order[p];
      int k = k_of_active(a);
      z[p]  = cmul(cscale(y[a], pilot_value(p)), cexpj(2.0 * PI * k * ramp / N_FFT));
      ok[p] = !h_bad[a] && !desc.erase;
      if (ok[p]) begin
        s = cadd(s, z[p]);
        power += cabs2(z[p]);
        n++;
      end
      if (p > 0 && ok[p] && ok[p-1]) slope_sum = cadd(slope_sum, cmul(z[p], cconj(z[p-1])));
    end
    for (int i = 0; i < 28; i++) begin
      int    pos = 28 + i;
      int    neg = 27 - i;
      int    k = 10 + 20 * i;
      cplx_r pair;
      if (ok[pos] && ok[neg]) begin
        pair = cmul(z[pos], cconj(z[neg]));
        a_sum += k * pair.im;
        b_sum += real'(k) * k * pair.re;
      end
    end

    e.is_short = (n < cfg.min_pilots) || (n == 0);
    theta = e.is_short ? 0.0 : $atan2(s.im, s.re);
    evm = (n > 0) ? (power - 2.0 * $sqrt(cabs2(s)) + n) / n : 0.0;
    slope = $atan2(slope_sum.im, slope_sum.re) / (2.0 * PI) * 65536.0;
    fine = (b_sum > 0.0) ? -(N_FFT / (4.0 * PI)) * a_sum / b_sum : 0.0;
    if (fine > 1.0) fine = 1.0;
    if (fine < -1.0) fine = -1.0;
    fine22 = longint'($floor(fine * 4194304.0 + 0.5));

    epoch_erase = ref_slip_seen && desc.sf_seq == ref_slip_sf && desc.epoch == ref_slip_epoch;
    e.slip = 0;
    if (!e.is_short && !epoch_erase && slope < -320.0) e.slip = 1;
    if (!e.is_short && !epoch_erase && slope > 320.0) e.slip = -1;

    // A slope past the bound is a slip only when the pilots turned by the
    // whole sample sum to more than they do as they are. Otherwise the
    // symbol is erased as a straddling window and holds the loop.
    straddle = 1'b0;
    if (e.slip != 0) begin
      for (int p = 0; p < 56; p++) begin
        int k = k_of_active(order[p]);
        if (ok[p]) s_moved = cadd(s_moved, cmul(z[p], cexpj(2.0 * PI * k * e.slip / N_FFT)));
      end
      straddle = cabs2(s_moved) <= cabs2(s);
      if (straddle) begin
        e.slip = 0;
        straddles++;
      end
    end
    e.erase = desc.erase || e.is_short || (!e.is_short && evm * 65536.0 > cfg.evm_erase) ||
        epoch_erase || e.slip != 0 || straddle;
    if (e.slip != 0) begin
      ref_slip_seen  = 1'b1;
      ref_slip_sf    = desc.sf_seq;
      ref_slip_epoch = desc.epoch;
    end else if (!epoch_erase) begin
      ref_slip_seen = 1'b0;
    end

    // Update
    update   = !e.erase || e.slip != 0;
    tau_used = tau_p;
    if (update) begin
      if (e.slip != 0) begin
        ref_tau   = tau_p + longint'(e.slip) * 65536;
        published = ref_tau;
      end else begin
        ref_tau   = tau_p + longint'(floor_div(fine22, 64 << cfg.timing_kt));
        ref_rate  = ref_rate + longint'(floor_div(fine22, 1 << cfg.timing_kr));
        published = tau_p + longint'(floor_div(fine22, 64));
      end
      if (!cfg.timing_enable) begin
        ref_tau  = 0;
        ref_rate = 0;
      end
      ref_slot  = desc.slot_num;
      tau_used  = ref_tau;
      t.publish = 1'b1;
      t.sf      = desc.sf_seq;
      t.slot    = desc.slot_num;
      t.tau     = published;
      t.rate    = ref_rate;
      if (cfg.timing_enable) timing_queue.push_back(t);
    end

    // Noise factor of a data symbol from its pilot error less the pilots'
    // bias, against the pilots' predicted error
    factor = 1.0;
    if (desc.slot_type == SLOT_DATA && !e.erase && n > 0) begin
      factor = (power - 2.0 * $sqrt(cabs2(s)) + n - n * PILOT_BIAS) / (n * PILOT_PREDICTED);
      if (factor < 1.0) factor = 1.0;
    end

    // Data tones, and their soft-bit weight with the leakage of the rate
    // after this symbol's update
    ramp = cfg.timing_enable ? real'(tau_used) / 65536.0 - $signed(desc.win_offset) : 0.0;
    for (int j = 0; j < DATA_TONES; j++) begin
      int  a = order[56+j];
      int  k = k_of_active(a);
      real q;
      real point;
      real leak;
      e.y[j] = cmul(y[a], cexpj(2.0 * PI * k * ramp / N_FFT - theta));
      q = cabs2(e.y[j]);
      if (q < 1.0) q = 1.0;
      point = TONE_WEIGHT / (1.0 + ESTIMATE_SHARE * (q - 1.0) + (factor - 1.0) * 2.875);
      leak = (2.0 * PI * k * (real'(ref_rate) / 4194304.0) / 2304.0) ** 2 / 12.0;
      e.divisor[j] = 1.0 + (1.0 + q) * leak * point;
      e.weight[j] = point / e.divisor[j];
    end
    e.desc = desc;
    status_queue.push_back(e);
    output_queue.push_back(e);
  endfunction

  // ==========================================================================
  // Driver
  // ==========================================================================

  real pilot_sigma = 0.0;
  int  gap_cycles = 8;

  // Beats are queued by the sequence and driven on the falling edge, so
  // that every simulator samples them alike.
  typedef struct {
    bit       valid;
    ch_beat_t beat;
  } drive_t;

  drive_t drive_queue[$];

  function automatic void idle(int cycles);
    drive_t d;
    d.valid = 1'b0;
    d.beat  = '0;
    for (int i = 0; i < cycles; i++) drive_queue.push_back(d);
  endfunction

  always @(negedge clk) begin
    if (drive_queue.size() != 0) begin
      automatic drive_t d = drive_queue.pop_front();
      ch_eq_valid = d.valid;
      ch_eq_beat  = d.beat;
    end else begin
      ch_eq_valid = 1'b0;
    end
  end

  // One header or data symbol at slot_abs: pilots carry the far end's ramp
  // against the window, a common phase and noise. Data tones are noiseless.
  // A straddle step adds a phase ramp of that many radians per pilot to
  // each half of the pilots, which passes the slip bound while neither the
  // predicted nor the moved ramp fits it.
  task automatic send_symbol(slot_type_e slot_type, int data_index, bit erase = 1'b0,
                             int bad_pilots = 0, real extra_sigma = 0.0, real straddle_step = 0.0);
    slot_desc_t         desc = '0;
    cplx_r              y                                                [1120];
    logic signed [15:0] y_re                                             [1120];
    logic signed [15:0] y_im                                             [1120];
    bit                 h_bad                                            [1120];
    cplx_r              sent                                             [1120];
    real                tau_true;
    real                phase = ($urandom_range(0, 1000) / 1000.0 - 0.5);
    real                level = 1.0 / $sqrt(2.0);

    schedule_slot(slot_abs);
    tau_true        = far_timing(slot_abs) - timing_ce;

    desc.sf_seq     = 8'(sf_seq);
    desc.slot_type  = slot_type;
    desc.data_index = 10'(data_index);
    desc.erase      = erase;
    desc.slot_num   = 8'(slot_abs);
    desc.win_offset = 8'(window - window_ce);
    desc.epoch      = 2'(epoch);
    desc.lock_first = lock_first;

    for (int a = 0; a < 1120; a++) h_bad[a] = 1'b0;
    for (int b = 0; b < bad_pilots; b++) h_bad[order[$urandom_range(0, 55)]] = 1'b1;

    for (int a = 0; a < 1120; a++) begin
      int    k = k_of_active(a);
      cplx_r x;
      cplx_r v;
      if (is_pilot(k)) begin
        int p = 0;
        while (order[p] != a) p++;
        x = '{pilot_value(p), 0.0};
      end else begin
        x = '{($urandom_range(0, 1) ? level : -level), ($urandom_range(0, 1) ? level : -level)};
      end
      sent[a] = x;
      v = cmul(x, cexpj(-2.0 * PI * k * (tau_true - (window - window_ce)) / N_FFT + phase));
      v = cscale(v, H_AMP);
      if (is_pilot(k)) begin
        int p = 0;
        while (order[p] != a) p++;
        v = cmul(v, cexpj(straddle_step * (p % 28)));
        v.re += (pilot_sigma + extra_sigma) * H_AMP * gauss();
        v.im += (pilot_sigma + extra_sigma) * H_AMP * gauss();
      end
      y_re[a] = quant(v.re);
      y_im[a] = quant(v.im);
      y[a] = '{real'(y_re[a]) / H_AMP * GAIN, real'(y_im[a]) / H_AMP * GAIN};
    end

    ref_symbol(desc, y, h_bad);
    for (int j = 0; j < DATA_TONES; j++) begin
      int a = order[56+j];
      output_queue[output_queue.size()-1].x[j] = cscale(sent[a], GAIN);
    end

    for (int b = 0; b < TONE_BEATS; b++) begin
      drive_t d;
      d.valid                = 1'b1;
      d.beat                 = '0;
      d.beat.tones.first     = (b == 0);
      d.beat.tones.last      = (b == TONE_BEATS - 1);
      d.beat.tones.info.desc = desc;
      d.beat.noise_var       = {5'd6, 11'd1024};
      for (int l = 0; l < 4; l++) begin
        int a = order[4*b+l];
        int k = k_of_active(a);
        d.beat.tones.tone[l].re = y_re[a];
        d.beat.tones.tone[l].im = y_im[a];
        d.beat.tones.k[l]       = TONE_IDX_W'(k);
        d.beat.tones.pilot[l]   = is_pilot(k);
        d.beat.h[l].re          = 16'(int'(H_AMP));
        d.beat.h[l].im          = '0;
        d.beat.h_bad[l]         = h_bad[a];
      end
      drive_queue.push_back(d);
    end
    idle(gap_cycles);
    slot_abs++;
  endtask

  // Superframe: sync, pair, CE, header, then data with a midamble after
  // every 64 data symbols. The CE window sets the reference.
  task automatic start_superframe();
    slot_abs += 3;
    schedule_slot(slot_abs);
    window_ce = window;
    timing_ce = far_timing(slot_abs);
    slot_abs++;
  endtask

  task automatic midamble_gap(int data_index);
    if (data_index > 0 && data_index % 64 == 0) begin
      schedule_slot(slot_abs);
      slot_abs += 2;
      idle(2 * SLOT_CYCLES);
    end
  endtask

  // ==========================================================================
  // Monitors
  // ==========================================================================

  real worst_tau = 0.0;
  real worst_rate = 0.0;
  int  timing_checks = 0;
  real tau_tolerance = 1.0e-3;
  real rate_tolerance = 1.0e-4;

  always @(posedge clk) begin
    if (rst_n && eq_timing.valid) begin
      if (timing_queue.size() == 0) begin
        fail("loop state published with none expected");
      end else begin
        automatic timing_expect_t t = timing_queue.pop_front();
        automatic real d_tau = $signed(eq_timing.tau) / 65536.0 - t.tau / 65536.0;
        automatic real d_rate = $signed(eq_timing.rate) / 4194304.0 - t.rate / 4194304.0;
        if (d_tau < 0.0) d_tau = -d_tau;
        if (d_rate < 0.0) d_rate = -d_rate;
        if (d_tau > worst_tau) worst_tau = d_tau;
        if (d_rate > worst_rate) worst_rate = d_rate;
        if (d_tau > tau_tolerance || d_rate > rate_tolerance || eq_timing.slot_num != 8'(t.slot) ||
            eq_timing.sf_seq != 8'(t.sf)) begin
          fail($sformatf(
               "loop state sf %0d slot %0d tau %f rate %f, expected sf %0d slot %0d tau %f rate %f",
               eq_timing.sf_seq,
               eq_timing.slot_num,
               $signed(
                   eq_timing.tau
               ) / 65536.0,
               $signed(
                   eq_timing.rate
               ) / 4194304.0,
               t.sf,
               t.slot,
               t.tau / 65536.0,
               t.rate / 4194304.0
               ));
        end
        timing_checks++;
      end
    end
  end

  int slips_seen = 0;
  bit zero_delta_expected = 1'b0;

  always @(posedge clk) begin
    if (rst_n && eq_corr_delta_valid && zero_delta_expected) begin
      if (eq_corr_delta != '0)
        fail($sformatf("loop delta %0d after a clear", $signed(eq_corr_delta)));
      zero_delta_expected = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && eq_ctrl_valid) begin
      if (status_queue.size() == 0) begin
        fail("status with none expected");
      end else begin
        automatic symbol_expect_t e = status_queue.pop_front();
        if (eq_ctrl_status.slip != 2'(e.slip)) begin
          fail($sformatf(
               "sf %0d slot %0d: slip %0d, expected %0d",
               e.desc.sf_seq,
               e.desc.slot_num,
               $signed(
                   eq_ctrl_status.slip
               ),
               e.slip
               ));
        end
        if (eq_ctrl_status.pilots_short != e.is_short) begin
          fail($sformatf(
               "sf %0d slot %0d: pilots_short %0b",
               e.desc.sf_seq,
               e.desc.slot_num,
               eq_ctrl_status.pilots_short
               ));
        end
        if (eq_ctrl_status.slip != '0) slips_seen++;
      end
    end
  end

  // SNR field, (16 + m) x 2^(e - 18), against the reference weight. The
  // design rounds sigma^2 up only, and the cuts lower the weight by at
  // most 14 % for a tone of unit power.
  real lowest_weight = 2.0;
  real highest_weight = 0.0;
  real leak_largest = 0.0;
  int  weights_checked = 0;

  function automatic void check_weight(symbol_expect_t e, int j, logic [SNR_W-1:0] field);
    real seen = (16.0 + field[3:0]) * (2.0 ** ($signed({1'b0, field[8:4]}) - 18));
    real ratio = seen / e.weight[j];
    if (ratio < lowest_weight) lowest_weight = ratio;
    if (ratio > highest_weight) highest_weight = ratio;
    if (e.divisor[j] > leak_largest) leak_largest = e.divisor[j];
    weights_checked++;
    if (ratio < 0.86 || ratio > 1.0) begin
      fail($sformatf(
           "sf %0d slot %0d tone %0d: weight %f, expected %f",
           e.desc.sf_seq,
           e.desc.slot_num,
           j,
           seen,
           e.weight[j]
           ));
    end
  endfunction

  // Data tones against the reference, and the residual phase against what
  // was sent once the loop has settled
  int  out_beat = 0;
  int  symbols_out = 0;
  int  erased_out = 0;
  real worst_tone = 0.0;
  real worst_residual = 0.0;
  bit  measure_residual = 1'b0;
  real residual_power = 0.0;
  int  residual_count = 0;

  always @(posedge clk) begin
    if (rst_n && eq_dmp_valid) begin
      if (output_queue.size() == 0) begin
        fail("output beat with none expected");
      end else begin
        automatic symbol_expect_t e = output_queue[0];
        if (eq_dmp_beat.desc.slot_num != e.desc.slot_num) fail("output symbol out of order");
        if (eq_dmp_beat.sym_erase != e.erase) begin
          fail($sformatf(
               "sf %0d slot %0d: erase %0b, expected %0b",
               e.desc.sf_seq,
               e.desc.slot_num,
               eq_dmp_beat.sym_erase,
               e.erase
               ));
        end
        if (!e.erase) begin
          for (int l = 0; l < 4; l++) begin
            automatic int j = 4 * out_beat + l;
            automatic
            cplx_r
            seen = '{eq_dmp_beat.tone[l].re / 8192.0, eq_dmp_beat.tone[l].im / 8192.0};
            automatic real diff = $sqrt(cabs2('{seen.re - e.y[j].re, seen.im - e.y[j].im}));
            if (diff > worst_tone) worst_tone = diff;
            check_weight(e, j, eq_dmp_beat.snr[l]);
            if (measure_residual) begin
              automatic cplx_r r = cmul(seen, cconj(e.x[j]));
              automatic real   phase = $atan2(r.im, r.re);
              if (phase < 0.0) phase = -phase;
              if (phase > worst_residual) worst_residual = phase;
              residual_power += phase * phase;
              residual_count++;
              if (phase > 0.03) begin
                fail($sformatf(
                     "sf %0d slot %0d tone %0d: residual phase %f rad",
                     e.desc.sf_seq,
                     e.desc.slot_num,
                     j,
                     phase
                     ));
              end
            end
            if (diff > 4.0e-3 + 0.012 * $sqrt(cabs2(e.y[j]))) begin
              fail($sformatf(
                   "sf %0d slot %0d tone %0d: (%f, %f), expected (%f, %f)",
                   e.desc.sf_seq,
                   e.desc.slot_num,
                   j,
                   seen.re,
                   seen.im,
                   e.y[j].re,
                   e.y[j].im
                   ));
            end
          end
        end
        if (eq_dmp_beat.last) begin
          void'(output_queue.pop_front());
          symbols_out++;
          if (e.erase) erased_out++;
          out_beat = 0;
        end else begin
          out_beat++;
        end
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  task automatic wait_idle();
    while (drive_queue.size() != 0 || output_queue.size() != 0 || status_queue.size() != 0)
      @(posedge clk);
    repeat (40) @(posedge clk);
  endtask

  task automatic run_superframe(int n_data, int slip_at = -1, int ch_slip_at = -1);
    start_superframe();
    send_symbol(SLOT_HDR, 0);
    for (int j = 0; j < n_data; j++) begin
      if (j == ch_slip_at) begin
        slot_desc_t pair = '0;
        // A slip in the midamble before this symbol, reported by the channel
        // estimator for the pair
        wait_idle();
        far_jump += 1.0;
        pair.sf_seq = 8'(sf_seq);
        pair.slot_type = SLOT_PAIR;
        pair.slot_num = 8'(slot_abs);
        pair.epoch = 2'(epoch);
        ref_ch_slip(1, pair);
        @(negedge clk);
        ch_eq_status_valid = 1'b1;
        ch_eq_status = '{desc: pair, slip: 2'sd1};
        @(negedge clk);
        ch_eq_status_valid = 1'b0;
        move_pending = 1;
        move_delay = 2;
      end
      if (j == slip_at) begin
        far_jump += 1.0;
        move_pending = 1;
        move_delay   = 2;
      end
      midamble_gap(j);
      send_symbol(SLOT_DATA, j);
    end
    sf_seq++;
    lock_first = 1'b0;
  endtask

  initial begin
    rst_n              = 1'b1;
    ch_eq_valid        = 1'b0;
    ch_eq_beat         = '0;
    ch_eq_status_valid = 1'b0;
    ch_eq_status       = '0;
    ctrl_eq_loop_clear = 1'b0;
    cfg                = '0;
    cfg.smooth_enable  = 1'b1;
    cfg.min_pilots     = 6'd40;
    cfg.evm_erase      = 16'h2000;
    cfg.evm_loss       = 16'h4000;
    cfg.loop_kp        = 5'd15;
    cfg.loop_ki        = 5'd20;
    cfg.timing_enable  = 1'b1;
    cfg.timing_kt      = 4'd1;
    cfg.timing_kr      = 4'd4;
    symbol_order(order);
    pilot_sigma = 0.02;
    far_base = ($urandom_range(0, 1000) / 1000.0 - 0.5) * 0.8;
    #0.2 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // Fast far-end clock, a long superframe with midambles and moves
    far_rate = -0.046;
    run_superframe(140);
    wait_idle();
    $display("eq_timing: drift -0.046, %0d symbols, worst tau %.2e, rate %.2e", symbols_out,
             worst_tau, worst_rate);

    // The next superframe keeps the rate, and its data tones are within
    // 1024-QAM's phase tolerance
    gap_cycles = 0;
    measure_residual = 1'b1;
    run_superframe(70);
    wait_idle();
    measure_residual = 1'b0;

    // Slow far-end clock after a new acquisition
    lock_first = 1'b1;
    far_rate = 0.046;
    gap_cycles = 8;
    run_superframe(100);
    wait_idle();
    $display("eq_timing: drift +0.046, %0d symbols, worst tau %.2e, rate %.2e", symbols_out,
             worst_tau, worst_rate);

    // Holds: descriptor erase and too few pilots, then pilot EVM over the
    // threshold
    start_superframe();
    send_symbol(SLOT_HDR, 0);
    for (int j = 0; j < 12; j++) begin
      case (j % 3)
        1: send_symbol(SLOT_DATA, j, 1'b1);
        2: send_symbol(SLOT_DATA, j, 1'b0, 48);
        default: send_symbol(SLOT_DATA, j);
      endcase
    end
    wait_idle();
    cfg.evm_erase = 16'd10;
    for (int j = 12; j < 16; j++) send_symbol(SLOT_DATA, j);
    wait_idle();
    cfg.evm_erase = 16'h2000;
    for (int j = 16; j < 20; j++) send_symbol(SLOT_DATA, j);
    wait_idle();

    // A loop clear drops the held delta, so the erased data symbol after it
    // sends zero
    @(negedge clk);
    ctrl_eq_loop_clear = 1'b1;
    @(negedge clk);
    ctrl_eq_loop_clear  = 1'b0;
    zero_delta_expected = 1'b1;
    send_symbol(SLOT_DATA, 20, 1'b1);
    sf_seq++;
    wait_idle();
    if (zero_delta_expected) fail("no loop delta after the clear");
    $display("eq_timing: holds checked");

    // A slip found in the pilots, and one reported for a midamble pair
    run_superframe(90, 20, 70);
    wait_idle();
    if (slips_seen == 0) fail("no slip found in the pilots");

    // A slip with the EVM erasure at its maximum: only the epoch rule erases
    cfg.evm_erase = 16'hFFFF;
    run_superframe(30, 10);
    wait_idle();
    cfg.evm_erase = 16'h2000;
    $display("eq_timing: slips checked, %0d found", slips_seen);

    // Straddling windows of both slope signs, with the EVM erasure at its
    // default and at its maximum, erased without a slip and the loop held
    start_superframe();
    send_symbol(SLOT_HDR, 0);
    for (int j = 0; j < 8; j++) begin
      if (j == 4) begin
        wait_idle();
        cfg.evm_erase = 16'hFFFF;
      end
      send_symbol(SLOT_DATA, j, 1'b0, 0, 0.0, (j % 2 == 0) ? 0.058 : -0.058);
      send_symbol(SLOT_DATA, j + 8);
    end
    sf_seq++;
    wait_idle();
    cfg.evm_erase = 16'h2000;
    if (straddles != 8) fail($sformatf("%0d windows straddle, expected 8", straddles));
    $display("eq_timing: straddling windows checked");

    // A superframe whose first symbol to arrive is data symbol 70, so the
    // CE slot is found from a data symbol's index
    start_superframe();
    slot_abs += 1 + 70 + 2;
    for (int j = 70; j < 80; j++) send_symbol(SLOT_DATA, j);
    sf_seq++;
    wait_idle();

    // Loop off: zero state and no ramp
    cfg.timing_enable = 1'b0;
    run_superframe(8);
    wait_idle();

    if (timing_queue.size() != 0) fail($sformatf("%0d loop updates missing", timing_queue.size()));
    $display("eq_timing: %0d symbols, %0d erased, %0d loop states checked", symbols_out,
             erased_out, timing_checks);
    $display("eq_timing: worst tau difference %.2e samples, rate %.2e samples a slot", worst_tau,
             worst_rate);
    $display("eq_timing: worst tone error %.2e", worst_tone);
    $display(
        "eq_timing: %0d weights checked, %.4f to %.4f of the reference, largest leakage divisor %.3f",
        weights_checked, lowest_weight, highest_weight, leak_largest);
    if (weights_checked == 0) fail("no weight checked");
    $display("eq_timing: residual phase of settled data tones %.2e rad RMS, %.2e rad worst",
             $sqrt(residual_power / (residual_count + 1.0e-30)), worst_residual);
    if (residual_count == 0) fail("no residual phase measured");
    $display("eq_timing: %0d window moves up, %0d down", moves_up, moves_down);
    if (moves_up == 0 || moves_down == 0) fail("the window did not move both ways");
    if (errors == 0) $display("TEST PASSED");
    else $error("eq_timing: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
