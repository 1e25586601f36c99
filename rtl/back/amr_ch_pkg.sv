// ============================================================================
// amr_ch_pkg.sv : channel estimator widths, side record and helpers
// ============================================================================

package amr_ch_pkg;
  import amr_pkg::*;

  // ==========================================================================
  // Widths
  // ==========================================================================

  // Estimates carry two fractional bits up to the store, so that only the
  // store's own rounding to 16 bits is left.
  localparam int unsigned EST_FRAC = 2;
  localparam int unsigned EST_W = 18 + EST_FRAC;
  localparam int unsigned ROT_W = EST_W + 1;
  localparam int unsigned ANG_W = 16;
  localparam int unsigned ROT_LATENCY = EST_W + 5;
  localparam int unsigned ERR_W = 16;
  localparam int unsigned HALF_BEATS = TONE_BEATS / 2;
  localparam int unsigned TEMP_AW = $clog2(HALF_BEATS);
  localparam int unsigned BEAT_W = $clog2(TONE_BEATS);
  localparam int unsigned PILOT_IDX_W = 6;

  // The smoother hands the ramp return its output four bits finer, and the
  // ramp return rounds straight to whole LSBs.
  localparam int unsigned SMOOTH_FRAC = 4;
  localparam int unsigned SMOOTH_W = ROT_W + SMOOTH_FRAC;
  localparam int unsigned BACK_W = ROT_W - EST_FRAC;

  typedef logic signed [EST_W-1:0] est_t;
  typedef logic signed [ROT_W-1:0] rot_t;
  typedef logic signed [SMOOTH_W-1:0] smooth_t;
  typedef logic signed [EST_W+SMOOTH_FRAC-1:0] est_smooth_t;
  typedef logic signed [BACK_W-1:0] back_t;

  // ==========================================================================
  // Side record of the estimation path
  // ==========================================================================

  typedef enum logic [1:0] {
    PASS_CE    = 2'd0,
    PASS_PAIR  = 2'd1,
    PASS_WRITE = 2'd2
  } pass_e;

  typedef struct packed {
    pass_e                                     kind;
    logic                                      first;
    logic                                      last;
    logic [TONE_IDX_W-1:0]                     active;
    logic [TONES_PER_BEAT-1:0][TONE_IDX_W-1:0] k;
    logic [TONES_PER_BEAT-1:0]                 pilot;
  } est_side_t;

  localparam int unsigned SIDE_W = $bits(est_side_t);

  // ==========================================================================
  // Noise figures
  // ==========================================================================

  // Fixed-point figures are in squared mantissa units with four fractional
  // bits. Distortion is measured in groups of 16 tones by |k|, 35 a half.
  localparam int unsigned FIG_FRAC = 4;
  localparam int unsigned FIG_W = 32;
  localparam int unsigned GROUP_TONES = 16;
  localparam int unsigned GROUPS = ACTIVE_TONES / GROUP_TONES;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned RES_BEAT_W = 2 * TONE_W + 3;

  typedef logic [FIG_W-1:0] fig_t;

  // Fixed figure to mant x 2^exp, truncated, exponent saturated
  function automatic logic [NOISE_VAR_W-1:0] fig_float(input fig_t value);
    int unsigned msb;
    int          exp_out;
    int unsigned shift;
    msb = 0;
    for (int unsigned i = 0; i < FIG_W; i++) begin
      if (value[i]) msb = i;
    end
    shift   = (msb > NOISE_MANT_W - 1) ? msb - (NOISE_MANT_W - 1) : 0;
    exp_out = int'(shift) - int'(FIG_FRAC);
    if (exp_out < 0) begin
      shift   = FIG_FRAC;
      exp_out = 0;
    end
    return {NOISE_EXP_W'(exp_out), NOISE_MANT_W'(value >> shift)};
  endfunction

  // ==========================================================================
  // Saturation
  // ==========================================================================

  localparam logic signed [ROT_W+1:0] EST_MAX = (ROT_W + 2)'((1 << (EST_W - 1)) - 1);
  localparam logic signed [BACK_W-1:0] TONE_MAX = BACK_W'((1 << (TONE_W - 1)) - 1);

  localparam logic signed [SMOOTH_W-1:0] SMOOTH_MAX = SMOOTH_W'(EST_MAX) <<< SMOOTH_FRAC;

  function automatic est_t saturate_est(input logic signed [ROT_W+1:0] value);
    if (value > EST_MAX) return est_t'(EST_MAX);
    if (value < -EST_MAX) return est_t'(-EST_MAX);
    return est_t'(value);
  endfunction

  function automatic est_smooth_t saturate_smooth(input smooth_t value);
    if (value > SMOOTH_MAX) return est_smooth_t'(SMOOTH_MAX);
    if (value < -SMOOTH_MAX) return est_smooth_t'(-SMOOTH_MAX);
    return est_smooth_t'(value);
  endfunction

  function automatic logic signed [TONE_W-1:0] saturate_tone(input back_t value);
    if (value > TONE_MAX) return TONE_W'(TONE_MAX);
    if (value < -TONE_MAX) return TONE_W'(-TONE_MAX);
    return TONE_W'(value);
  endfunction

  // ==========================================================================
  // Tone helpers
  // ==========================================================================

  // Pilot positions by |k|
  localparam int unsigned MAG_W = TONE_IDX_W - 1;
  localparam int unsigned PILOT_K_FIRST = 10;
  localparam int unsigned PILOT_K_LAST = 550;
  localparam int unsigned PILOT_K_STEP = 20;

  // Pilot tones by |k|, a constant table built at elaboration
  function automatic logic [(1<<MAG_W)-1:0] pilot_map();
    logic [(1<<MAG_W)-1:0] map;
    for (int m = 0; m < (1 << MAG_W); m++) begin
      map[m] = (m >= PILOT_K_FIRST) && (m <= PILOT_K_LAST) &&
          ((m - PILOT_K_FIRST) % PILOT_K_STEP == 0);
    end
    return map;
  endfunction

  localparam logic [(1<<MAG_W)-1:0] PILOT_MAP = pilot_map();

  function automatic logic is_pilot(input logic [TONE_IDX_W-1:0] k);
    logic [MAG_W-1:0] magnitude;
    magnitude = k[TONE_IDX_W-1] ? (~k[MAG_W-1:0] + MAG_W'(1)) : k[MAG_W-1:0];
    return PILOT_MAP[magnitude];
  endfunction

  // Back-off ramp, k times the back-off over N turns
  function automatic logic [ANG_W-1:0] ramp_angle(input logic [TONE_IDX_W-1:0] k,
                                                  input logic [BACKOFF_W-1:0] backoff);
    logic signed [TONE_IDX_W+BACKOFF_W:0] product;
    product = $signed(k) * $signed({1'b0, backoff});
    return ANG_W'(product <<< (ANG_W - FFT_LOG2));
  endfunction

endpackage
