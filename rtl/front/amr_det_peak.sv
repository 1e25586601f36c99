// ============================================================================
// amr_det_peak.sv : correlation metric, period sum and peak search
// ============================================================================

module amr_det_peak
  import amr_pkg::*;
  import amr_det_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  advance,
    input  xc_t       [  LANES-1:0]               xcorr_head,
    input  xc_t       [  LANES-1:0]               xcorr_tail,
    input  xc_t       [  LANES-1:0]               xcorr_pair,
    input  logic      [CYCLE_W-1:0]               xcorr_stamp,
    input  logic      [CYCLE_W-1:0]               xcorr_index,
    output logic                                  peak_valid,
    output det_peak_t                             peak,
    output logic      [  LANES-1:0][METRIC_W-1:0] metric_lanes,
    output logic      [  LANES-1:0][METRIC_W-1:0] pair_lanes,
    output logic      [CYCLE_W-1:0]               metric_index,
    output logic                                  first_found,
    output logic      [CYCLE_W-1:0]               first_end_stamp,
    output logic      [ LANE_W-1:0]               first_end_lane
);

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int unsigned SQ_W = 2 * XC_W - 1;
  localparam int unsigned M_W = SQ_W + 2;
  localparam int unsigned WINDOW = 2 * PEAK_SIDE + 1;
  localparam int unsigned PTR_W = $clog2(PERIOD_BEATS);
  localparam int unsigned PRIME_W = 8;

  // Beats from the first input until every delay and the peak window hold
  // real data
  localparam int unsigned PRIME_BEATS = HALF_BEATS + 2 * PERIOD_BEATS + WINDOW + 8;

  // Beats after which every slot of the period delay holds a sum of known
  // metrics: the sign window and head delay fill in 33 beats, the pipeline
  // takes 6 and the delay 32.
  localparam int unsigned SUM_OPEN = HALF_BEATS + 2 * PERIOD_BEATS;
  localparam int unsigned PERIOD_W = LANES * PSUM_W;
  localparam logic [PTR_W-1:0] READ_AHEAD = PTR_W'(2'd2);

  typedef logic [LANES-1:0][PSUM_W-1:0] psum_lanes_t;

  // Lobe ages, in beats behind the metric stage less two. The pair
  // correlation 128 samples after a lobe is at the metric stage at age
  // PAIR_AGE, and a peak is checked by the end test at age END_AGE, when
  // the lobes 8 to 255 samples ahead of it are 31 to 61 beats old.
  localparam int unsigned PAIR_AGE = HALF_BEATS - 2;
  localparam int unsigned END_AGE = PERIOD_BEATS - 2;
  localparam int unsigned FIRST_FAR = END_AGE + PERIOD_BEATS - 1;

  // A first path reaches 1/8 of the peak's sum, and its pair correlation is
  // at least 192. The correlation has a noise mean near 15, and a first
  // path 6 dB below the strongest gives 300 to 530 at 15 dB SNR.
  localparam int unsigned FIRST_SHIFT = 3;
  localparam logic [METRIC_W-1:0] FIRST_PAIR = METRIC_W'(192);

  // Move of a lobe's end to the best pair correlation
  localparam logic signed [1:0] MOVE_EARLIER = -2'sd1;
  localparam logic signed [1:0] MOVE_NONE = 2'sd0;
  localparam logic signed [1:0] MOVE_LATER = 2'sd1;

  typedef struct packed {
    logic               found;
    logic               paired;
    logic signed [1:0]  move;
    logic [PSUM_W-1:0]  psum;
    logic [LANE_W-1:0]  lane;
    logic [CYCLE_W-1:0] stamp;
  } lobe_t;

  typedef struct packed {
    logic [PSUM_W-1:0]   psum;
    logic [LANE_W-1:0]   lane;
    logic [CYCLE_W-1:0]  index;
    logic [CYCLE_W-1:0]  stamp;
    xc_t                 head;
    xc_t                 tail;
    logic [METRIC_W-1:0] metric;
  } entry_t;

  // ==========================================================================
  // Priming
  // ==========================================================================

  logic [PRIME_W-1:0] prime_q;
  logic               primed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prime_q <= '0;
    end else if (advance && !primed) begin
      prime_q <= prime_q + 1'b1;
    end
  end

  assign primed = prime_q == PRIME_W'(PRIME_BEATS);

  // ==========================================================================
  // Head delay
  // ==========================================================================

  // The head half of the window ending 128 samples earlier pairs with the
  // tail half ending now, so together they cover the full segment.
  xc_t [HALF_BEATS-1:0][LANES-1:0] head_hist_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int unsigned k = 0; k < HALF_BEATS - 1; k++) head_hist_q[k] <= head_hist_q[k+1];
      head_hist_q[HALF_BEATS-1] <= xcorr_head;
    end
  end

  // ==========================================================================
  // Squares
  // ==========================================================================

  logic [LANES-1:0][3:0][SQ_W-1:0] square_q;
  logic [LANES-1:0][1:0][SQ_W-1:0] pair_square_q;
  xc_t [LANES-1:0] head_s1_q;
  xc_t [LANES-1:0] tail_s1_q;
  logic [CYCLE_W-1:0] stamp_s1_q;
  logic [CYCLE_W-1:0] index_s1_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        square_q[l][0] <= unsigned'(SQ_W'(head_hist_q[0][l].re * head_hist_q[0][l].re));
        square_q[l][1] <= unsigned'(SQ_W'(head_hist_q[0][l].im * head_hist_q[0][l].im));
        square_q[l][2] <= unsigned'(SQ_W'(xcorr_tail[l].re * xcorr_tail[l].re));
        square_q[l][3] <= unsigned'(SQ_W'(xcorr_tail[l].im * xcorr_tail[l].im));
        pair_square_q[l][0] <= unsigned'(SQ_W'(xcorr_pair[l].re * xcorr_pair[l].re));
        pair_square_q[l][1] <= unsigned'(SQ_W'(xcorr_pair[l].im * xcorr_pair[l].im));
      end
      head_s1_q  <= head_hist_q[0];
      tail_s1_q  <= xcorr_tail;
      stamp_s1_q <= xcorr_stamp;
      index_s1_q <= xcorr_index;
    end
  end

  // ==========================================================================
  // Metric
  // ==========================================================================

  logic [LANES-1:0][M_W-1:0] metric_full;
  logic [LANES-1:0][METRIC_W-1:0] metric_q;
  logic [LANES-1:0][M_W-1:0] pair_full;
  logic [LANES-1:0][METRIC_W-1:0] pair_q;
  xc_t [LANES-1:0] head_s2_q;
  xc_t [LANES-1:0] tail_s2_q;
  logic [CYCLE_W-1:0] stamp_s2_q;
  logic [CYCLE_W-1:0] index_s2_q;

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      metric_full[l] = M_W'(square_q[l][0]) + M_W'(square_q[l][1]) + M_W'(square_q[l][2])
                     + M_W'(square_q[l][3]);
      pair_full[l] = M_W'(pair_square_q[l][0]) + M_W'(pair_square_q[l][1]);
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        metric_q[l] <= metric_full[l][METRIC_SHIFT+:METRIC_W];
        pair_q[l]   <= pair_full[l][METRIC_SHIFT+:METRIC_W];
      end
      head_s2_q  <= head_s1_q;
      tail_s2_q  <= tail_s1_q;
      stamp_s2_q <= stamp_s1_q;
      index_s2_q <= index_s1_q;
    end
  end

  assign metric_lanes = metric_q;
  assign metric_index = index_s2_q;

  // ==========================================================================
  // Pair start delay
  // ==========================================================================

  // The pair correlation at the sync end plus 128 samples is checked
  // together with the metric one period after the peak, 16 beats later.
  logic [HALF_BEATS-1:0][LANES-1:0][METRIC_W-1:0] pair_hist_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int unsigned k = 0; k < HALF_BEATS - 1; k++) pair_hist_q[k] <= pair_hist_q[k+1];
      pair_hist_q[HALF_BEATS-1] <= pair_q;
    end
  end

  assign pair_lanes = pair_hist_q[0];

  // ==========================================================================
  // Sum over periods
  // ==========================================================================

  // sum(m) = metric(m) + 3/4 sum(m - 256) weights the earlier periods of
  // the sync, which steadies the peak position at low SNR. The 32-beat
  // delay is read two slots ahead of the write, so its data meets the
  // metric of the beat that follows the one being written.

  logic [PTR_W-1:0] period_ptr_q;
  logic [PERIOD_W-1:0] period_rdata;
  psum_lanes_t period_old;
  logic [LANES-1:0][PSUM_W-1:0] psum_q;
  logic sum_open;
  xc_t [LANES-1:0] head_s3_q;
  xc_t [LANES-1:0] tail_s3_q;
  logic [LANES-1:0][METRIC_W-1:0] metric_s3_q;
  logic [CYCLE_W-1:0] stamp_s3_q;
  logic [CYCLE_W-1:0] index_s3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_ptr_q <= '0;
    end else if (advance) begin
      period_ptr_q <= period_ptr_q + 1'b1;
    end
  end

  amr_ram_1r1w #(
      .DEPTH(PERIOD_BEATS),
      .WIDTH(PERIOD_W)
  ) u_period_ram (
      .clk  (clk),
      .we   (advance),
      .waddr(period_ptr_q),
      .wdata(PERIOD_W'(psum_q)),
      .re   (advance),
      .raddr(period_ptr_q + READ_AHEAD),
      .rdata(period_rdata)
  );

  // The loop through the delay is held open only once every slot has been
  // written from a known metric, so no unknown value can circulate.
  assign sum_open   = prime_q >= PRIME_W'(SUM_OPEN);
  assign period_old = sum_open ? psum_lanes_t'(period_rdata) : psum_lanes_t'(0);

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        psum_q[l] <= PSUM_W'(metric_q[l]) + period_old[l] - (period_old[l] >> 2);
      end
      metric_s3_q <= metric_q;
      head_s3_q   <= head_s2_q;
      tail_s3_q   <= tail_s2_q;
      stamp_s3_q  <= stamp_s2_q;
      index_s3_q  <= index_s2_q;
    end
  end

  // ==========================================================================
  // Lobes
  // ==========================================================================

  // A sample is a lobe when its sum exceeds the sample before it and is not
  // exceeded by the sample after it. The tests inside a beat are registered
  // with its sums, and only lane 7 waits for the next beat's lane 0. Each
  // beat keeps its largest lobe, the lower lane on a tie.
  typedef struct packed {
    logic              found;
    logic [PSUM_W-1:0] psum;
    logic [LANE_W-1:0] lane;
  } lobe_pick_t;

  function automatic lobe_pick_t lobe_larger(input lobe_pick_t lower, input lobe_pick_t upper);
    if (!upper.found) return lower;
    if (!lower.found) return upper;
    return upper.psum > lower.psum ? upper : lower;
  endfunction

  psum_lanes_t lobe_psum_q;
  logic [LANES-1:0] lobe_early_q;
  logic [CYCLE_W-1:0] lobe_stamp_q;
  logic [LANES-1:0] lobe_early;
  lobe_pick_t [LANES-1:0] lobe_lane;
  lobe_pick_t [LANES/2-1:0] lobe_pair;
  lobe_pick_t [LANES/4-1:0] lobe_quad;
  lobe_pick_t lobe_best;
  lobe_t lobe_new;

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      lobe_early[l] = psum_q[l] > (l == 0 ? lobe_psum_q[LANES-1] : psum_q[(l+LANES-1)%LANES])
                    && (l == LANES - 1 || psum_q[l] >= psum_q[(l+1)%LANES]);
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      lobe_psum_q  <= psum_q;
      lobe_early_q <= lobe_early;
      lobe_stamp_q <= stamp_s3_q;
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      lobe_lane[l].found = lobe_early_q[l] && (l != LANES - 1 || lobe_psum_q[l] >= psum_q[0]);
      lobe_lane[l].psum  = lobe_psum_q[l];
      lobe_lane[l].lane  = LANE_W'(l);
    end
    for (int unsigned i = 0; i < LANES / 2; i++) begin
      lobe_pair[i] = lobe_larger(lobe_lane[2*i], lobe_lane[2*i+1]);
    end
    for (int unsigned i = 0; i < LANES / 4; i++) begin
      lobe_quad[i] = lobe_larger(lobe_pair[2*i], lobe_pair[2*i+1]);
    end
    lobe_best      = lobe_larger(lobe_quad[0], lobe_quad[1]);
    lobe_new       = '0;
    lobe_new.found = lobe_best.found;
    lobe_new.psum  = lobe_best.psum;
    lobe_new.lane  = lobe_best.lane;
    lobe_new.stamp = lobe_stamp_q;
  end

  // ==========================================================================
  // Lobe history
  // ==========================================================================

  lobe_t [FIRST_FAR:1] lobe_q;
  logic pair_found;
  logic signed [1:0] pair_move;

  always_ff @(posedge clk) begin
    if (advance) begin
      lobe_q[1] <= lobe_new;
      for (int unsigned k = 2; k <= FIRST_FAR; k++) begin
        lobe_q[k] <= lobe_q[k-1];
      end
      lobe_q[PAIR_AGE+2].paired <= pair_found;
      lobe_q[PAIR_AGE+2].move   <= pair_move;
    end
  end

  // The pair's prefix correlation is sharper than the sums, so the lobe's
  // end moves to the best of the three samples around it.
  logic [LANES-1:0][METRIC_W-1:0] pair_prev_q;
  logic [METRIC_W-1:0] pair_last_q;
  logic [METRIC_W-1:0] pair_early;
  logic [METRIC_W-1:0] pair_centre;
  logic [METRIC_W-1:0] pair_late;
  logic [LANE_W-1:0] pair_lane;

  always_ff @(posedge clk) begin
    if (advance) begin
      pair_prev_q <= pair_q;
      pair_last_q <= pair_prev_q[LANES-1];
    end
  end

  assign pair_lane = lobe_q[PAIR_AGE+1].lane;
  assign pair_early = pair_lane == '0 ? pair_last_q : pair_prev_q[pair_lane-1'b1];
  assign pair_centre = pair_prev_q[pair_lane];
  assign pair_late = pair_lane == LANE_W'(LANES - 1) ? pair_q[0] : pair_prev_q[pair_lane+1'b1];

  assign pair_found = pair_early >= FIRST_PAIR || pair_centre >= FIRST_PAIR
                    || pair_late >= FIRST_PAIR;

  always_comb begin
    pair_move = MOVE_NONE;
    if (pair_early > pair_centre && pair_early >= pair_late) pair_move = MOVE_EARLIER;
    if (pair_late > pair_centre && pair_late > pair_early) pair_move = MOVE_LATER;
  end

  // ==========================================================================
  // First path
  // ==========================================================================

  // The choice is made one beat ahead, for the peak now one beat younger
  // than END_AGE, and holds until the next beat. The oldest lobe wins, and
  // its end is the sample after it, moved by the pair correlation.
  logic [PSUM_W-1:0] first_threshold;
  logic first_hit;
  logic [CYCLE_W-1:0] first_stamp;
  logic [LANE_W-1:0] first_lane;
  logic [LANE_W:0] first_pos;

  assign first_threshold = lobe_q[END_AGE-1].psum >> FIRST_SHIFT;

  always_comb begin
    first_hit   = 1'b0;
    first_stamp = '0;
    first_lane  = '0;
    first_pos   = '0;
    for (int unsigned k = END_AGE; k < FIRST_FAR; k++) begin
      if (lobe_q[k].found && lobe_q[k].paired && lobe_q[k].psum >= first_threshold
          && (k > END_AGE || lobe_q[k].lane <= lobe_q[END_AGE-1].lane)) begin
        first_hit = 1'b1;
        first_pos = (LANE_W + 1)'(lobe_q[k].lane) + (LANE_W + 1)'(1)
                  + (LANE_W + 1)'(lobe_q[k].move);
        first_stamp = first_pos[LANE_W] ? lobe_q[k-1].stamp : lobe_q[k].stamp;
        first_lane = first_pos[LANE_W-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_found <= 1'b0;
    end else if (advance) begin
      first_found <= first_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      first_end_stamp <= first_stamp;
      first_end_lane  <= first_lane;
    end
  end

  // ==========================================================================
  // Beat maximum
  // ==========================================================================

  // Ties go to the lower lane, the earlier sample.
  logic [LANE_W-1:0] best_lane;

  always_comb begin
    best_lane = '0;
    for (int unsigned l = 1; l < LANES; l++) begin
      if (psum_q[l] > psum_q[best_lane]) best_lane = LANE_W'(l);
    end
  end

  // ==========================================================================
  // Peak window
  // ==========================================================================

  // Entry 0 is the newest beat. The centre is a peak when it exceeds every
  // older entry and is not exceeded by a newer one, which makes it the only
  // peak within 160 samples on either side.
  entry_t [WINDOW-1:0] window_q;
  logic older_below;
  logic newer_not_above;

  always_ff @(posedge clk) begin
    if (advance) begin
      window_q[0].psum <= psum_q[best_lane];
      window_q[0].lane <= best_lane;
      window_q[0].index <= index_s3_q;
      window_q[0].stamp <= stamp_s3_q;
      window_q[0].head <= head_s3_q[best_lane];
      window_q[0].tail <= tail_s3_q[best_lane];
      window_q[0].metric <= metric_s3_q[best_lane];
      window_q[WINDOW-1:1] <= window_q[WINDOW-2:0];
    end
  end

  always_comb begin
    older_below     = 1'b1;
    newer_not_above = 1'b1;
    for (int unsigned k = 0; k < PEAK_SIDE; k++) begin
      if (window_q[k].psum > window_q[PEAK_SIDE].psum) newer_not_above = 1'b0;
      if (window_q[PEAK_SIDE+1+k].psum >= window_q[PEAK_SIDE].psum) older_below = 1'b0;
    end
  end

  // ==========================================================================
  // Peak output
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_valid <= 1'b0;
    end else begin
      peak_valid <= advance && primed && older_below && newer_not_above;
    end
  end

  // Sync end of the peak itself
  always_ff @(posedge clk) begin
    if (advance) begin
      peak.index <= window_q[PEAK_SIDE].index;
      peak.lane <= window_q[PEAK_SIDE].lane;
      peak.end_stamp <= window_q[PEAK_SIDE].lane == LANE_W'(LANES - 1)
                      ? window_q[PEAK_SIDE-1].stamp : window_q[PEAK_SIDE].stamp;
      peak.end_lane <= window_q[PEAK_SIDE].lane + 1'b1;
      peak.head <= window_q[PEAK_SIDE].head;
      peak.tail <= window_q[PEAK_SIDE].tail;
      peak.metric <= window_q[PEAK_SIDE].metric;
    end
  end

endmodule
