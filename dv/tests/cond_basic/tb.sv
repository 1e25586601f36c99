// ============================================================================
// tb.sv : input conditioning against a model, with the gain-step handshake
// ============================================================================

`timescale 1ns / 1ps

interface cond_tb_if
  import amr_pkg::*;
(
    input logic clk
);
  logic                                   rst_n;
  cfg_cond_t                              cfg;
  logic         [   LANES-1:0][ADC_W-1:0] adc_i;
  logic         [   LANES-1:0][ADC_W-1:0] adc_q;
  logic         [   LANES-1:0]            ovr;
  logic                                   freeze;
  logic                                   sync_valid;
  logic signed  [COARSE_W-1:0]            coarse;
  logic                                   allow;
  logic                                   armed;
  logic                                   req;
  logic                                   down;
  logic                                   ack;
  logic                                   valid;
  sample_beat_t                           beat;
  logic         [   LANES-1:0]            sat_events;
  logic                                   step_event;
endinterface

package cond_tb_pkg;
  import amr_pkg::*;

  localparam real PI = 3.14159265358979323846;
  localparam int LATENCY = 5;
  localparam int SYNC_TONES = 70;
  localparam int SYNC_SEG = 256;
  localparam int SYNC_SLOT_SAMPLES = 2304;
  localparam int WINDOW_BEATS = 224;
  localparam int WINDOW_FIRST = 293;
  localparam int WINDOW_LAST = 70;
  localparam int FIT_DELAY = 16;
  localparam int FIT_LOW = 80;
  localparam int FIT_HIGH = 1968;

  function automatic real rand_unit();
    return ($urandom() + 0.5) / 4294967296.0;
  endfunction

  function automatic real rand_gauss();
    return $sqrt(-2.0 * $ln(rand_unit())) * $cos(2.0 * PI * rand_unit());
  endfunction

  function automatic real abs_real(real x);
    return (x < 0.0) ? -x : x;
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // One input beat with the settings that act on it
  typedef struct {
    int i[LANES];
    int q[LANES];
    bit ovr[LANES];
    bit dc_update;
    bit dc_report;
    bit dc_load;
    int code;
    bit dc_enable;
    int dc_shift;
    int gain;
    int comp;
    int land;
    bit scale_dc;
    int scale_dir;
    bit dc_keep;
  } cond_in_t;

  // DC estimate in output units (code x 16), exact real arithmetic
  class cond_model;
    real dc_re;
    real dc_im;
    real load_tol;
    real mean_re;
    real mean_im;
    int sum_re[$];
    int sum_im[$];

    function new();
      reset();
    endfunction

    function void reset();
      dc_re = 0.0;
      dc_im = 0.0;
      sum_re.delete();
      sum_im.delete();
    endfunction

    static function int round_half_up(real value);
      return int'($floor(value + 0.5));
    endfunction

    // Expected output of one lane rail and its gain saturation. The step
    // compensation 2^comp is applied before the one rounding.
    static function void gain_stage(real value, int gain, int comp, output int out, output bit sat);
      real scaled = value * gain / 256.0 * (2.0 ** comp);
      out = round_half_up(scaled);
      sat = 0;
      if (out > 32767) begin
        out = 32767;
        sat = 1;
      end
      if (out < -32768) begin
        out = -32768;
        sat = 1;
      end
    endfunction

    // Sync-slot estimate from the window of the report: the plain mean, or
    // the fit of section 5.1 of the specification with the cosines rounded
    // to 2^-15, in output units
    function void sync_estimate(int first, int code, output real est_re, output real est_im);
      real p_re[7];
      real p_im[7];
      real c[4];
      real s0_re = 0.0;
      real s0_im = 0.0;
      real sc_re;
      real sc_im;
      real c1 = 1.0;
      real c2 = 1.0;
      real d;
      int mag = (code < 0) ? -code : code;
      for (int p = 0; p < 7; p++) begin
        p_re[p] = 0.0;
        p_im[p] = 0.0;
        for (int b = 0; b < WINDOW_BEATS / 7; b++) begin
          p_re[p] += sum_re[first+32*p+b];
          p_im[p] += sum_im[first+32*p+b];
        end
        s0_re += p_re[p];
        s0_im += p_im[p];
      end
      mean_re = 16.0 * s0_re / (WINDOW_BEATS * LANES);
      mean_im = 16.0 * s0_im / (WINDOW_BEATS * LANES);
      if (mag < FIT_LOW || mag > FIT_HIGH) begin
        est_re   = mean_re;
        est_im   = mean_im;
        load_tol = 0.001;
        return;
      end
      sc_re = p_re[3];
      sc_im = p_im[3];
      for (int q = 1; q <= 3; q++) begin
        c[q] = $floor($cos(q * PI * code / 1024.0) * 32768.0 + 0.5) / 32768.0;
        c1 += 2.0 * c[q];
        c2 += 2.0 * c[q] * c[q];
        sc_re += c[q] * (p_re[3+q] + p_re[3-q]);
        sc_im += c[q] * (p_im[3+q] + p_im[3-q]);
      end
      d        = 7.0 * c2 - c1 * c1;
      est_re   = 16.0 * (c2 * s0_re - c1 * sc_re) / (256.0 * d);
      est_im   = 16.0 * (c2 * s0_im - c1 * sc_im) / (256.0 * d);
      est_re   = (est_re > 32752.0) ? 32752.0 : (est_re < -32768.0) ? -32768.0 : est_re;
      est_im   = (est_im > 32752.0) ? 32752.0 : (est_im < -32768.0) ? -32768.0 : est_im;
      load_tol = 1.0 / 1024.0 + $sqrt(est_re * est_re + est_im * est_im) / 32768.0;
    endfunction

    // The beat is corrected with the estimate formed before it, then the
    // estimate takes the beat's lane mean. A report skips that update, and
    // 16 edges later the estimate of the report's window is loaded in place
    // of the update. A report before the window has filled is ignored. When
    // the next beat is the first after a step, the estimate is scaled
    // instead, and a report in the keep time loads nothing.
    function void step(cond_in_t in, output real re_in[LANES], output real im_in[LANES]);
      real mean_re = 0.0;
      real mean_im = 0.0;
      int  beat = sum_re.size();
      sum_re.push_back(0);
      sum_im.push_back(0);
      for (int l = 0; l < LANES; l++) begin
        re_in[l] = 16.0 * in.i[l] - round_half_up(dc_re);
        im_in[l] = 16.0 * in.q[l] - round_half_up(dc_im);
        mean_re += 16.0 * in.i[l] / LANES;
        mean_im += 16.0 * in.q[l] / LANES;
        sum_re[beat] += in.i[l];
        sum_im[beat] += in.q[l];
      end
      if (!in.dc_enable) begin
        dc_re = 0.0;
        dc_im = 0.0;
      end else if (in.scale_dc) begin
        scale(in.scale_dir);
      end else
      if (in.dc_report && beat >= WINDOW_FIRST) begin
      end else if (in.dc_load && !in.dc_keep && beat - FIT_DELAY >= WINDOW_FIRST) begin
        sync_estimate(beat - FIT_DELAY - WINDOW_FIRST, in.code, dc_re, dc_im);
      end else if (in.dc_update) begin
        dc_re += (mean_re - dc_re) / (2.0 ** in.dc_shift);
        dc_im += (mean_im - dc_im) / (2.0 ** in.dc_shift);
      end
    endfunction

    // Doubled within the range of the lane mean, or halved by an
    // arithmetic shift of the 16 fraction bits
    static function real scale_one(real dc, int dir);
      if (dir > 0) begin
        dc = 2.0 * dc;
        return (dc > 32752.0) ? 32752.0 : (dc < -32768.0) ? -32768.0 : dc;
      end
      return $floor(dc * 32768.0) / 65536.0;
    endfunction

    function void scale(int dir);
      dc_re = scale_one(dc_re, dir);
      dc_im = scale_one(dc_im, dir);
    endfunction
  endclass

endpackage

module tb;
  import amr_pkg::*;
  import cond_tb_pkg::*;

  // ==========================================================================
  // Clock, interface and design
  // ==========================================================================

  logic clk = 1'b0;
  always #1.111 clk = ~clk;

  cond_tb_if vif (.clk(clk));

  amr_input_cond u_dut (
      .clk                 (clk),
      .rst_n               (vif.rst_n),
      .cfg                 (vif.cfg),
      .adc_cond_i          (vif.adc_i),
      .adc_cond_q          (vif.adc_q),
      .adc_cond_ovr        (vif.ovr),
      .ctrl_cond_dc_freeze (vif.freeze),
      .ctrl_cond_sync_start(1'b0),
      .det_cond_sync_valid (vif.sync_valid),
      .det_cond_sync_coarse(vif.coarse),
      .ctrl_cond_gain_allow(vif.allow),
      .det_cond_armed      (vif.armed),
      .cond_radio_gain_req (vif.req),
      .cond_radio_gain_down(vif.down),
      .radio_cond_gain_ack (vif.ack),
      .cond_dp_valid       (vif.valid),
      .cond_dp_beat        (vif.beat),
      .cond_regs_sat       (vif.sat_events),
      .cond_regs_gain_step (vif.step_event)
  );

  initial begin
    #3000000;
    $fatal(1, "watchdog: the test did not finish");
  end

  // ==========================================================================
  // Stimulus state
  // ==========================================================================

  real       amp;
  real       dc_in_re;
  real       dc_in_im;
  real       extreme_rate;
  real       ovr_rate;
  real       radio_gain;
  int        ack_delay;
  int        lone_ack_rate;
  longint    cycle;
  int        errors;
  int        checked;
  int        exact_phase;
  int        settle_skip;
  int        steps_down;
  int        steps_up;
  int        step_events;
  int        wrong_dir;
  longint    cycles_since_reset;
  longint    first_valid;
  int        sat_seen;
  bit        pin_low;
  int        comp;
  int        land_now;
  bit        req_before;
  longint    land_beat          [       $];

  cond_model model;
  cond_in_t  pending            [       $];
  longint    iter;
  bit        edge_freeze        [longint];
  bit        edge_enable        [longint];
  int        edge_shift         [longint];
  int        edge_gain          [longint];
  longint    out_beat;
  bit        edge_sync          [longint];
  int        edge_code          [longint];
  real       edge_dc_re         [longint];
  real       edge_dc_im         [longint];

  // Sync slot: first beat, lane of its first sample, edge of the report
  real       sync_seg_re        [SYNC_SEG];
  real       sync_seg_im        [SYNC_SEG];
  real       sync_gain;
  real       sync_eps;
  real       sync_noise;
  longint    sync_start;
  int        sync_lane;
  longint    sync_edge;
  int        loads_checked;

  // ==========================================================================
  // Per-cycle driver, radio and checker (all on the falling edge)
  // ==========================================================================

  // Inputs set here are sampled at the next rising edge. What the design
  // shows here was registered at the last rising edge.
  // The lanes are gathered and written with one assignment each. Verilator
  // keeps one pending update for an indexed nonblocking write to an
  // interface signal in a loop it does not unroll, so a write per lane left
  // only the last lane set.
  task automatic drive_beat();
    cond_in_t                        in;
    logic     [LANES-1:0][ADC_W-1:0] adc_i;
    logic     [LANES-1:0][ADC_W-1:0] adc_q;
    logic     [LANES-1:0]            ovr;
    for (int l = 0; l < LANES; l++) begin
      real    re = radio_gain * (dc_in_re + amp * rand_gauss());
      real    im = radio_gain * (dc_in_im + amp * rand_gauss());
      int     ci;
      int     cq;
      longint n = iter * LANES + l - (sync_start * LANES + sync_lane);
      if (sync_start >= 0 && n >= 0 && n < SYNC_SLOT_SAMPLES) begin
        real turn = 2.0 * PI * sync_eps * n / 2048.0;
        real seg_re = sync_seg_re[n%SYNC_SEG] * $cos(turn) - sync_seg_im[n%SYNC_SEG] * $sin(turn);
        real seg_im = sync_seg_re[n%SYNC_SEG] * $sin(turn) + sync_seg_im[n%SYNC_SEG] * $cos(turn);
        re = radio_gain * (dc_in_re + sync_gain * seg_re + sync_noise * rand_gauss());
        im = radio_gain * (dc_in_im + sync_gain * seg_im + sync_noise * rand_gauss());
      end
      if (rand_unit() < extreme_rate) re = (rand_unit() < 0.5) ? 5000.0 : -5000.0;
      if (rand_unit() < extreme_rate) im = (rand_unit() < 0.5) ? 5000.0 : -5000.0;
      if (pin_low) begin
        re = -5000.0;
        im = -5000.0;
      end
      ci = cond_model::round_half_up(re);
      cq = cond_model::round_half_up(im);
      if (ci > 2047) ci = 2047;
      if (ci < -2048) ci = -2048;
      if (cq > 2047) cq = 2047;
      if (cq < -2048) cq = -2048;
      in.i[l]   = ci;
      in.q[l]   = cq;
      in.ovr[l] = rand_unit() < ovr_rate;
      adc_i[l]  = ADC_W'(ci);
      adc_q[l]  = ADC_W'(cq);
      ovr[l]    = in.ovr[l];
    end
    in.comp  = comp;
    in.land  = land_now;
    land_now = 0;
    vif.adc_i <= adc_i;
    vif.adc_q <= adc_q;
    vif.ovr   <= ovr;
    pending.push_back(in);
  endtask

  // Settings as the design saw them at the rising edge that ends cycle j.
  // Beat k, presented in cycle k, enters the DC estimate at the edge that
  // ends cycle k + 3 and meets the gain at the edge that ends cycle k + 4.
  function automatic void log_edge();
    edge_freeze[iter] = vif.freeze;
    edge_sync[iter]   = vif.sync_valid;
    edge_code[iter]   = int'(vif.coarse);
    edge_dc_re[iter]  = real'(u_dut.dc_re_q) / 65536.0;
    edge_dc_im[iter]  = real'(u_dut.dc_im_q) / 65536.0;
    edge_enable[iter] = vif.cfg.dc_enable;
    edge_shift[iter]  = vif.cfg.dc_shift;
    edge_gain[iter]   = vif.cfg.gain;
  endfunction

  function automatic void check_output();
    cond_in_t in;
    real      re_in[LANES];
    real      im_in[LANES];
    if (!vif.valid) return;
    if (first_valid < 0) first_valid = cycles_since_reset;
    if (pending.size() == 0) begin
      $error("output beat with no input beat behind it");
      errors++;
      return;
    end
    in           = pending.pop_front();
    in.scale_dc  = pending.size() > 0 && pending[0].land != 0;
    in.scale_dir = in.scale_dc ? pending[0].land : 0;
    in.dc_keep   = 0;
    foreach (land_beat[k])
    if (out_beat - FIT_DELAY >= land_beat[k] - 18 && out_beat - FIT_DELAY <= land_beat[k] + 291)
      in.dc_keep = 1;
    in.dc_update = !edge_freeze[out_beat+3];
    in.dc_report = edge_sync[out_beat+3];
    in.dc_load   = edge_sync.exists(out_beat + 3 - FIT_DELAY) && edge_sync[out_beat+3-FIT_DELAY];
    in.code      = in.dc_load ? edge_code[out_beat+3-FIT_DELAY] : 0;
    in.dc_enable = edge_enable[out_beat+3];
    in.dc_shift  = edge_shift[out_beat+3];
    in.gain      = edge_gain[out_beat+4];
    model.step(in, re_in, im_in);
    if (in.dc_load && !in.dc_keep && in.dc_enable && out_beat - FIT_DELAY >= WINDOW_FIRST)
      check_load(edge_dc_re[out_beat+3], edge_dc_im[out_beat+3]);
    out_beat++;
    if (settle_skip > 0) begin
      settle_skip--;
      return;
    end
    for (int l = 0; l < LANES; l++) begin
      int  exp_re;
      int  exp_im;
      bit  sat_re;
      bit  sat_im;
      bit  sat_adc;
      real tol;
      int  got_re = int'(vif.beat.sample[l].re);
      int  got_im = int'(vif.beat.sample[l].im);
      cond_model::gain_stage(re_in[l], in.gain, in.comp, exp_re, sat_re);
      cond_model::gain_stage(im_in[l], in.gain, in.comp, exp_im, sat_im);
      sat_adc = in.ovr[l] || in.i[l] == 2047 || in.i[l] == -2048 || in.q[l] == 2047
              || in.q[l] == -2048;
      // The real estimate and the design's 16 fraction bits may round the
      // estimate to neighbouring units, so the DC phases allow one unit at
      // the input of the gain.
      tol = exact_phase ? 0.0 : in.gain / 256.0 + 1.0;
      checked++;
      if (abs_real(got_re - exp_re) > tol || abs_real(got_im - exp_im) > tol) begin
        errors++;
        if (errors < 10)
          $error(
              "lane %0d: got (%0d, %0d), expected (%0d, %0d)", l, got_re, got_im, exp_re, exp_im
          );
      end
      if (exact_phase && vif.beat.sat[l] != (sat_adc || sat_re || sat_im)) begin
        errors++;
        if (errors < 10)
          $error(
              "lane %0d: sat %0b, expected %0b", l, vif.beat.sat[l], sat_adc || sat_re || sat_im
          );
      end
      if (!exact_phase && sat_adc && !vif.beat.sat[l]) begin
        errors++;
        $error("lane %0d: converter saturation not flagged", l);
      end
      if (vif.beat.sat[l]) sat_seen++;
    end
  endfunction

  // Radio: acknowledges after a random delay and applies the step to the
  // whole input, and sends stray acknowledges that must be ignored. The
  // compensation exponent returns to 0 from the beat presented in the cycle
  // in which a request rises while not frozen, and moves against the step
  // from the beat presented with the acknowledge.
  task automatic radio();
    logic ack = 1'b0;
    if (vif.step_event) step_events++;
    if (vif.req && !req_before && !edge_freeze[iter] && pending.size() > 0) begin
      comp = 0;
      pending[$].comp = 0;
    end
    req_before = vif.req;
    if (vif.req) begin
      if (ack_delay < 0) ack_delay = $urandom_range(30);
      if (ack_delay == 0) begin
        ack       = 1'b1;
        ack_delay = -1;
        if (vif.down) begin
          steps_down++;
          if (amp * radio_gain * amp * radio_gain / 1024.0 <= vif.cfg.gain_high) wrong_dir++;
          radio_gain = radio_gain / 2.0;
          comp++;
        end else begin
          steps_up++;
          if (amp * radio_gain * amp * radio_gain / 1024.0 >= vif.cfg.gain_low) wrong_dir++;
          radio_gain = radio_gain * 2.0;
          comp--;
        end
        land_now = vif.down ? -1 : 1;
        land_beat.push_back(iter);
      end else begin
        ack_delay--;
      end
    end else if (lone_ack_rate > 0 && $urandom_range(lone_ack_rate) == 0) begin
      ack = 1'b1;
    end
    vif.ack <= ack;
  endtask

  task automatic run(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      cycle++;
      cycles_since_reset++;
      iter++;
      log_edge();
      check_output();
      radio();
      drive_beat();
      vif.sync_valid = sync_edge == iter + 1;
    end
  endtask

  task automatic reset_dut(int cycles);
    @(negedge clk);
    vif.rst_n <= 1'b0;
    repeat (cycles) @(negedge clk);
    vif.rst_n <= 1'b1;
    pending.delete();
    edge_freeze.delete();
    edge_sync.delete();
    edge_code.delete();
    edge_dc_re.delete();
    edge_dc_im.delete();
    edge_enable.delete();
    edge_shift.delete();
    edge_gain.delete();
    model.reset();
    comp       = 0;
    land_now   = 0;
    req_before = 0;
    land_beat.delete();
    ack_delay          = -1;
    cycles_since_reset = 0;
    first_valid        = -1;
    iter               = 0;
    out_beat           = 0;
    drive_beat();
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================

  initial begin
    cfg_cond_t cfg;
    int        req_seen;

    model                = new();
    amp                  = 300.0;
    dc_in_re             = 0.0;
    dc_in_im             = 0.0;
    extreme_rate         = 0.002;
    ovr_rate             = 0.001;
    radio_gain           = 1.0;
    ack_delay            = -1;
    lone_ack_rate        = 0;
    errors               = 0;
    checked              = 0;
    exact_phase          = 1;
    settle_skip          = 0;
    sat_seen             = 0;
    pin_low              = 0;

    cfg                  = '0;
    cfg.gain             = 12'd256;
    cfg.dc_shift         = 4'd6;
    cfg.dc_enable        = 1'b0;
    cfg.gain_step_enable = 1'b0;
    cfg.gain_high        = 12'd516;
    cfg.gain_low         = 12'd64;
    cfg.gain_settle      = 16'd300;
    vif.cfg              = cfg;
    vif.freeze           = 1'b0;
    vif.sync_valid       = 1'b0;
    vif.coarse           = '0;
    sync_eps             = 0.0;
    sync_start           = -1;
    sync_edge            = -1;
    sync_gain            = 0.0;
    sync_noise           = 0.0;
    loads_checked        = 0;
    make_sync_segment();
    vif.allow = 1'b0;
    vif.armed = 1'b0;
    vif.ack   = 1'b0;
    vif.adc_i = '0;
    vif.adc_q = '0;
    vif.ovr   = '0;
    vif.rst_n = 1'b1;
    #0.1 vif.rst_n = 1'b0;
    reset_dut(3);

    // Unit gain, no DC removal: exact, with converter flags
    run(300);
    if (first_valid != LATENCY) begin
      errors++;
      $error("valid after %0d cycles, expected %0d", first_valid, LATENCY);
    end
    $display("unit gain: %0d lanes checked, %0d errors", checked, errors);

    // Gain above one saturates, gain below one rounds
    amp = 900.0;
    vif.cfg.gain = 12'd700;
    settle_skip = 8;
    run(300);
    vif.cfg.gain = 12'd77;
    settle_skip  = 8;
    run(200);
    vif.cfg.gain = 12'd4095;
    amp = 40.0;
    settle_skip = 8;
    run(200);
    $display("gain: %0d lanes checked, %0d errors, %0d saturated", checked, errors, sat_seen);

    // DC removal converges from the converter offset
    exact_phase       = 0;
    extreme_rate      = 0.0;
    ovr_rate          = 0.0;
    amp               = 200.0;
    dc_in_re          = 300.0;
    dc_in_im          = -200.0;
    vif.cfg.gain      = 12'd256;
    vif.cfg.dc_enable = 1'b1;
    settle_skip       = 8;
    run(1500);
    check_dc(0.0, 0.0, "converged");

    // Frozen: a new offset passes through
    vif.freeze = 1'b1;
    dc_in_re   = 500.0;
    dc_in_im   = 100.0;
    run(800);
    check_dc(500.0 - model.dc_re / 16.0, 100.0 - model.dc_im / 16.0, "frozen");
    vif.freeze = 1'b0;
    run(1500);
    check_dc(0.0, 0.0, "released");
    $display("DC removal: %0d lanes checked, %0d errors", checked, errors);

    // Sync-slot measurement: a report in search with the IIR far off, then
    // one while frozen after the offset has moved
    vif.cfg.dc_shift = 4'd12;
    amp              = 300.0;
    sync_gain        = 250.0 * $sqrt(2.0 / SYNC_TONES);
    sync_noise       = 40.0;
    dc_in_re         = real'($urandom_range(80)) - 40.0;
    dc_in_im         = real'($urandom_range(80)) - 40.0;
    run(300);
    measure_sync(0);
    check_dc(0.0, 0.0, "sync in search");
    vif.freeze = 1'b1;
    dc_in_re   = real'($urandom_range(80)) - 40.0;
    dc_in_im   = real'($urandom_range(80)) - 40.0;
    run(300);
    measure_sync($urandom_range(1, LANES - 1));
    check_dc(0.0, 0.0, "sync while frozen");
    measure_sync($urandom_range(0, LANES - 1));

    // Carrier offsets where the plain mean holds part of the sync: the fit
    // is loaded, reported one code off the true offset, and the output is
    // clean. Below the bound the plain mean is loaded.
    sync_eps   = -2.6;
    vif.coarse = -12'sd666;
    run(300);
    measure_sync($urandom_range(0, LANES - 1));
    $display("offset -2.6: plain mean (%.2f, %.2f), fit (%.2f, %.2f) output units", model.mean_re,
             model.mean_im, model.dc_re, model.dc_im);
    check_dc(dc_in_re - model.dc_re / 16.0, dc_in_im - model.dc_im / 16.0, "sync at -2.6");
    if (abs_real(
            model.dc_re / 16.0 - dc_in_re
        ) > 3.0 || abs_real(
            model.dc_im / 16.0 - dc_in_im
        ) > 3.0) begin
      errors++;
      $error("fit at -2.6 off the input offset by more than 3 codes");
    end
    sync_eps   = 4.3;
    vif.coarse = 12'sd1101;
    run(300);
    measure_sync($urandom_range(0, LANES - 1));
    if (abs_real(
            model.dc_re / 16.0 - dc_in_re
        ) > 3.0 || abs_real(
            model.dc_im / 16.0 - dc_in_im
        ) > 3.0) begin
      errors++;
      $error("fit at 4.3 off the input offset by more than 3 codes");
    end
    sync_eps   = 0.2;
    vif.coarse = 12'sd51;
    run(300);
    measure_sync($urandom_range(0, LANES - 1));
    sync_eps   = 0.0;
    vif.coarse = '0;
    vif.freeze = 1'b0;
    if (loads_checked != 6) begin
      errors++;
      $error("%0d sync loads checked, expected 6", loads_checked);
    end
    $display("sync measurement: %0d loads, %0d lanes checked, %0d errors", loads_checked, checked,
             errors);

    // Gain steps: the radio applies a factor of 2 per step, from far above the window
    // and then from far below it, with stray acknowledges in between
    vif.cfg.dc_shift         = 4'd12;
    vif.cfg.gain_step_enable = 1'b1;
    vif.allow                = 1'b1;
    dc_in_re                 = 0.0;
    dc_in_im                 = 0.0;
    lone_ack_rate            = 50;
    amp                      = 2000.0;
    run(4000);
    amp        = 90.0;
    radio_gain = 1.0;
    run(4000);
    $display("gain steps: %0d down, %0d up, %0d events, %0d against the power", steps_down,
             steps_up, step_events, wrong_dir);
    if (steps_down != 2 || steps_up != 2 || step_events != steps_down + steps_up || wrong_dir != 0) begin
      errors++;
      $error("gain steps do not match the power sequence");
    end

    // Not allowed: no request however far off the power is
    vif.allow  = 1'b0;
    amp        = 1400.0;
    radio_gain = 1.0;
    req_seen   = 0;
    repeat (2000) begin
      run(1);
      if (vif.req) req_seen++;
    end
    if (req_seen != 0) begin
      errors++;
      $error("request while not allowed");
    end

    // Allowed but held while the detector is armed
    vif.allow = 1'b1;
    vif.armed = 1'b1;
    repeat (2000) begin
      run(1);
      if (vif.req) req_seen++;
    end
    if (req_seen != 0) begin
      errors++;
      $error("request while the detector is armed");
    end
    vif.armed = 1'b0;
    repeat (900) begin
      run(1);
      if (vif.req) req_seen++;
    end
    if (req_seen == 0) begin
      errors++;
      $error("no request after the allow returned");
    end

    // Reset in mid-traffic, with a request open, and an exact restart
    radio_gain = 1.0;
    amp        = 2000.0;
    ack_delay  = 1000;
    wait_req();
    exact_phase              = 1;
    vif.cfg.dc_enable        = 1'b0;
    vif.cfg.gain_step_enable = 1'b0;
    lone_ack_rate            = 0;
    extreme_rate             = 0.002;
    ovr_rate                 = 0.001;
    amp                      = 300.0;
    radio_gain               = 1.0;
    reset_dut(2);
    if (vif.req) begin
      errors++;
      $error("request survived the reset");
    end
    run(200);
    if (first_valid != LATENCY) begin
      errors++;
      $error("valid after %0d cycles from reset, expected %0d", first_valid, LATENCY);
    end

    // Reports after a reset: the first comes before the window has filled
    // and must load nothing, the second loads the mean of plain traffic
    exact_phase       = 0;
    extreme_rate      = 0.0;
    ovr_rate          = 0.0;
    vif.cfg.dc_enable = 1'b1;
    vif.cfg.dc_shift  = 4'd6;
    dc_in_re          = 30.0;
    dc_in_im          = -25.0;
    reset_dut(2);
    sync_edge = 150;
    run(200);
    sync_edge = 350;
    run(200);
    sync_edge = -1;
    if (loads_checked != 7) begin
      errors++;
      $error("%0d sync loads checked, expected 7", loads_checked);
    end

    // Converter held at its most negative code. A report loads the most
    // negative window mean, and the saturated power figure asks for less
    // gain once steps are enabled.
    ack_delay = 100000;
    pin_low   = 1;
    run(600);
    sync_edge = iter + 2;
    run(40);
    sync_edge                = -1;
    vif.cfg.gain_step_enable = 1'b1;
    run(300);
    pin_low = 0;
    if (loads_checked != 8) begin
      errors++;
      $error("%0d sync loads checked, expected 8", loads_checked);
    end
    if (!vif.req || !vif.down) begin
      errors++;
      $error("no step down with the converter at its negative rail");
    end

    $display("%0d lanes checked, %0d errors", checked, errors);
    if (errors == 0 && checked > 10000) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

  // Sync segment from the specification: BPSK values from the x^15 + x^14 + 1
  // generator (seed 0x0F3A) on tones 8, 16, ..., 560
  function automatic void make_sync_segment();
    bit  [14:0] state = 15'h0F3A;
    real        sign             [SYNC_TONES];
    for (int j = 0; j < SYNC_TONES; j++) begin
      bit b = state[14] ^ state[13];
      state   = {state[13:0], b};
      sign[j] = b ? -1.0 : 1.0;
    end
    for (int n = 0; n < SYNC_SEG; n++) begin
      sync_seg_re[n] = 0.0;
      sync_seg_im[n] = 0.0;
      for (int j = 0; j < SYNC_TONES; j++) begin
        real phase = 2.0 * PI * 8.0 * (j + 1) * n / 2048.0;
        sync_seg_re[n] += sign[j] * $cos(phase);
        sync_seg_im[n] += sign[j] * $sin(phase);
      end
    end
  endfunction

  // One sync slot starting at the next beat, in the given lane, and the
  // detector report. The beat holding the sync end is at the detector input
  // five cycles after it is presented, and the report follows 38 cycles
  // later (39 when the sync end is not in lane 0).
  task automatic measure_sync(int lane);
    longint end_beat;
    sync_start = iter + 1;
    sync_lane  = lane;
    end_beat   = sync_start + SYNC_SLOT_SAMPLES / LANES;
    sync_edge  = end_beat + LATENCY + 1 + (lane == 0 ? 38 : 39);
    run(int'(sync_edge - iter) + FIT_DELAY + 20);
    sync_start = -1;
  endtask

  // The estimate the design loaded against the model's window mean
  function automatic void check_load(real got_re, real got_im);
    loads_checked++;
    $display("sync load: estimate (%.4f, %.4f), model (%.4f, %.4f) output units", got_re, got_im,
             model.dc_re, model.dc_im);
    if (abs_real(
            got_re - model.dc_re
        ) > model.load_tol || abs_real(
            got_im - model.dc_im
        ) > model.load_tol) begin
      errors++;
      $error("sync load: estimate (%.4f, %.4f), expected (%.4f, %.4f)", got_re, got_im,
             model.dc_re, model.dc_im);
    end
  endfunction

  task automatic wait_req();
    while (!vif.req) run(1);
  endtask

  // Mean of the output over 512 beats against the expected residual offset.
  // With a rail rms of 200 codes the mean of 4,096 samples has a spread of
  // 3 codes, so 12 codes is the bound.
  task automatic check_dc(real want_re, real want_im, string what);
    real sum_re = 0.0;
    real sum_im = 0.0;
    repeat (512) begin
      run(1);
      for (int l = 0; l < LANES; l++) begin
        sum_re += vif.beat.sample[l].re / 16.0;
        sum_im += vif.beat.sample[l].im / 16.0;
      end
    end
    sum_re /= 512.0 * LANES;
    sum_im /= 512.0 * LANES;
    $display("%s: output offset (%.2f, %.2f) codes, expected (%.2f, %.2f)", what, sum_re, sum_im,
             want_re, want_im);
    if (abs_real(sum_re - want_re) > 12.0 || abs_real(sum_im - want_im) > 12.0) begin
      errors++;
      $error("%s: DC not as expected", what);
    end
  endtask

endmodule
