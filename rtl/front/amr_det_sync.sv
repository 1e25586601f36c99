// ============================================================================
// amr_det_sync.sv : peak chain, coarse offset and sync decision
// ============================================================================

module amr_det_sync
  import amr_pkg::*;
  import amr_det_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  advance,
    input  logic                                  lag_armed,
    input  logic                                  lag_ended,
    input  logic                                  peak_valid,
    input  det_peak_t                             peak,
    input  logic      [  LANES-1:0][METRIC_W-1:0] metric_lanes,
    input  logic      [  LANES-1:0][METRIC_W-1:0] pair_lanes,
    input  logic      [CYCLE_W-1:0]               metric_index,
    input  logic                                  first_found,
    input  logic      [CYCLE_W-1:0]               first_end_stamp,
    input  logic      [ LANE_W-1:0]               first_end_lane,
    input  logic      [CYCLE_W-1:0]               fill_stamp,
    input  logic      [CYCLE_W-1:0]               fill_next_stamp,
    output logic                                  fill_valid,
    output logic      [ LANE_W-1:0]               fill_lane,
    output logic                                  det_valid,
    output det_sync_t                             det_sync
);

  // ==========================================================================
  // Widths and constants
  // ==========================================================================

  localparam int unsigned CHAIN_W = 4;
  localparam int unsigned SPACE_W = CYCLE_W + LANE_W;
  localparam int unsigned PROD_W = 2 * XC_W;
  localparam int unsigned LAG_W = PROD_W + 1;
  localparam int unsigned CHANGE_W = LAG_W + 1;
  localparam int unsigned CORDIC_W = 18;
  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned DISCARD_W = 6;
  localparam int unsigned DIFF_W = COARSE_W + 2;

  localparam logic [SPACE_W-1:0] SPACE_EXACT = SPACE_W'(SYNC_SEG_LEN);
  localparam logic [SPACE_W-1:0] SPACE_LOW = SPACE_W'(SYNC_SEG_LEN - 2);
  localparam logic [SPACE_W-1:0] SPACE_HIGH = SPACE_W'(SYNC_SEG_LEN + 2);

  // While the plateau holds, the peak of a period can move to an echo of
  // similar level anywhere in the prefix, or a period can pass without a
  // peak. Any spacing up to four periods then links when the new peak lies
  // within a factor of two of the chain level, and counts as the nearest
  // whole number of periods, so that the chain length follows the time the
  // sync has run.
  localparam int unsigned MOVED_PERIODS = 4;
  localparam logic [SPACE_W-1:0] SPACE_MOVED = SPACE_W'(MOVED_PERIODS * SYNC_SEG_LEN + 2);
  localparam int unsigned PERIOD_SHIFT = $clog2(SYNC_SEG_LEN);
  localparam int unsigned STEP_W = $clog2(MOVED_PERIODS) + 1;
  // A chain keeps its latest periods. The count stops at 14, and the phase
  // sums hold the latest 13 peaks, so that a periodic run ahead of a sync
  // (a lone sync slot, or decaying peaks of the slots before) neither
  // restarts the chain inside the sync nor bends its offset.
  localparam logic [CHAIN_W-1:0] CHAIN_MAX = CHAIN_W'(14);
  localparam logic [CHAIN_W-1:0] CHAIN_MIN = CHAIN_W'(5);
  localparam int unsigned SUM_PEAKS = 13;

  // When no peak comes one period after the last chain peak, a fill takes
  // its place, so that the end test still runs there. Over two paths of
  // similar level 96 to 160 samples apart with the chain on the later one,
  // the first path's pair masks the later path's last segment. A fill needs
  // an armed chain of two, and at most two follow each other. A real peak
  // less than a window side after a fill replaces it.
  localparam int unsigned FILL_MAX = 2;
  localparam logic [CHAIN_W-1:0] FILL_CHAIN_MIN = CHAIN_W'(2);
  localparam logic [CYCLE_W-1:0] FILL_GAP = CYCLE_W'(PERIOD_BEATS + FILL_LATE);
  localparam logic [SPACE_W-1:0] FILL_NEAR = SPACE_W'((PEAK_SIDE + 1) * LANES);
  localparam int unsigned HOLDOFF_W = 10;

  // After a sync, the decaying period sum and the pair's own tones 8m (a
  // weaker copy of the segment) can form a chain of their own. For the
  // length of the pair after a report, a chain must reach 3/8 of the level
  // of the reported sync.
  localparam logic [HOLDOFF_W-1:0] HOLDOFF_BEATS = HOLDOFF_W'(640);

  // Results of requests issued before a chain restarts, or before its sums
  // lose their last lag-256 term, come back within this many cycles and are
  // dropped. The next request of the chain is issued later.
  localparam logic [DISCARD_W-1:0] DISCARD_CYCLES = DISCARD_W'(40);

  // Eight subcarriers in COARSE_FRAC units, the alias step of the lag-256 phase
  localparam logic signed [DIFF_W-1:0] ALIAS_STEP = DIFF_W'(8 << COARSE_FRAC);
  localparam logic signed [DIFF_W-1:0] HALF_ALIAS = DIFF_W'(4 << COARSE_FRAC);

  // Angle to subcarriers: a full turn is 8 (lag 256) or 16 (lag 128)
  // subcarriers, rounded to COARSE_FRAC fraction bits
  localparam int LAG_SHIFT = ANGLE_W - 3 - COARSE_FRAC;
  localparam int SPLIT_SHIFT = ANGLE_W - 4 - COARSE_FRAC;

  // End test. The pair that follows a sync starts with a known prefix. Its
  // correlation 128 samples after the sync end has a median of 1.5e5 at
  // 10 dB SNR, against a noise mean of 3,744 and 6,055 where the sync goes
  // on. 2^16 (256 in metric units) passes alone, and half of that passes
  // when the metric one period after the peak is below 7/16 of the level or
  // the lag-256 correlation of that period has fallen.
  localparam int unsigned END_NUM = 7;
  localparam int unsigned END_SHIFT = 4;
  localparam logic [METRIC_W-1:0] PAIR_HIGH = METRIC_W'(256);
  localparam logic [METRIC_W-1:0] PAIR_LOW = METRIC_W'(128);

  // The pair correlation must also lead the metric one period after the
  // peak by a quarter of the level, or reach 7/4 of that metric, or the
  // lag-256 correlation of that period must have fallen (lag_ended). A peak
  // one period before the strongest path's last one meets the pair of a path
  // up to 256 samples ahead while the sync still runs, and fails all three.
  // The ratio test keeps a true end whose next metric is lifted by an echo 31
  // to 40 samples behind or by phase noise, and the lag test one whose level
  // is split between two paths of similar power.
  localparam int unsigned END_W = METRIC_W + 3;
  localparam int unsigned RATIO_NUM = 7;

  // Level rule after a report
  localparam int unsigned HOLD_NUM = 3;
  localparam int unsigned HOLD_SHIFT = 3;

  // The pair repeats its prefix 2,048 and 4,096 samples after the sync end,
  // in T1 and T2, and the weak copy of the segment in the pair can chain up
  // to either repeat. No end test passes whose peak lies within a period of
  // those two points after the reported peak, on any path of the channel.
  localparam int unsigned REPEAT_BEATS = FFT_N / LANES;
  localparam logic [HOLDOFF_W-1:0] SHADOW1_LOW = HOLDOFF_BEATS - HOLDOFF_W'(REPEAT_BEATS + PERIOD_BEATS);
  localparam logic [HOLDOFF_W-1:0] SHADOW1_HIGH = HOLDOFF_BEATS - HOLDOFF_W'(REPEAT_BEATS - PERIOD_BEATS);
  localparam logic [HOLDOFF_W-1:0] SHADOW2_LOW = HOLDOFF_BEATS - HOLDOFF_W'(2 * REPEAT_BEATS + PERIOD_BEATS);
  localparam logic [HOLDOFF_W-1:0] SHADOW2_HIGH = HOLDOFF_BEATS - HOLDOFF_W'(2 * REPEAT_BEATS - PERIOD_BEATS);

  typedef struct packed {
    logic signed [ACC_W-1:0] re;
    logic signed [ACC_W-1:0] im;
  } acc_t;

  typedef struct packed {
    logic signed [PROD_W-1:0] re;
    logic signed [PROD_W-1:0] im;
  } prod_t;

  typedef struct packed {
    logic signed [LAG_W-1:0] re;
    logic signed [LAG_W-1:0] im;
  } lag_t;

  typedef struct packed {
    logic signed [CHANGE_W-1:0] re;
    logic signed [CHANGE_W-1:0] im;
  } change_t;

  typedef struct packed {
    logic signed [CORDIC_W-1:0] re;
    logic signed [CORDIC_W-1:0] im;
  } vec_t;

  typedef struct packed {
    logic [CYCLE_W-1:0]         target;
    logic [LANE_W-1:0]          lane;
    logic [CYCLE_W-1:0]         end_stamp;
    logic [LANE_W-1:0]          end_lane;
    logic [METRIC_W-1:0]        level;
    logic [CHAIN_W-1:0]         chain;
    logic                       coarse_ok;
    logic signed [COARSE_W-1:0] coarse;
  } pend_t;

  // x conj(y)
  function automatic prod_t mul_conj(input xc_t x, input xc_t y);
    prod_t p;
    p.re = PROD_W'(x.re * y.re) + PROD_W'(x.im * y.im);
    p.im = PROD_W'(x.im * y.re) - PROD_W'(x.re * y.im);
    return p;
  endfunction

  // Right shift that brings both parts into the CORDIC input range
  function automatic logic [SHIFT_W-1:0] fit_shift(input acc_t v);
    logic [  ACC_W-1:0] span;
    logic [SHIFT_W-1:0] shift;
    span  = unsigned'((v.re[ACC_W-1] ? ~v.re : v.re) | (v.im[ACC_W-1] ? ~v.im : v.im));
    shift = '0;
    for (int unsigned b = CORDIC_W - 1; b < ACC_W; b++) begin
      if (span[b]) shift = SHIFT_W'(b - CORDIC_W + 2);
    end
    return shift;
  endfunction

  // ==========================================================================
  // Chain
  // ==========================================================================

  logic                prev_valid_q;
  logic [ CYCLE_W-1:0] prev_index_q;
  logic [  LANE_W-1:0] prev_lane_q;
  xc_t                 prev_head_q;
  xc_t                 prev_tail_q;
  logic [ CHAIN_W-1:0] chain_q;
  logic [METRIC_W-1:0] level_q;
  logic [ SPACE_W-1:0] spacing;
  logic                prev_fill_q;
  logic [         1:0] fill_count_q;
  logic                centre_new_q;
  logic                fill_near;
  logic [ CHAIN_W-1:0] chain_fill;
  logic [ SPACE_W-1:0] spacing_link;
  logic [ CHAIN_W-1:0] chain_base;
  logic                link;
  logic                exact;
  logic                level_near;
  logic [ CHAIN_W-1:0] chain_step;
  logic [   CHAIN_W:0] chain_sum;
  logic [ CHAIN_W-1:0] chain_next;
  logic [METRIC_W-1:0] level_next;
  logic                end_pass;

  assign spacing    = {peak.index - prev_index_q, LANE_W'(0)} + SPACE_W'(peak.lane)
                    - SPACE_W'(prev_lane_q);
  // A peak close after a fill is measured from the chain entry before it
  assign fill_near = prev_fill_q && spacing < FILL_NEAR;
  assign spacing_link = fill_near ? spacing + SPACE_W'(SYNC_SEG_LEN) : spacing;
  assign chain_base = fill_near ? chain_q - 1'b1 : chain_q;
  assign level_near = {1'b0, peak.metric, 1'b0} >= {2'b00, level_q}
                    && {1'b0, peak.metric} <= {level_q, 1'b0};
  // A peak that comes with a passing end test starts a new chain, because
  // the report clears the one it would join.
  assign link       = prev_valid_q && !end_pass
                    && (spacing_link >= SPACE_LOW && spacing_link <= SPACE_HIGH
                        || lag_armed && level_near && spacing_link <= SPACE_MOVED);
  assign exact = link && spacing_link == SPACE_EXACT && !prev_fill_q;
  // Nearest whole number of periods, from the bits of a linked spacing
  assign chain_step = CHAIN_W'(spacing_link[PERIOD_SHIFT+:STEP_W])
                    + CHAIN_W'(spacing_link[PERIOD_SHIFT-1]);
  assign chain_sum = {1'b0, chain_base} + {1'b0, chain_step};
  assign chain_next = !link ? CHAIN_W'(1)
                    : chain_sum > {1'b0, CHAIN_MAX} ? CHAIN_MAX
                    : chain_sum[CHAIN_W-1:0];
  assign chain_fill = chain_q == CHAIN_MAX ? CHAIN_MAX : chain_q + 1'b1;
  assign level_next = link ? METRIC_W'(({1'b0, level_q} + {1'b0, peak.metric}) >> 1) : peak.metric;

  // Fill one period after the last chain entry, two beats after the centre
  // has passed it without a peak
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      centre_new_q <= 1'b0;
    end else begin
      centre_new_q <= advance;
    end
  end

  assign fill_valid = centre_new_q && !peak_valid && !end_pass && prev_valid_q && lag_armed
                    && chain_q >= FILL_CHAIN_MIN && fill_count_q < 2'(FILL_MAX)
                    && peak.index - prev_index_q == FILL_GAP;
  assign fill_lane = prev_lane_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
      prev_index_q <= '0;
      prev_lane_q  <= '0;
      prev_fill_q  <= 1'b0;
      fill_count_q <= '0;
      chain_q      <= '0;
      level_q      <= '0;
    end else if (peak_valid) begin
      prev_valid_q <= 1'b1;
      prev_index_q <= peak.index;
      prev_lane_q  <= peak.lane;
      prev_fill_q  <= 1'b0;
      fill_count_q <= '0;
      chain_q      <= chain_next;
      level_q      <= level_next;
    end else if (fill_valid) begin
      prev_index_q <= prev_index_q + CYCLE_W'(PERIOD_BEATS);
      prev_fill_q  <= 1'b1;
      fill_count_q <= fill_count_q + 1'b1;
      chain_q      <= chain_fill;
    end else if (end_pass) begin
      prev_valid_q <= 1'b0;
      prev_fill_q  <= 1'b0;
      fill_count_q <= '0;
      chain_q      <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (peak_valid) begin
      prev_head_q <= peak.head;
      prev_tail_q <= peak.tail;
    end
  end

  // ==========================================================================
  // Phase sums
  // ==========================================================================

  // The lag-256 sum pairs each half with the same half one period earlier,
  // and the lag-128 sum pairs the tail with the head of the same period.
  // Both run over the latest SUM_PEAKS peaks of the chain. The terms of each
  // peak are kept and taken off again when the peak leaves, and the lag-256
  // term of the oldest peak is already off, because it links to a peak that
  // has gone.
  logic                  lag_window;
  logic  [SUM_PEAKS-3:0] hist_exact_q;
  logic  [SUM_PEAKS-1:0] hist_valid_q;
  lag_t  [SUM_PEAKS-2:0] hist_lag_q;
  prod_t [SUM_PEAKS-1:0] hist_split_q;

  // The sums hold a lag-256 term after this peak
  assign lag_window = exact || |hist_exact_q;

  logic  acc_event_q;
  logic  acc_restart_q;
  logic  acc_exact_q;
  logic  acc_request_q;
  prod_t prod_head_q;
  prod_t prod_tail_q;
  prod_t prod_split_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_event_q <= 1'b0;
    end else begin
      acc_event_q <= peak_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (peak_valid) begin
      acc_restart_q <= !link;
      acc_exact_q   <= exact;
      acc_request_q <= link && lag_window;
      prod_head_q   <= mul_conj(peak.head, prev_head_q);
      prod_tail_q   <= mul_conj(peak.tail, prev_tail_q);
      prod_split_q  <= mul_conj(peak.tail, peak.head);
    end
  end

  logic  sum_event_q;
  logic  sum_restart_q;
  logic  sum_exact_q;
  logic  sum_request_q;
  lag_t  lag_inc_q;
  prod_t split_inc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_event_q <= 1'b0;
    end else begin
      sum_event_q <= acc_event_q;
    end
  end

  // Terms leaving the sums. The history does not change between a peak
  // and its increment stage.
  lag_t  lag_out;
  prod_t split_out;

  assign lag_out   = hist_valid_q[SUM_PEAKS-2] ? hist_lag_q[SUM_PEAKS-2] : '0;
  assign split_out = hist_valid_q[SUM_PEAKS-1] ? hist_split_q[SUM_PEAKS-1] : '0;

  // Only a link of exactly one period has a lag-256 term. The change of
  // each sum is formed here with the term that leaves, so the sum itself
  // takes a single add.
  lag_t    lag_term;
  change_t lag_change_q;
  change_t split_change_q;

  assign lag_term.re = acc_exact_q ? LAG_W'(prod_head_q.re) + LAG_W'(prod_tail_q.re) : '0;
  assign lag_term.im = acc_exact_q ? LAG_W'(prod_head_q.im) + LAG_W'(prod_tail_q.im) : '0;

  always_ff @(posedge clk) begin
    if (acc_event_q) begin
      sum_restart_q     <= acc_restart_q;
      sum_exact_q       <= acc_exact_q;
      sum_request_q     <= acc_request_q;
      lag_inc_q         <= lag_term;
      split_inc_q       <= prod_split_q;
      lag_change_q.re   <= CHANGE_W'(lag_term.re) - CHANGE_W'(lag_out.re);
      lag_change_q.im   <= CHANGE_W'(lag_term.im) - CHANGE_W'(lag_out.im);
      split_change_q.re <= CHANGE_W'(prod_split_q.re) - CHANGE_W'(split_out.re);
      split_change_q.im <= CHANGE_W'(prod_split_q.im) - CHANGE_W'(split_out.im);
    end
  end

  // Terms history
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid_q <= '0;
      hist_exact_q <= '0;
    end else if (sum_event_q) begin
      if (sum_restart_q) begin
        hist_valid_q <= SUM_PEAKS'(1);
        hist_exact_q <= '0;
      end else begin
        hist_valid_q <= {hist_valid_q[SUM_PEAKS-2:0], 1'b1};
        hist_exact_q <= {hist_exact_q[SUM_PEAKS-4:0], sum_exact_q};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sum_event_q) begin
      hist_lag_q   <= {hist_lag_q[SUM_PEAKS-3:0], lag_inc_q};
      hist_split_q <= {hist_split_q[SUM_PEAKS-2:0], split_inc_q};
    end
  end

  // Sums
  acc_t lag_sum_q;
  acc_t split_sum_q;
  logic norm_event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_event_q <= 1'b0;
    end else begin
      norm_event_q <= sum_event_q && sum_request_q;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_event_q) begin
      if (sum_restart_q) begin
        lag_sum_q      <= '0;
        split_sum_q.re <= ACC_W'(split_inc_q.re);
        split_sum_q.im <= ACC_W'(split_inc_q.im);
      end else begin
        lag_sum_q.re   <= lag_sum_q.re + ACC_W'(lag_change_q.re);
        lag_sum_q.im   <= lag_sum_q.im + ACC_W'(lag_change_q.im);
        split_sum_q.re <= split_sum_q.re + ACC_W'(split_change_q.re);
        split_sum_q.im <= split_sum_q.im + ACC_W'(split_change_q.im);
      end
    end
  end

  // ==========================================================================
  // Normalization and angle requests
  // ==========================================================================

  logic                       shift_event_q;
  logic        [ SHIFT_W-1:0] lag_shift_q;
  logic        [ SHIFT_W-1:0] split_shift_q;
  acc_t                       lag_hold_q;
  acc_t                       split_hold_q;
  logic                       issue_lag_q;
  logic                       issue_split_q;
  vec_t                       lag_vec_q;
  vec_t                       split_vec_q;
  logic                       cordic_in_valid;
  logic signed [CORDIC_W-1:0] cordic_in_x;
  logic signed [CORDIC_W-1:0] cordic_in_y;
  logic                       cordic_out_valid;
  logic        [  CORDIC_W:0] cordic_mag_unused;
  logic signed [ ANGLE_W-1:0] cordic_out_angle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_event_q <= 1'b0;
      issue_lag_q   <= 1'b0;
      issue_split_q <= 1'b0;
    end else begin
      shift_event_q <= norm_event_q;
      issue_lag_q   <= shift_event_q;
      issue_split_q <= issue_lag_q;
    end
  end

  always_ff @(posedge clk) begin
    if (norm_event_q) begin
      lag_shift_q   <= fit_shift(lag_sum_q);
      split_shift_q <= fit_shift(split_sum_q);
      lag_hold_q    <= lag_sum_q;
      split_hold_q  <= split_sum_q;
    end
  end

  always_ff @(posedge clk) begin
    if (shift_event_q) begin
      lag_vec_q.re   <= CORDIC_W'(lag_hold_q.re >>> lag_shift_q);
      lag_vec_q.im   <= CORDIC_W'(lag_hold_q.im >>> lag_shift_q);
      split_vec_q.re <= CORDIC_W'(split_hold_q.re >>> split_shift_q);
      split_vec_q.im <= CORDIC_W'(split_hold_q.im >>> split_shift_q);
    end
  end

  // The lag-256 vector goes in first and the lag-128 vector one cycle later.
  assign cordic_in_valid = issue_lag_q || issue_split_q;
  assign cordic_in_x     = issue_lag_q ? lag_vec_q.re : split_vec_q.re;
  assign cordic_in_y     = issue_lag_q ? lag_vec_q.im : split_vec_q.im;

  amr_cordic_vec #(
      .IN_W (CORDIC_W),
      .ANG_W(ANGLE_W)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cordic_in_valid),
      .in_x     (cordic_in_x),
      .in_y     (cordic_in_y),
      .out_valid(cordic_out_valid),
      .out_mag  (cordic_mag_unused),
      .out_angle(cordic_out_angle)
  );

  // ==========================================================================
  // Coarse offset
  // ==========================================================================

  // The lag-256 angle gives the offset modulo 8 subcarriers and the lag-128
  // angle, though noisier, picks the branch. Only the side that keeps the
  // result inside the acquisition range is tried.
  logic                        second_q;
  logic        [DISCARD_W-1:0] discard_q;
  logic signed [  ANGLE_W-1:0] lag_angle_q;
  logic signed [    ANGLE_W:0] lag_round;
  logic signed [    ANGLE_W:0] split_round;
  logic signed [ COARSE_W-1:0] eps_lag;
  logic signed [   DIFF_W-1:0] eps_split;
  logic signed [   DIFF_W-1:0] eps_wide;
  logic signed [   DIFF_W-1:0] eps_diff;
  logic signed [ COARSE_W-1:0] coarse_q;
  logic                        coarse_valid_q;
  logic                        coarse_expire;

  assign coarse_expire = peak_valid && !(link && lag_window);
  assign lag_round     = (ANGLE_W + 1)'(lag_angle_q) + (ANGLE_W + 1)'(1 << (LAG_SHIFT - 1));
  assign split_round   = (ANGLE_W + 1)'(cordic_out_angle) + (ANGLE_W + 1)'(1 << (SPLIT_SHIFT - 1));
  assign eps_lag       = COARSE_W'(lag_round >>> LAG_SHIFT);
  assign eps_split     = DIFF_W'(split_round >>> SPLIT_SHIFT);
  assign eps_wide      = DIFF_W'(eps_lag);
  assign eps_diff      = eps_split - eps_wide;

  always_ff @(posedge clk) begin
    if (cordic_out_valid && !second_q) begin
      lag_angle_q <= cordic_out_angle;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_q       <= 1'b0;
      discard_q      <= '0;
      coarse_valid_q <= 1'b0;
      coarse_q       <= '0;
    end else begin
      if (cordic_out_valid) second_q <= !second_q;

      if (coarse_expire) discard_q <= DISCARD_CYCLES;
      else if (discard_q != '0) discard_q <= discard_q - 1'b1;

      if (coarse_expire || end_pass) begin
        coarse_valid_q <= 1'b0;
      end else if (cordic_out_valid && second_q && discard_q == '0) begin
        coarse_valid_q <= 1'b1;
        if (eps_lag > 0 && eps_diff < -HALF_ALIAS) coarse_q <= COARSE_W'(eps_wide - ALIAS_STEP);
        else if (eps_lag < 0 && eps_diff > HALF_ALIAS) coarse_q <= COARSE_W'(eps_wide + ALIAS_STEP);
        else coarse_q <= eps_lag;
      end
    end
  end

  // ==========================================================================
  // End test
  // ==========================================================================

  // Each peak is checked one period later. The last peak of the sync is
  // followed by the pair, and its coarse offset is the one formed from the
  // peaks before it, which is ready by then.
  logic                           pend_valid_q;
  pend_t                          pend_q;
  logic                           check;
  logic  [          METRIC_W-1:0] metric_next;
  logic  [METRIC_W+END_SHIFT-1:0] next_scaled;
  logic  [METRIC_W+END_SHIFT-1:0] level_scaled;
  logic                           level_strong;
  logic  [          METRIC_W-1:0] pair_next;
  logic  [             END_W-1:0] pair_lead;
  logic  [             END_W-1:0] next_lead;
  logic  [             END_W-1:0] next_ratio;
  logic                           end_shape;
  logic  [         HOLDOFF_W-1:0] holdoff_q;
  logic  [          METRIC_W-1:0] last_level_q;
  logic                           pair_shadow;

  assign check = pend_valid_q && advance && metric_index == pend_q.target;
  assign metric_next = metric_lanes[pend_q.lane];
  assign next_scaled = {metric_next, END_SHIFT'(0)};
  assign level_scaled = (METRIC_W + END_SHIFT)'(pend_q.level * END_NUM);
  assign level_strong = {pend_q.level, HOLD_SHIFT'(0)}
                      >= (METRIC_W + HOLD_SHIFT)'(last_level_q * HOLD_NUM);
  assign pair_next = pair_lanes[pend_q.lane];
  assign pair_lead = {1'b0, pair_next, 2'b00};
  assign next_lead = END_W'({metric_next, 2'b00}) + END_W'(pend_q.level);
  assign next_ratio = END_W'(metric_next * RATIO_NUM);
  assign end_shape    = (pair_next >= PAIR_HIGH
                       || (pair_next >= PAIR_LOW && (next_scaled < level_scaled || lag_ended)))
                      && (pair_lead >= next_lead || pair_lead >= next_ratio || lag_ended);
  assign pair_shadow  = holdoff_q >= SHADOW1_LOW && holdoff_q <= SHADOW1_HIGH
                      || holdoff_q >= SHADOW2_LOW && holdoff_q <= SHADOW2_HIGH;
  assign end_pass     = check && lag_armed && end_shape && pend_q.chain >= CHAIN_MIN
                      && pend_q.coarse_ok && (holdoff_q == '0 || level_strong) && !pair_shadow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holdoff_q    <= '0;
      last_level_q <= '0;
    end else if (end_pass) begin
      holdoff_q    <= HOLDOFF_BEATS;
      last_level_q <= pend_q.level;
    end else if (advance && holdoff_q != '0) begin
      holdoff_q <= holdoff_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= 1'b0;
      pend_q       <= '0;
    end else if (peak_valid) begin
      pend_valid_q     <= 1'b1;
      pend_q.target    <= peak.index + CYCLE_W'(PERIOD_BEATS);
      pend_q.lane      <= peak.lane;
      pend_q.end_stamp <= peak.end_stamp;
      pend_q.end_lane  <= peak.end_lane;
      pend_q.level     <= level_next;
      pend_q.chain     <= chain_next;
      pend_q.coarse_ok <= link && coarse_valid_q;
      pend_q.coarse    <= coarse_q;
    end else if (fill_valid) begin
      pend_valid_q     <= 1'b1;
      pend_q.target    <= prev_index_q + CYCLE_W'(2 * PERIOD_BEATS);
      pend_q.lane      <= prev_lane_q;
      pend_q.end_stamp <= prev_lane_q == LANE_W'(LANES - 1) ? fill_next_stamp : fill_stamp;
      pend_q.end_lane  <= prev_lane_q + 1'b1;
      pend_q.level     <= level_q;
      pend_q.chain     <= chain_fill;
      pend_q.coarse_ok <= coarse_valid_q;
      pend_q.coarse    <= coarse_q;
    end else if (check) begin
      pend_valid_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Report
  // ==========================================================================


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_valid <= 1'b0;
      det_sync  <= '0;
    end else begin
      det_valid <= end_pass;
      if (end_pass) begin
        det_sync.cycle  <= first_found ? first_end_stamp : pend_q.end_stamp;
        det_sync.lane   <= first_found ? first_end_lane : pend_q.end_lane;
        det_sync.coarse <= pend_q.coarse;
        det_sync.metric <= pend_q.level;
      end
    end
  end

endmodule
