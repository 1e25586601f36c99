// ============================================================================
// tb.sv : amr_corrector against a double-precision model
// ============================================================================

module tb;
  import amr_pkg::*;

  localparam int unsigned SUPERFRAMES = 14;
  localparam int unsigned WATCHDOG = 80000;
  localparam real TWO_PI = 6.283185307179586;
  localparam real ACCURACY_MIN_DB = 60.0;
  localparam real PHASE_STEP = TWO_PI / 4096.0;
  localparam int unsigned DELTA_HOLD = 576;

  // ==========================================================================
  // Harness
  // ==========================================================================

  logic                   clk;
  logic                   rst_n;
  logic                   dly_corr_valid;
  slot_beat_t             dly_corr_beat;
  logic                   ctrl_corr_arm;
  logic                   ctrl_corr_keep;
  coef_set_t              ctrl_corr_set;
  logic       [      1:0] ctrl_corr_set_id;
  logic                   eq_corr_delta_valid;
  logic       [NCO_W-1:0] eq_corr_delta;
  logic                   corr_align_valid;
  slot_beat_t             corr_align_beat;

  amr_corrector u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .dly_corr_valid     (dly_corr_valid),
      .dly_corr_beat      (dly_corr_beat),
      .ctrl_corr_arm      (ctrl_corr_arm),
      .ctrl_corr_keep     (ctrl_corr_keep),
      .ctrl_corr_set      (ctrl_corr_set),
      .ctrl_corr_set_id   (ctrl_corr_set_id),
      .eq_corr_delta_valid(eq_corr_delta_valid),
      .eq_corr_delta      (eq_corr_delta),
      .corr_align_valid   (corr_align_valid),
      .corr_align_beat    (corr_align_beat)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Stimulus classes
  // ==========================================================================

  class coef_item;
    rand int        c11;
    rand int        c12;
    rand int        c21;
    rand int        c22;
    rand bit [31:0] step;
    rand bit        keep;
    rand bit        wide;
    rand bit [ 1:0] id;

    constraint c_large {
      wide dist {
        0 := 7,
        1 := 1
      };
    }
    constraint c_keep {
      keep dist {
        0 := 3,
        1 := 1
      };
    }
    constraint c_diag {
      if (wide) {
        c11 inside {[-131072 : 131071]};
        c22 inside {[-131072 : 131071]};
      } else {
        c11 inside {[11469 : 21299]};
        c22 inside {[11469 : 21299]};
      }
    }
    constraint c_cross {
      c12 inside {[-4915 : 4915]};
      c21 inside {[-4915 : 4915]};
    }

    function coef_set_t to_set();
      coef_set_t set;
      set.c11 = COEF_W'(c11);
      set.c12 = COEF_W'(c12);
      set.c21 = COEF_W'(c21);
      set.c22 = COEF_W'(c22);
      set.nco_step = step;
      return set;
    endfunction
  endclass

  class superframe_plan;
    rand int unsigned data_symbols;
    rand int unsigned midamble_every;
    slot_type_e       slots          [$];

    constraint c_size {
      data_symbols inside {[2 : 7]};
      midamble_every inside {[1 : 3]};
    }

    function void post_randomize();
      slots.delete();
      slots = '{SLOT_SYNC, SLOT_PAIR, SLOT_PAIR2, SLOT_CE, SLOT_HDR};
      for (int unsigned d = 0; d < data_symbols; d++) begin
        if (d != 0 && d % midamble_every == 0) begin
          slots.push_back(SLOT_PAIR);
          slots.push_back(SLOT_PAIR2);
        end
        slots.push_back(SLOT_DATA);
      end
    endfunction
  endclass

  // ==========================================================================
  // Model
  // ==========================================================================

  typedef struct {
    real        ideal_re[LANES];
    real        ideal_im[LANES];
    bit         sat[LANES];
    bit         sat_open[LANES];
    bit         unc[LANES];
    bit         exact;
    bit         slot_start;
    slot_desc_t desc;
  } expect_t;

  class corr_model;
    // Active set
    longint             c11,                 c12, c21, c22;
    bit          [31:0] step_abs;
    bit          [31:0] step_delta;
    bit          [ 1:0] coef_id;
    bit                 rejected;
    bit                 changed;
    // Requests waiting for their boundary
    bit                 set_pending;
    bit                 set_keep;
    coef_set_t          set;
    bit          [ 1:0] set_id;
    bit                 delta_pending;
    bit          [31:0] delta;
    // Cycles left in which a delta is dropped after a new set
    int unsigned        hold;
    // Phase of the next sample
    bit          [31:0] phi;
    expect_t            queue           [$];
    // Events seen
    int unsigned        sets_taken;
    int unsigned        keeps_taken;
    int unsigned        deltas_taken;
    int unsigned        deltas_held;
    int unsigned        pair_arms_taken;
    int unsigned        matrix_sats;
    bit                 armed_in_pair;

    function void restart();
      c11 = 16384;
      c12 = 0;
      c21 = 0;
      c22 = 16384;
      step_abs = 0;
      step_delta = 0;
      coef_id = 0;
      rejected = 0;
      changed = 0;
      set_pending = 0;
      delta_pending = 0;
      hold = 0;
      phi = 0;
      armed_in_pair = 0;
      queue.delete();
    endfunction

    // Round half up, drop the fraction, clip to 16 bits
    function automatic longint scale(longint value, int frac, output bit clipped);
      longint v;
      v = (value + (longint'(1) <<< (frac - 1))) >>> frac;
      clipped = v > 32767 || v < -32768;
      if (v > 32767) v = 32767;
      if (v < -32768) v = -32768;
      return v;
    endfunction

    function void boundary(slot_type_e kind);
      if (set_pending && kind != SLOT_PAIR && kind != SLOT_PAIR2) begin
        if (set_keep) begin
          rejected = 1;
          keeps_taken++;
        end else begin
          c11 = set.c11;
          c12 = set.c12;
          c21 = set.c21;
          c22 = set.c22;
          step_abs = set.nco_step;
          step_delta = 0;
          coef_id = set_id;
          rejected = 0;
          delta_pending = 0;
          hold = DELTA_HOLD;
          changed = 1;
          sets_taken++;
          if (armed_in_pair) pair_arms_taken++;
        end
        set_pending   = 0;
        armed_in_pair = 0;
      end
      if (kind == SLOT_DATA && delta_pending) begin
        step_delta = delta;
        delta_pending = 0;
        changed = 1;
        deltas_taken++;
      end
    endfunction

    function void input_beat(slot_beat_t beat);
      expect_t        e;
      bit      [31:0] step;
      if (beat.slot_start) boundary(beat.desc.slot_type);
      step = step_abs + step_delta;
      e.exact = !changed;
      e.slot_start = beat.slot_start;
      e.desc = beat.desc;
      e.desc.coef_id = coef_id;
      e.desc.est_rejected = rejected;
      for (int unsigned l = 0; l < LANES; l++) begin
        longint re_in, im_in, re_c, im_c;
        bit clip_re, clip_im;
        real theta, yr, yi;
        real table_theta, table_re, table_im;
        bit [31:0] table_phase;
        re_in = beat.beat.sample[l].re;
        im_in = beat.beat.sample[l].im;
        re_c  = scale(c11 * re_in + c12 * im_in, 14, clip_re);
        im_c  = scale(c21 * re_in + c22 * im_in, 14, clip_im);
        if (clip_re || clip_im) matrix_sats++;
        theta = TWO_PI * real'(phi + l * step) / 4294967296.0;
        yr = real'(re_c) * $cos(theta) - real'(im_c) * $sin(theta);
        yi = real'(re_c) * $sin(theta) + real'(im_c) * $cos(theta);
        e.ideal_re[l] = yr;
        e.ideal_im[l] = yi;
        e.unc[l] = beat.beat.unc[l];
        e.sat[l] = beat.beat.sat[l] || clip_re || clip_im;
        // Within reach of the output range the rotation may or may not clip.
        // The reach is judged at the phase that addresses the NCO table, the
        // lane phase rounded to 12 bits, because the phase error alone can
        // move a rail by more than the margin.
        table_phase = phi + l * step + 32'h0008_0000;
        table_theta = TWO_PI * real'(table_phase >> 20) / 4096.0;
        table_re = real'(re_c) * $cos(table_theta) - real'(im_c) * $sin(table_theta);
        table_im = real'(re_c) * $sin(table_theta) + real'(im_c) * $cos(table_theta);
        e.sat_open[l] = !e.sat[l] && (table_re > 32760.0 || table_re < -32760.0 ||
                                      table_im > 32760.0 || table_im < -32760.0);
      end
      phi = phi + 8 * step;
      queue.push_back(e);
    endfunction

    function void requests(bit arm, bit keep, coef_set_t new_set, bit [1:0] id, bit delta_valid,
                           bit [31:0] new_delta, bit in_pair);
      if (arm) begin
        set_pending = 1;
        set_keep = keep;
        set = new_set;
        set_id = id;
        armed_in_pair = in_pair;
      end
      if (delta_valid && hold != 0) begin
        deltas_held++;
      end else if (delta_valid) begin
        delta_pending = 1;
        delta = new_delta;
      end
      if (hold != 0) hold--;
    endfunction
  endclass

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  corr_model   model = new();
  int unsigned errors;
  int unsigned beats_checked;
  int unsigned exact_beats;
  int unsigned starts_checked;
  real         error_power;
  real         signal_power;
  real         worst_excess;

  always @(posedge clk) begin
    if (rst_n && corr_align_valid) begin
      expect_t e;
      if (model.queue.size() == 0) begin
        $error("output beat with nothing expected");
        errors++;
      end else begin
        e = model.queue.pop_front();
        beats_checked++;
        if (e.exact) exact_beats++;
        for (int unsigned l = 0; l < LANES; l++) begin
          real got_re, got_im, err_re, err_im, bound, excess;
          got_re = real'(corr_align_beat.beat.sample[l].re);
          got_im = real'(corr_align_beat.beat.sample[l].im);
          err_re = got_re - e.ideal_re[l];
          err_im = got_im - e.ideal_im[l];
          if (e.exact && (got_re != e.ideal_re[l] || got_im != e.ideal_im[l])) begin
            if (errors < 20)
              $error(
                  "lane %0d not transparent: %0d %0d, expected %0f %0f",
                  l,
                  got_re,
                  got_im,
                  e.ideal_re[l],
                  e.ideal_im[l]
              );
            errors++;
          end
          if (!e.sat[l] && !e.sat_open[l]) begin
            error_power += err_re * err_re + err_im * err_im;
            signal_power += e.ideal_re[l] * e.ideal_re[l] + e.ideal_im[l] * e.ideal_im[l];
            bound = $sqrt(e.ideal_re[l] * e.ideal_re[l] + e.ideal_im[l] * e.ideal_im[l]) *
                PHASE_STEP * 0.55 + 2.0;
            excess = $sqrt(err_re * err_re + err_im * err_im) - bound;
            if (excess > worst_excess) worst_excess = excess;
            if (excess > 0.0) begin
              if (errors < 20)
                $error(
                    "lane %0d: got %0d %0d, expected %0f %0f",
                    l,
                    got_re,
                    got_im,
                    e.ideal_re[l],
                    e.ideal_im[l]
                );
              errors++;
            end
          end
          if (!e.sat_open[l] && corr_align_beat.beat.sat[l] !== e.sat[l]) begin
            if (errors < 20)
              $error("lane %0d: sat %b, expected %b", l, corr_align_beat.beat.sat[l], e.sat[l]);
            errors++;
          end
          if (corr_align_beat.beat.unc[l] !== e.unc[l]) begin
            $error("lane %0d: unc %b, expected %b", l, corr_align_beat.beat.unc[l], e.unc[l]);
            errors++;
          end
        end
        if (corr_align_beat.slot_start !== e.slot_start) begin
          $error("slot start %b, expected %b", corr_align_beat.slot_start, e.slot_start);
          errors++;
        end else if (e.slot_start) begin
          starts_checked++;
          if (corr_align_beat.desc !== e.desc) begin
            $error("descriptor %h, expected %h", corr_align_beat.desc, e.desc);
            errors++;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Driver
  // ==========================================================================

  coef_item       coefs = new();
  superframe_plan plan = new();
  int unsigned    same_cycle_arms;
  bit             in_pair;

  task automatic drive_beat(slot_type_e kind, bit start, bit force_arm);
    slot_beat_t        beat;
    bit                arm;
    bit                delta_valid;
    bit         [31:0] delta;
    beat = '0;
    for (int unsigned l = 0; l < LANES; l++) begin
      beat.beat.sample[l].re = SAMPLE_W'(int'($urandom % 18001) - 9000);
      beat.beat.sample[l].im = SAMPLE_W'(int'($urandom % 18001) - 9000);
      beat.beat.sat[l] = ($urandom % 64) == 0;
      beat.beat.unc[l] = ($urandom % 64) == 0;
    end
    beat.slot_start = start;
    beat.desc.slot_type = kind;
    beat.desc.sf_seq = SF_SEQ_W'($urandom);
    beat.desc.data_index = DATA_IDX_W'($urandom);
    beat.desc.coef_id = 2'($urandom);
    beat.desc.est_rejected = 1'($urandom);

    arm = force_arm || ($urandom % 350) == 0;
    if (arm && !coefs.randomize()) $fatal(1, "randomize failed");
    delta_valid = ($urandom % 260) == 0;
    delta = ($urandom % 2) ? $urandom : 32'(int'($urandom % 200001) - 100000);

    // Rare gaps, never on a slot start
    dly_corr_valid <= start || ($urandom % 500) != 0;
    dly_corr_beat <= beat;
    ctrl_corr_arm <= arm;
    ctrl_corr_keep <= arm ? coefs.keep : 1'bx;
    ctrl_corr_set <= arm ? coefs.to_set() : 'x;
    ctrl_corr_set_id <= arm ? coefs.id : 'x;
    eq_corr_delta_valid <= delta_valid;
    eq_corr_delta <= delta_valid ? delta : 'x;
    @(posedge clk);
    if (rst_n) begin
      if (start && force_arm && model.set_pending) same_cycle_arms++;
      if (dly_corr_valid) model.input_beat(beat);
      model.requests(arm, coefs.keep, coefs.to_set(), coefs.id, delta_valid, delta, in_pair);
    end
  endtask

  task automatic run_superframe(bit with_reset);
    if (!plan.randomize()) $fatal(1, "randomize failed");
    foreach (plan.slots[s]) begin
      slot_type_e  kind = plan.slots[s];
      int unsigned arm_at;
      bit          same_cycle;
      bit          after_reset;
      in_pair = kind == SLOT_PAIR || kind == SLOT_PAIR2;
      // A set armed inside the pair must wait for the slot after it
      arm_at = in_pair ? 1 + $urandom % 280 : 1000;
      same_cycle = !in_pair && model.set_pending && ($urandom % 3) == 0;
      after_reset = 0;
      for (int unsigned c = 0; c < SLOT_CYCLES; c++) begin
        if (with_reset && s == 4 && c == 100) begin
          rst_n <= 1'b0;
          dly_corr_valid <= 1'b0;
          ctrl_corr_arm <= 1'b0;
          eq_corr_delta_valid <= 1'b0;
          repeat (2) @(posedge clk);
          rst_n <= 1'b1;
          model.restart();
          after_reset = 1;
        end
        // The first beat after a reset carries an arm
        drive_beat(kind, c == 0, (c == arm_at) || (c == 0 && same_cycle) || after_reset);
        after_reset = 0;
      end
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    real accuracy_db;
    errors = 0;
    error_power = 0.0;
    signal_power = 0.0;
    worst_excess = -1.0e9;
    rst_n = 1'b0;
    dly_corr_valid = 1'b0;
    dly_corr_beat = '0;
    ctrl_corr_arm = 1'b0;
    ctrl_corr_keep = 1'b0;
    ctrl_corr_set = '0;
    ctrl_corr_set_id = '0;
    eq_corr_delta_valid = 1'b0;
    eq_corr_delta = '0;
    model.restart();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned f = 0; f < SUPERFRAMES; f++) begin
      run_superframe(f == SUPERFRAMES / 2);
    end
    dly_corr_valid <= 1'b0;
    ctrl_corr_arm <= 1'b0;
    eq_corr_delta_valid <= 1'b0;
    repeat (12) @(posedge clk);

    accuracy_db = 10.0 * $log10(signal_power / error_power);
    $display("checked %0d beats (%0d bit-exact) and %0d slot starts", beats_checked, exact_beats,
             starts_checked);
    $display("sets %0d, keeps %0d, deltas %0d, sets armed in a pair %0d, same-cycle arms %0d",
             model.sets_taken, model.keeps_taken, model.deltas_taken, model.pair_arms_taken,
             same_cycle_arms);
    $display("deltas dropped after a new set %0d", model.deltas_held);
    $display("matrix saturations %0d, worst excess over bound %0.3f LSB", model.matrix_sats,
             worst_excess);
    $display("NCO accuracy %0.2f dB (limit %0.1f dB)", accuracy_db, ACCURACY_MIN_DB);
    if (model.queue.size() != 0) begin
      $error("%0d beats never left", model.queue.size());
      errors++;
    end
    if (accuracy_db < ACCURACY_MIN_DB) begin
      $error("NCO accuracy below the limit");
      errors++;
    end
    if (model.sets_taken < 5 || model.keeps_taken < 1 || model.deltas_taken < 3 ||
        model.pair_arms_taken < 3 || model.matrix_sats == 0 || exact_beats < 100 ||
        model.deltas_held < 3) begin
      $error("a swap case was not exercised");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
