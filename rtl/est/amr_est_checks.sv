// ============================================================================
// amr_est_checks.sv : sanity checks of an estimate
// ============================================================================

module amr_est_checks
  import amr_pkg::*;
#(
    parameter int unsigned COUNT_W     = 10,
    parameter int unsigned VAL_W       = 16,
    parameter int unsigned PROD_W      = 33,
    parameter int unsigned POWER_SUM_W = 33,
    parameter int unsigned EPS16_W     = 24,
    parameter int unsigned MIN_TONES   = 64
) (
    input  logic                          clk,
    input  cfg_est_t                      cfg,
    input  logic                          post_check_spread_unit,
    input  logic                          post_check_spread_limit,
    input  logic                          post_check_compare,
    input  logic                          capture_post_flagged,
    input  logic                          bins_post_overflow,
    input  logic        [       PROD_W:0] post_check_rho0_power,
    input  logic        [      COUNT_W:0] post_check_count,
    input  logic        [POWER_SUM_W-1:0] post_check_rho_power,
    input  logic signed [      VAL_W-1:0] post_check_beta_im,
    input  logic        [       PROD_W:0] post_check_beta_power,
    input  logic signed [    EPS16_W-1:0] offset_check_coarse16,
    input  logic signed [    EPS16_W-1:0] offset_check_hat16,
    input  logic                          edge_check_branch,
    output est_reject_t                   check_post_reject
);

  localparam int unsigned SPREAD_W = 24;
  localparam int unsigned LIMIT_W = SPREAD_W + COUNT_W + 1;

  logic        [SPREAD_W-1:0] spread_unit_q;
  logic        [ LIMIT_W-1:0] spread_limit_q;
  logic                       spread_fail_q;
  logic        [ EPS16_W-1:0] offset_abs_q;
  logic signed [ EPS16_W-1:0] offset_error;
  logic signed [ EPS16_W-1:0] offset_error_neg;
  logic        [   VAL_W+1:0] beta_im_abs;
  logic                       cfg_unused;

  assign offset_error     = offset_check_coarse16 - offset_check_hat16;
  assign offset_error_neg = offset_check_hat16 - offset_check_coarse16;
  assign cfg_unused       = ^{cfg.window_enable, cfg.weak_shift};

  // ==========================================================================
  // Spread and offset
  // ==========================================================================

  // Spread test: sum |rho|^2 against n (spread_max + |beta0|^2), in Q.18
  always_ff @(posedge clk) begin
    if (post_check_spread_unit) begin
      spread_unit_q <= (SPREAD_W'(cfg.spread_max) << 2) + SPREAD_W'(post_check_rho0_power >> 10);
    end
    if (post_check_spread_limit) begin
      spread_limit_q <= spread_unit_q * post_check_count;
    end
    if (post_check_compare) begin
      spread_fail_q <= LIMIT_W'(post_check_rho_power) > spread_limit_q;
      offset_abs_q  <= offset_error[EPS16_W-1] ? offset_error_neg : offset_error;
    end
  end

  // ==========================================================================
  // Reject bits
  // ==========================================================================

  assign beta_im_abs = post_check_beta_im < 0 ? (VAL_W + 2)'(-post_check_beta_im)
                                              : (VAL_W + 2)'(post_check_beta_im);

  always_comb begin
    check_post_reject.im_beta    = (beta_im_abs << 2) > (VAL_W + 2)'(cfg.im_beta_max);
    check_post_reject.image      = post_check_beta_power > ((PROD_W + 1)'(cfg.image_max) << 12);
    check_post_reject.spread     = spread_fail_q;
    check_post_reject.offset     = offset_abs_q > (EPS16_W'(cfg.offset_max) << 4);
    check_post_reject.flagged    = capture_post_flagged || bins_post_overflow;
    check_post_reject.weak_tones = post_check_count < (COUNT_W + 1)'(MIN_TONES);
    check_post_reject.branch     = edge_check_branch;
  end

endmodule
