// ============================================================================
// amr_pkg.sv : receiver widths, constants and stream formats
// ============================================================================

package amr_pkg;

  // ==========================================================================
  // Numerology
  // ==========================================================================

  localparam int unsigned LANES = 8;
  localparam int unsigned LANE_W = 3;
  localparam int unsigned FFT_N = 2048;
  localparam int unsigned FFT_LOG2 = 11;
  localparam int unsigned CP_LEN = 256;
  localparam int unsigned SLOT_SAMPLES = 2304;
  localparam int unsigned SLOT_CYCLES = 288;
  localparam int unsigned CP_CYCLES = 32;
  localparam int unsigned PAIR_CP_CYCLES = 64;
  localparam int unsigned WIN_CYCLES = 256;
  localparam int unsigned SYNC_SEG_LEN = 256;
  localparam int unsigned DELAY_CYCLES = 1152;
  localparam int unsigned EST_DELAY_CYCLES = 15;
  localparam int unsigned ACTIVE_MAX = 560;
  localparam int unsigned ACTIVE_TONES = 1120;
  localparam int unsigned PILOT_TONES = 56;
  localparam int unsigned DATA_TONES = 1064;
  localparam int unsigned TONES_PER_BEAT = 4;
  localparam int unsigned TONE_BEATS = 280;
  localparam int unsigned PILOT_BEATS = 14;
  localparam int unsigned N_DATA_MAX = 1024;
  localparam int unsigned MIDAMBLE_PERIOD = 64;
  localparam int unsigned HDR_BITS = 64;
  localparam int unsigned HDR_INFO_BITS = 48;
  localparam int unsigned HDR_REPEATS = 16;
  localparam int unsigned EST_BIN_MIN = 12;
  localparam int unsigned EST_BIN_MAX = 550;
  localparam int unsigned EST_DEADLINE = 1000;

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int unsigned ADC_W = 12;
  localparam int unsigned SAMPLE_W = 16;
  localparam int unsigned TONE_W = 16;
  localparam int unsigned TONE_IDX_W = 11;
  localparam int unsigned DC_GUARD_W = 4;
  localparam int unsigned EXP_W = 4;
  localparam int unsigned COEF_W = 18;
  localparam int unsigned COEF_FRAC = 14;
  localparam int unsigned NCO_W = 32;
  localparam int unsigned COARSE_W = 12;
  localparam int unsigned COARSE_FRAC = 8;
  localparam int unsigned EPS_W = 16;
  localparam int unsigned EPS_FRAC = 12;
  localparam int unsigned BETA_W = 18;
  localparam int unsigned BETA_FRAC = 16;
  localparam int unsigned CYCLE_W = 16;
  localparam int unsigned SF_SEQ_W = 8;
  localparam int unsigned DATA_IDX_W = 10;
  localparam int unsigned N_DATA_W = 11;
  localparam int unsigned MOD_W = 3;
  localparam int unsigned LLR_W = 6;
  localparam int unsigned LLRS_PER_BEAT = 48;
  localparam int unsigned AXIS_DATA_W = LLRS_PER_BEAT * LLR_W;
  localparam int unsigned EVM_W = 16;
  localparam int unsigned SNR_W = 9;
  localparam int unsigned CORE_W = 24;
  localparam int unsigned CORE_SHIFT = 3;
  localparam int unsigned BACKOFF_W = 8;
  localparam int unsigned SLIP_W = 2;
  localparam int unsigned NOISE_MANT_W = 11;
  localparam int unsigned NOISE_EXP_W = 5;
  localparam int unsigned NOISE_VAR_W = NOISE_MANT_W + NOISE_EXP_W;

  // Noise ratio of the training pair as mantissa x 2^-(exponent + 10), with
  // the mantissa in bits 10 to 0 and the exponent in bits 15 to 11. The
  // mantissa is normalized (bit 10 set) below exponent 31, so the format
  // holds 11 bits from 2047/1024 down to 2^-31.
  localparam int unsigned NOISE_RATIO_MANT_W = 11;
  localparam int unsigned NOISE_RATIO_EXP_W = 5;
  localparam int unsigned NOISE_RATIO_BIAS = 10;
  localparam int unsigned NOISE_RATIO_W = NOISE_RATIO_MANT_W + NOISE_RATIO_EXP_W;

  // Sample-clock timing
  localparam int unsigned SLOT_NUM_W = 8;
  localparam int unsigned WIN_OFS_W = 8;
  localparam int unsigned EPOCH_W = 2;
  localparam int unsigned TAU_W = 24;
  localparam int unsigned TAU_FRAC = 16;
  localparam int unsigned RATE_W = 20;
  localparam int unsigned RATE_FRAC = 22;

  // SECDED code width: Hamming check bits plus one overall parity bit
  function automatic int unsigned secded_code_w(input int unsigned data_w);
    int unsigned parity;
    parity = 1;
    while ((1 << parity) < data_w + parity + 1) begin
      parity++;
    end
    return data_w + parity + 1;
  endfunction

  // Tone saturation, symmetric about zero
  localparam logic signed [TONE_W:0] TONE_LIMIT = (TONE_W + 1)'((1 << (TONE_W - 1)) - 1);

  function automatic logic signed [TONE_W-1:0] clip_tone(input logic signed [TONE_W:0] value);
    if (value > TONE_LIMIT) return TONE_W'(TONE_LIMIT);
    if (value < -TONE_LIMIT) return TONE_W'(-TONE_LIMIT);
    return TONE_W'(value);
  endfunction

  // ==========================================================================
  // Modulations and slot types
  // ==========================================================================

  typedef enum logic [MOD_W-1:0] {
    MOD_BPSK    = 3'd0,
    MOD_QPSK    = 3'd1,
    MOD_QAM16   = 3'd2,
    MOD_QAM64   = 3'd3,
    MOD_QAM256  = 3'd4,
    MOD_QAM1024 = 3'd5
  } mod_e;

  typedef enum logic [2:0] {
    SLOT_NONE  = 3'd0,
    SLOT_SYNC  = 3'd1,
    SLOT_PAIR  = 3'd2,
    SLOT_PAIR2 = 3'd3,
    SLOT_CE    = 3'd4,
    SLOT_HDR   = 3'd5,
    SLOT_DATA  = 3'd6
  } slot_type_e;

  typedef enum logic [2:0] {
    ST_SEARCH   = 3'd0,
    ST_ACQUIRE  = 3'd1,
    ST_TRACK    = 3'd2,
    ST_HOLDOVER = 3'd3,
    ST_LOST     = 3'd4
  } ctrl_state_e;

  // ==========================================================================
  // Samples
  // ==========================================================================

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] re;
    logic signed [SAMPLE_W-1:0] im;
  } cplx_t;

  typedef struct packed {
    logic signed [CORE_W-1:0] re;
    logic signed [CORE_W-1:0] im;
  } cplx_wide_t;

  typedef struct packed {
    cplx_t [LANES-1:0] sample;
    logic [LANES-1:0] sat;
    logic [LANES-1:0] unc;
  } sample_beat_t;

  // ==========================================================================
  // Slot descriptor
  // ==========================================================================

  // The input-side schedule creates the descriptor. The corrector stamps
  // coef_id and est_rejected from its active set.
  typedef struct packed {
    logic [SF_SEQ_W-1:0]         sf_seq;
    slot_type_e                  slot_type;
    logic                        midamble;
    logic                        lower_half;
    logic [DATA_IDX_W-1:0]       data_index;
    logic                        last_data;
    logic                        erase;
    logic [N_DATA_W-1:0]         cfg_n_data;
    logic [5:0]                  cfg_mod_mask;
    logic [1:0]                  coef_id;
    logic                        est_rejected;
    logic [BACKOFF_W-1:0]        backoff;
    logic [SLOT_NUM_W-1:0]       slot_num;
    logic signed [WIN_OFS_W-1:0] win_offset;
    logic [EPOCH_W-1:0]          epoch;
    logic                        prefix_short;
    logic                        lock_first;
  } slot_desc_t;

  typedef struct packed {
    sample_beat_t beat;
    logic         slot_start;
    slot_desc_t   desc;
  } slot_beat_t;

  // ==========================================================================
  // FFT windows and tones
  // ==========================================================================

  typedef struct packed {
    cplx_t [LANES-1:0] sample;
    logic                      first;
    logic                      last;
    logic                      flagged;
    slot_desc_t                desc;
  } win_beat_t;

  typedef struct packed {
    slot_desc_t       desc;
    logic [EXP_W-1:0] exponent;
    logic             overflow;
    logic             flagged;
  } sym_info_t;

  typedef struct packed {
    cplx_t [TONES_PER_BEAT-1:0]                tone;
    logic [TONES_PER_BEAT-1:0][TONE_IDX_W-1:0] k;
    logic [TONES_PER_BEAT-1:0]                 pilot;
    logic                                      first;
    logic                                      last;
    sym_info_t                                 info;
  } tone_beat_t;

  // ==========================================================================
  // Detector, estimator and corrector
  // ==========================================================================

  typedef struct packed {
    logic [CYCLE_W-1:0]         cycle;
    logic [LANE_W-1:0]          lane;
    logic signed [COARSE_W-1:0] coarse;
    logic [15:0]                metric;
  } det_sync_t;

  typedef struct packed {
    logic signed [COEF_W-1:0] c11;
    logic signed [COEF_W-1:0] c12;
    logic signed [COEF_W-1:0] c21;
    logic signed [COEF_W-1:0] c22;
    logic signed [NCO_W-1:0]  nco_step;
  } coef_set_t;

  typedef struct packed {
    logic branch;
    logic im_beta;
    logic image;
    logic spread;
    logic offset;
    logic flagged;
    logic weak_tones;
  } est_reject_t;

  typedef struct packed {
    coef_set_t                set;
    logic signed [EPS_W-1:0]  eps_hat;
    logic signed [EPS_W-1:0]  eps_frac;
    logic signed [BETA_W-1:0] beta_re;
    logic signed [BETA_W-1:0] beta_im;
    logic [NOISE_RATIO_W-1:0] noise_ratio;
    est_reject_t              reject;
  } est_result_t;

  // ==========================================================================
  // Header and tracking
  // ==========================================================================

  typedef struct packed {
    logic [TONES_PER_BEAT-1:0][LLR_W-1:0] llr;
    logic [TONES_PER_BEAT-1:0]            erase;
    logic [10:0]                          index;
    logic                                 first;
    logic                                 last;
    logic [SF_SEQ_W-1:0]                  sf_seq;
  } hdr_llr_t;

  typedef struct packed {
    logic                ok;
    mod_e                modulation;
    logic [SF_SEQ_W-1:0] sf_seq;
    logic [N_DATA_W-1:0] n_data;
  } hdr_verdict_t;

  // Timing loop state after its latest update, in the reference of the
  // CE window of superframe sf_seq
  typedef struct packed {
    logic                     valid;
    logic [SF_SEQ_W-1:0]      sf_seq;
    logic [SLOT_NUM_W-1:0]    slot_num;
    logic signed [TAU_W-1:0]  tau;
    logic signed [RATE_W-1:0] rate;
  } timing_t;

  typedef struct packed {
    slot_desc_t               desc;
    logic signed [SLIP_W-1:0] slip;
  } ch_status_t;

  typedef struct packed {
    slot_desc_t               desc;
    logic [EVM_W-1:0]         evm;
    logic                     evm_erase;
    logic                     evm_loss;
    logic                     pilots_short;
    logic                     evm_none;
    logic signed [SLIP_W-1:0] slip;
    logic signed [15:0]       slope;
  } eq_status_t;

  // ==========================================================================
  // Back end streams
  // ==========================================================================

  typedef struct packed {
    tone_beat_t                                 tones;
    cplx_t [TONES_PER_BEAT-1:0]                 h;
    logic [TONES_PER_BEAT-1:0]                  h_bad;
    logic [NOISE_VAR_W-1:0]                     noise_var;
    logic [TONES_PER_BEAT-1:0][NOISE_VAR_W-1:0] distortion;
    logic                                       smoothed;
  } ch_beat_t;

  // Equalizer tone weight (1 + mantissa / 256) x 2^(exponent - 14), and the
  // inverse noise factor of a symbol, mantissa / 256 x 2^-shift
  localparam int unsigned WEIGHT_MANT_W = 8;
  localparam int unsigned WEIGHT_EXP_W = SNR_W - 4;
  localparam int unsigned FACTOR_MANT_W = 9;
  localparam int unsigned FACTOR_SHIFT_W = 5;

  // Channel estimate's share of a tone's LLR noise variance, in 1/64 steps
  // from 0 to 64
  localparam int unsigned ERROR_SHARE_W = 7;

  // Inverse MMSE gain of a tone, (1 + mantissa / 4096) x 2^exponent, and the
  // squared bias (1 - g)^2 of a pilot in 2^-26 units
  localparam int unsigned GAIN_MANT_W = 12;
  localparam int unsigned GAIN_EXP_W = 4;
  localparam int unsigned BIAS_FRAC = 26;
  localparam int unsigned BIAS_W = BIAS_FRAC + 1;

  typedef struct packed {
    logic [WEIGHT_EXP_W-1:0]  exponent;
    logic [WEIGHT_MANT_W-1:0] mantissa;
  } eq_weight_t;

  typedef struct packed {
    logic [FACTOR_SHIFT_W-1:0] shift;
    logic [FACTOR_MANT_W-1:0]  mantissa;
  } eq_factor_t;

  typedef struct packed {
    logic [GAIN_EXP_W-1:0]  exponent;
    logic [GAIN_MANT_W-1:0] mantissa;
  } eq_gain_t;

  typedef logic [BIAS_W-1:0] eq_bias_t;

  // Data-tone weight between the rotator's scaling steps, with eight
  // fraction bits and flags for the all-ones weight and a weight below the
  // SNR field
  localparam int unsigned WIDE_MANT_W = 8;

  typedef struct packed {
    logic                    top;
    logic                    least;
    logic [WEIGHT_EXP_W-1:0] exponent;
    logic [WIDE_MANT_W-1:0]  mantissa;
  } eq_wide_weight_t;

  typedef struct packed {
    cplx_t [TONES_PER_BEAT-1:0]                tone;
    logic [TONES_PER_BEAT-1:0][SNR_W-1:0]      snr;
    eq_gain_t [TONES_PER_BEAT-1:0]             inverse_gain;
    logic [TONES_PER_BEAT-1:0]                 erase;
    logic [TONES_PER_BEAT-1:0]                 pilot;
    logic [TONES_PER_BEAT-1:0][TONE_IDX_W-1:0] k;
    logic                                      first;
    logic                                      last;
    logic                                      sym_erase;
    slot_desc_t                                desc;
  } eq_beat_t;

  typedef struct packed {
    logic [SF_SEQ_W-1:0]      sf_seq;
    logic [DATA_IDX_W-1:0]    data_index;
    mod_e                     modulation;
    logic                     sym_erased;
    logic                     est_rejected;
    logic                     truncated;
    logic [6:0]               reserved;
    logic                     first;
    logic [LLRS_PER_BEAT-1:0] erase;
  } axis_user_t;

  localparam int unsigned AXIS_USER_W = $bits(axis_user_t);
  localparam int unsigned SYM_BEATS_MAX = 222;
  localparam int unsigned SYM_BEATS_W = 8;

  typedef struct packed {
    logic [AXIS_DATA_W-1:0] data;
    axis_user_t             user;
    logic                   last;
  } llr_beat_t;

  // ==========================================================================
  // Configuration, one group per unit
  // ==========================================================================

  typedef struct packed {
    logic [11:0] gain;
    logic [3:0]  dc_shift;
    logic        dc_enable;
    logic        gain_step_enable;
    logic [11:0] gain_high;
    logic [11:0] gain_low;
    logic [15:0] gain_settle;
  } cfg_cond_t;

  typedef struct packed {
    logic [15:0] threshold;
    logic [7:0]  plateau_min;
  } cfg_det_t;

  typedef struct packed {
    logic        window_enable;
    logic [15:0] im_beta_max;
    logic [15:0] image_max;
    logic [15:0] spread_max;
    logic [15:0] offset_max;
    logic [7:0]  weak_shift;
  } cfg_est_t;

  typedef struct packed {
    logic                enable;
    logic [N_DATA_W-1:0] n_data;
    logic [5:0]          mod_mask;
    logic [7:0]          backoff;
    logic [3:0]          holdover_max;
    logic [3:0]          hdr_fail_max;
    logic [7:0]          evm_loss_count;
    logic [23:0]         watchdog;
  } cfg_ctrl_t;

  typedef struct packed {
    logic [EVM_W-1:0] evm_erase;
    logic [EVM_W-1:0] evm_loss;
    logic [5:0]       min_pilots;
    logic [4:0]       loop_kp;
    logic [4:0]       loop_ki;
    logic             smooth_enable;
    logic             timing_enable;
    logic [3:0]       timing_kt;
    logic [3:0]       timing_kr;
  } cfg_eq_t;

  typedef struct packed {
    logic [DC_GUARD_W-1:0] dc_guard;
    logic [7:0]            llr_scale;
  } cfg_dmp_t;

  typedef struct packed {
    cfg_cond_t cond;
    cfg_det_t  det;
    cfg_est_t  est;
    cfg_ctrl_t ctrl;
    cfg_eq_t   eq;
    cfg_dmp_t  dmp;
  } cfg_t;

  // The units behind the delay line keep one copy of their groups per
  // superframe in flight, selected by the low bits of sf_seq.
  localparam int unsigned SF_CFG_W = 2;
  localparam int unsigned SF_CFGS = 1 << SF_CFG_W;

  // ==========================================================================
  // Events, one cycle each, counted and logged by the registers
  // ==========================================================================

  typedef struct packed {
    logic [LANES-1:0] sat_lanes;
    logic             gain_step;
    logic             sync_found;
    logic             est_done;
    logic             est_rejected;
    logic             dly_corrected;
    logic             dly_uncorrectable;
    logic             fft_overflow;
    logic             ch_corrected;
    logic             ch_uncorrectable;
    logic             ch_refresh_skipped;
    logic             sym_erased;
    logic             hdr_ok;
    logic             hdr_fail;
    logic             slip;
    logic             sym_delivered;
    logic             sym_dropped;
    logic             lock_lost;
    logic             watchdog;
  } events_t;

  typedef struct packed {
    ctrl_state_e             state;
    logic [SF_SEQ_W-1:0]     sf_seq;
    est_result_t             est;
    logic [EVM_W-1:0]        evm;
    logic signed [NCO_W-1:0] loop_delta;
  } status_t;

endpackage
