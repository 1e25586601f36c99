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
    output logic      [ LANE_W-1:0]               first_end_lane,
    input  logic                                  fill_valid,
    input  logic      [ LANE_W-1:0]               fill_lane,
    output logic      [CYCLE_W-1:0]               fill_stamp,
    output logic      [CYCLE_W-1:0]               fill_next_stamp
);

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int unsigned SQ_W = 2 * XC_W - 1;
  localparam int unsigned M_W = SQ_W + 2;
  localparam int unsigned WINDOW = 2 * PEAK_SIDE + 1;
  localparam int unsigned FILL_SLOT = PEAK_SIDE + FILL_LATE + 1;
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

  // Candidate slots. Slot k holds the beat k + 2 behind the metric stage,
  // and one beat before the end test of a peak the pair starts 8 to 255
  // samples ahead of its sync end are in slots FIRST_NEAR to FIRST_FAR.
  localparam int unsigned FIRST_NEAR = HALF_BEATS - 2;
  localparam int unsigned FIRST_FAR = FIRST_NEAR + PERIOD_BEATS - 1;
  localparam int unsigned FIRST_MID = FIRST_NEAR + HALF_BEATS - 1;
  localparam int unsigned FIRST_PAIR_SLOT = 3;
  localparam int unsigned HALF_PTR_W = $clog2(HALF_BEATS);
  localparam int unsigned PAIR_W = LANES * METRIC_W;

  // A first path reaches 1/8 of the peak's sum and 1/8 of the strongest
  // path's pair correlation.
  localparam int unsigned FIRST_SHIFT = 3;

  // A candidate must also clear the noise floor of the pair correlation by
  // a wide margin, because one false candidate moves the report. The mean
  // of c over the sync lies between 11 and 26 at 10 dB SNR, and the largest
  // lobe ahead of the strongest path in 4,000 preambles reached 200, so the
  // fixed floor of 256 leaves about one false candidate in 10^5 preambles.
  // The measured floor, ten times the mean of c over about the last period,
  // takes over where the sync's leak raises that mean.
  localparam logic [METRIC_W-1:0] FIRST_FLOOR = METRIC_W'(256);
  localparam int unsigned FLOOR_SUM_W = METRIC_W + $clog2(SYNC_SEG_LEN);
  localparam int unsigned FLOOR_CMP_W = FLOOR_SUM_W + 4;

  // Lobes closer than this are one path, so a candidate must not be
  // exceeded by any of the following samples up to it.
  localparam int unsigned LOBE_SPAN = 8;

  typedef struct packed {
    logic                found;
    logic [METRIC_W-1:0] pair;
    logic [PSUM_W-1:0]   psum;
    logic [LANE_W-1:0]   lane;
  } cand_t;

  typedef struct packed {
    cand_t              early;
    cand_t              late;
    logic [CYCLE_W-1:0] stamp;
  } cand_beat_t;

  typedef struct packed {
    logic [LANES-1:0][PSUM_W-1:0] psum;
    logic [CYCLE_W-1:0]           stamp;
  } sum_word_t;

  localparam int unsigned SUM_WORD_W = $bits(sum_word_t);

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
  // Delays for the first path
  // ==========================================================================

  // Each pair correlation c(m) meets c(m - 256) and the period sum at
  // m - 128, the sample before the sync end that a pair start at m - 127
  // implies. Both delays read one cycle ahead of their use.
  logic [LANES-1:0][METRIC_W-1:0] pair_prev_q;
  logic [METRIC_W-1:0] pair_last_q;
  logic [PAIR_W-1:0] pair_old_rdata;
  logic [LANES-1:0][METRIC_W-1:0] pair_old;
  sum_word_t sum_wdata;
  logic [SUM_WORD_W-1:0] sum_rdata;
  sum_word_t sum_old;
  logic [HALF_PTR_W-1:0] half_ptr;

  always_ff @(posedge clk) begin
    if (advance) begin
      pair_prev_q <= pair_q;
      pair_last_q <= pair_prev_q[LANES-1];
    end
  end

  amr_ram_1r1w #(
      .DEPTH(PERIOD_BEATS),
      .WIDTH(PAIR_W)
  ) u_pair_ram (
      .clk  (clk),
      .we   (advance),
      .waddr(period_ptr_q),
      .wdata(PAIR_W'(pair_q)),
      .re   (advance),
      .raddr(period_ptr_q),
      .rdata(pair_old_rdata)
  );

  // The word written 15 beats before the read is the one 16 beats older
  // than the pair correlation it meets.
  assign half_ptr        = period_ptr_q[HALF_PTR_W-1:0];
  assign sum_wdata.psum  = psum_q;
  assign sum_wdata.stamp = stamp_s3_q;

  amr_ram_1r1w #(
      .DEPTH(HALF_BEATS),
      .WIDTH(SUM_WORD_W)
  ) u_sum_ram (
      .clk  (clk),
      .we   (advance),
      .waddr(half_ptr),
      .wdata(SUM_WORD_W'(sum_wdata)),
      .re   (advance),
      .raddr(half_ptr + 1'b1),
      .rdata(sum_rdata)
  );

  // Unwritten words read as zero until both delays have filled
  assign pair_old = sum_open ? pair_old_rdata : '0;
  assign sum_old  = sum_open ? sum_word_t'(sum_rdata) : '0;

  // ==========================================================================
  // First-path candidates
  // ==========================================================================

  // A sample of the previous beat is a candidate when its pair correlation
  // rises from the sample before, is not exceeded by the seven after it,
  // clears both floors and is at least twice the value one period earlier,
  // where the syncs alone leak into the pair reference.
  logic [LANES-1:0] cand_ok;
  logic [LANES-1:0] cand_ok_q;
  logic [LANES-1:0][METRIC_W-1:0] cand_pair_q;
  logic [LANES-1:0][PSUM_W-1:0] cand_psum_q;
  logic [CYCLE_W-1:0] cand_stamp_q;

  function automatic logic [METRIC_W-1:0] pair_before(input int unsigned l);
    return l == 0 ? pair_last_q : pair_prev_q[l-1];
  endfunction

  // Mean of c over about one period, as a sum that decays by 1/32 a beat
  logic [FLOOR_SUM_W-1:0] floor_sum_q;
  logic [FLOOR_SUM_W-1:0] beat_pair_sum;
  logic [FLOOR_CMP_W-1:0] floor_limit_q;

  always_comb begin
    beat_pair_sum = '0;
    for (int unsigned l = 0; l < LANES; l++) begin
      beat_pair_sum = beat_pair_sum + FLOOR_SUM_W'(pair_prev_q[l]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor_sum_q <= '0;
    end else if (advance && sum_open) begin
      floor_sum_q <= floor_sum_q - (floor_sum_q >> PTR_W) + beat_pair_sum;
    end
  end

  // 10 x mean = (8 + 2) x sum / 256, compared with c x 256. The product is
  // registered, so the floor lags by one beat.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor_limit_q <= '0;
    end else if (advance) begin
      floor_limit_q <= FLOOR_CMP_W'({floor_sum_q, 3'b000}) + FLOOR_CMP_W'({floor_sum_q, 1'b0});
    end
  end

  function automatic logic [METRIC_W-1:0] pair_ahead(input int unsigned l, input int unsigned k);
    return l + k < LANES ? pair_prev_q[l+k] : pair_q[l+k-LANES];
  endfunction

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      cand_ok[l] = pair_prev_q[l] > pair_before(l) && pair_prev_q[l] >= FIRST_FLOOR &&
          {1'b0, pair_prev_q[l]} >= {pair_old[l], 1'b0} &&
          FLOOR_CMP_W'({pair_prev_q[l], 8'h00}) >= floor_limit_q;
      for (int unsigned k = 1; k < LOBE_SPAN; k++) begin
        if (pair_ahead(l, k) > pair_prev_q[l]) cand_ok[l] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      cand_ok_q    <= cand_ok;
      cand_pair_q  <= pair_prev_q;
      cand_psum_q  <= sum_old.psum;
      cand_stamp_q <= sum_old.stamp;
    end
  end

  // The earliest and the latest candidate of each beat are kept, so that
  // neither a skirt lobe of the strongest path nor a weak early lobe hides
  // a first path in the same beat.
  logic [LANE_W-1:0] early_lane;
  logic [LANE_W-1:0] late_lane;
  cand_t early_cand;
  cand_t late_cand;

  always_comb begin
    early_lane = '0;
    late_lane  = '0;
    for (int l = LANES - 1; l >= 0; l--) begin
      if (cand_ok_q[l]) early_lane = LANE_W'(l);
    end
    for (int l = 0; l < LANES; l++) begin
      if (cand_ok_q[l]) late_lane = LANE_W'(l);
    end
    early_cand.found = |cand_ok_q;
    early_cand.pair  = cand_pair_q[early_lane];
    early_cand.psum  = cand_psum_q[early_lane];
    early_cand.lane  = early_lane;
    late_cand.found  = |cand_ok_q;
    late_cand.pair   = cand_pair_q[late_lane];
    late_cand.psum   = cand_psum_q[late_lane];
    late_cand.lane   = late_lane;
  end

  // ==========================================================================
  // Candidate history
  // ==========================================================================

  // Slot k holds the candidates of the beat k + 2 older than the one at
  // the metric stage, with the stamp of the beat that holds their sum.
  cand_beat_t [FIRST_FAR:1] cand_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      cand_q[1].early <= early_cand;
      cand_q[1].late  <= late_cand;
      cand_q[1].stamp <= cand_stamp_q;
      for (int unsigned k = 2; k <= FIRST_FAR; k++) begin
        cand_q[k] <= cand_q[k-1];
      end
    end
  end

  // ==========================================================================
  // First path
  // ==========================================================================

  // Peak window, entry 0 the newest beat
  entry_t [WINDOW-1:0] window_q;

  // The level and lane of the latest peak are held for its end test. Peaks
  // are more than PEAK_SIDE beats apart, so the next one cannot replace
  // them first.
  logic   [PSUM_W-1:0] centre_psum_q;
  logic   [PSUM_W-1:0] held_psum_q;
  logic   [LANE_W-1:0] held_lane_q;
  logic   [PSUM_W-1:0] sum_threshold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_psum_q <= '0;
      held_lane_q <= '0;
    end else if (peak_valid) begin
      held_psum_q <= centre_psum_q;
      held_lane_q <= peak.lane;
    end else if (fill_valid) begin
      held_psum_q <= window_q[FILL_SLOT].psum;
      held_lane_q <= fill_lane;
    end
  end

  // Three beats before the end test the strongest path's own pair
  // correlation, 128 samples after its sum peak, is three slots into the
  // pair delay. Its thresholds are registered for the next beat.
  logic [METRIC_W-1:0] strong_pair;
  logic [METRIC_W-1:0] near_threshold_q;
  logic [METRIC_W-1:0] far_threshold_q;
  logic [  PSUM_W-1:0] sum_near_threshold_q;

  assign sum_threshold = held_psum_q >> FIRST_SHIFT;
  assign strong_pair   = pair_hist_q[FIRST_PAIR_SLOT][held_lane_q];

  always_ff @(posedge clk) begin
    if (advance) begin
      near_threshold_q <= strong_pair >> FIRST_SHIFT;
      far_threshold_q <= (strong_pair >> 2) + (strong_pair >> FIRST_SHIFT);
      sum_near_threshold_q <= sum_threshold + (held_psum_q >> 4);
    end
  end

  // A pair start 128 or more samples ahead of the strongest path's ends its
  // window before that path's pair, which then masks nothing, while the
  // sync's own leak into the reference reaches 1/4 of the strongest path's
  // correlation. Such a start must reach 3/8 of it. A nearer start is
  // masked by the strongest path's pair, so its pair test is weaker and
  // its sum must reach 3/16 of the peak to keep the sync's folded lobes out
  // at 10 dB SNR.
  function automatic logic cand_pass(input cand_t cand, input int unsigned k);
    logic in_range;
    logic far;
    in_range = (k != FIRST_NEAR || cand.lane <= held_lane_q)
            && (k != FIRST_FAR || cand.lane > held_lane_q);
    far = k > FIRST_MID || k == FIRST_MID && cand.lane <= held_lane_q;
    return cand.found && in_range
        && cand.psum >= (far ? sum_threshold : sum_near_threshold_q)
        && cand.pair >= (far ? far_threshold_q : near_threshold_q);
  endfunction

  // The tests are registered with the shift, so the flags of slot k match
  // cand_q[k] one beat before the end test. Only the two end slots of the
  // range compare lanes with the peak.
  logic [FIRST_FAR:FIRST_NEAR][1:0] pass_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_q <= '0;
    end else if (advance) begin
      for (int unsigned k = FIRST_NEAR; k <= FIRST_FAR; k++) begin
        pass_q[k][0] <= cand_pass(cand_q[k-1].early, k);
        pass_q[k][1] <= cand_pass(cand_q[k-1].late, k);
      end
    end
  end

  // The oldest passing candidate wins, the earlier one of a beat first. Its
  // end is the sample after its sum, in the next beat for lane 7.
  logic first_hit;
  logic [CYCLE_W-1:0] first_stamp;
  logic [LANE_W-1:0] first_lane;

  always_comb begin
    first_hit   = 1'b0;
    first_stamp = '0;
    first_lane  = '0;
    for (int unsigned k = FIRST_NEAR; k <= FIRST_FAR; k++) begin
      if (pass_q[k][1]) begin
        first_hit = 1'b1;
        first_stamp = cand_q[k].late.lane == LANE_W'(LANES - 1) ? cand_q[k-1].stamp
                                                                : cand_q[k].stamp;
        first_lane = cand_q[k].late.lane + 1'b1;
      end
      if (pass_q[k][0]) begin
        first_hit = 1'b1;
        first_stamp = cand_q[k].early.lane == LANE_W'(LANES - 1) ? cand_q[k-1].stamp
                                                                 : cand_q[k].stamp;
        first_lane = cand_q[k].early.lane + 1'b1;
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

  // Entry 0 is the newest beat. The newer beats beyond the near ones may
  // reach the centre's sum grown by one period, because while the sum rises
  // through a sync they hold a second path's lobe of the next period. A
  // centre one period after the last peak is held at 19/16 of its sum
  // against all but its neighbours, which keeps the chain on one of two
  // paths of similar level.
  localparam int unsigned GAP_W = $clog2(PERIOD_BEATS + 2);
  localparam logic [GAP_W-1:0] GAP_MAX = GAP_W'(PERIOD_BEATS + 1);
  localparam logic [GAP_W-1:0] GAP_DEAD = GAP_W'(PEAK_SIDE);
  localparam logic [GAP_W-1:0] GAP_BEFORE_PERIOD = GAP_W'(PERIOD_BEATS - 1);
  localparam int unsigned FAR_NEWER = PEAK_SIDE - PEAK_NEAR;

  logic              older_below;
  logic              newer_not_above;
  logic [PSUM_W+1:0] centre_sum;
  logic [PSUM_W+1:0] centre_grown;
  logic [PSUM_W+1:0] centre_held;
  logic [PSUM_W+1:0] centre_ref_q;
  logic [PSUM_W+1:0] centre_limit_q;
  logic              peak_now;
  logic [ GAP_W-1:0] gap_q;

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

  // Comparison values of the next centre, registered with the shift. A
  // centre that is a peak puts the next one in the dead time, so the gap
  // before the shift can choose the held value.
  assign centre_sum = (PSUM_W + 2)'(window_q[PEAK_SIDE-1].psum);
  assign centre_grown = (PSUM_W + 2)'(window_q[PEAK_SIDE-1].metric) + centre_sum
                      - (centre_sum >> 2);
  assign centre_held = centre_sum + (centre_sum >> 3) + (centre_sum >> 4);

  always_ff @(posedge clk) begin
    if (advance) begin
      if (gap_q == GAP_BEFORE_PERIOD) begin
        centre_ref_q   <= centre_held;
        centre_limit_q <= centre_grown > centre_held ? centre_grown : centre_held;
      end else begin
        centre_ref_q   <= centre_sum;
        centre_limit_q <= centre_grown;
      end
    end
  end

  // Window comparisons
  always_comb begin
    older_below = window_q[PEAK_SIDE+1].psum < window_q[PEAK_SIDE].psum;
    for (int unsigned k = 1; k < PEAK_SIDE; k++) begin
      if ((PSUM_W + 2)'(window_q[PEAK_SIDE+1+k].psum) >= centre_ref_q) older_below = 1'b0;
    end

    newer_not_above = window_q[PEAK_SIDE-1].psum <= window_q[PEAK_SIDE].psum;
    for (int unsigned k = FAR_NEWER; k < PEAK_SIDE - 1; k++) begin
      if ((PSUM_W + 2)'(window_q[k].psum) > centre_ref_q) newer_not_above = 1'b0;
    end
    for (int unsigned k = 0; k < FAR_NEWER; k++) begin
      if ((PSUM_W + 2)'(window_q[k].psum) > centre_limit_q) newer_not_above = 1'b0;
    end
  end

  assign peak_now = primed && older_below && newer_not_above && gap_q > GAP_DEAD;

  // Beats from the last peak to the centre, held once a period has passed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= GAP_MAX;
    end else if (advance) begin
      if (peak_now) gap_q <= GAP_W'(1);
      else if (gap_q != GAP_MAX) gap_q <= gap_q + 1'b1;
    end
  end

  // A fill stands for a missing peak one period after the last chain peak.
  // It is placed two beats after the centre has passed that point, when
  // the beat of the missing peak is three slots behind the centre's.
  assign fill_stamp      = window_q[FILL_SLOT].stamp;
  assign fill_next_stamp = window_q[FILL_SLOT-1].stamp;

  // ==========================================================================
  // Peak output
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_valid <= 1'b0;
    end else begin
      peak_valid <= advance && peak_now;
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
      centre_psum_q <= window_q[PEAK_SIDE].psum;
    end
  end

endmodule
