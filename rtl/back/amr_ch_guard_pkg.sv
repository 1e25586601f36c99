// ============================================================================
// amr_ch_guard_pkg.sv : DC guard band and smoothing filter choice
// ============================================================================

package amr_ch_guard_pkg;
  import amr_pkg::*;

  // ==========================================================================
  // Guard band
  // ==========================================================================

  // The centre lies within -8 to +8 and a band edge within 23 of DC.
  localparam int unsigned CENTRE_W = 5;
  localparam int unsigned BOUND_W = TONE_IDX_W + 1;
  localparam int unsigned SET_IDS = 4;

  typedef logic signed [CENTRE_W-1:0] centre_t;
  typedef logic signed [BOUND_W-1:0] bound_t;

  typedef struct packed {
    bound_t low;
    bound_t high;
  } guard_band_t;

  // Holds no tone, so every half is one run
  localparam guard_band_t GUARD_NONE = '{low: bound_t'(0), high: bound_t'(-1)};

  // Tone nearest -eps_hat, floor(-eps_hat + 1/2)
  function automatic centre_t guard_centre(input logic signed [EPS_W-1:0] eps_hat);
    logic signed [EPS_W+1:0] shifted;
    shifted = -(EPS_W + 2)'(eps_hat) + (EPS_W + 2)'(1 << (EPS_FRAC - 1));
    return centre_t'(shifted >>> EPS_FRAC);
  endfunction

  // The smoothing band leaves the two outer tones of each side of the guard
  // to the run-end filters, because their soft bits are erased anyway.
  function automatic logic [DC_GUARD_W-1:0] smooth_half_width(
      input logic [DC_GUARD_W-1:0] guard_half_width);
    if (guard_half_width > DC_GUARD_W'(2)) return guard_half_width - DC_GUARD_W'(2);
    return '0;
  endfunction

  function automatic guard_band_t guard_band(input centre_t centre,
                                             input logic [DC_GUARD_W-1:0] half_width);
    guard_band_t band;
    band.low  = bound_t'(centre) - bound_t'(half_width);
    band.high = bound_t'(centre) + bound_t'(half_width);
    return band;
  endfunction

  // ==========================================================================
  // Smoothing filter of a tone
  // ==========================================================================

  // NONE keeps the least-squares value. UP and DOWN are the one-sided filter
  // looking up or down in k, NEAR is (1 2 1) / 4 and FIVE (1 2 2 2 1) / 8.
  typedef enum logic [2:0] {
    FILTER_NONE = 3'd0,
    FILTER_UP   = 3'd1,
    FILTER_DOWN = 3'd2,
    FILTER_NEAR = 3'd3,
    FILTER_FIVE = 3'd4
  } filter_e;

  localparam int unsigned RUN_MIN = 5;

  // Each half is split at the band into runs of tones outside it
  function automatic filter_e tone_filter(input logic [TONE_IDX_W-1:0] k, input guard_band_t band);
    bound_t tone;
    bound_t half_low;
    bound_t half_high;
    bound_t run_low;
    bound_t run_high;
    bound_t below;
    bound_t above;
    tone      = bound_t'($signed(k));
    half_low  = k[TONE_IDX_W-1] ? -bound_t'(ACTIVE_MAX) : bound_t'(1);
    half_high = k[TONE_IDX_W-1] ? bound_t'(-1) : bound_t'(ACTIVE_MAX);
    if (tone >= band.low && tone <= band.high) return FILTER_NONE;

    if (tone > band.high) begin
      run_low  = (band.high >= half_low) ? band.high + bound_t'(1) : half_low;
      run_high = half_high;
    end else begin
      run_low  = half_low;
      run_high = (band.low <= half_high) ? band.low - bound_t'(1) : half_high;
    end
    below = tone - run_low;
    above = run_high - tone;

    if (below + above < bound_t'(RUN_MIN - 1)) return FILTER_NONE;
    if (below == '0) return FILTER_UP;
    if (above == '0) return FILTER_DOWN;
    if (below == bound_t'(1) || above == bound_t'(1)) return FILTER_NEAR;
    return FILTER_FIVE;
  endfunction

  // Tone index k of an active tone numbered from k = -560
  function automatic logic [TONE_IDX_W-1:0] active_tone(input logic [TONE_IDX_W-1:0] active);
    if (active < TONE_IDX_W'(ACTIVE_MAX)) return active - TONE_IDX_W'(ACTIVE_MAX);
    return active - TONE_IDX_W'(ACTIVE_MAX - 1);
  endfunction

endpackage
