// ============================================================================
// amr_ch_smooth.sv : frequency smoothing of the channel estimate
// ============================================================================

module amr_ch_smooth
  import amr_pkg::*;
  import amr_ch_guard_pkg::*;
#(
    parameter int unsigned IN_W = 19,
    parameter int unsigned SIDE_W = 8,
    parameter int unsigned ERR_W = 16,
    // Fractional bits of the input, rounded off the residual
    parameter int unsigned ERR_DROP = 0
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        enable,
    input  guard_band_t                                 guard,
    input  logic                                        in_valid,
    input  logic        [    TONE_IDX_W-1:0]            in_active,
    input  logic signed [TONES_PER_BEAT-1:0][ IN_W-1:0] in_re,
    input  logic signed [TONES_PER_BEAT-1:0][ IN_W-1:0] in_im,
    input  logic        [        SIDE_W-1:0]            in_side,
    output logic                                        out_valid,
    output logic        [    TONE_IDX_W-1:0]            out_active,
    output logic signed [TONES_PER_BEAT-1:0][ IN_W-1:0] out_re,
    output logic signed [TONES_PER_BEAT-1:0][ IN_W-1:0] out_im,
    output logic signed [TONES_PER_BEAT-1:0][ERR_W-1:0] out_err_re,
    output logic signed [TONES_PER_BEAT-1:0][ERR_W-1:0] out_err_im,
    output logic        [TONES_PER_BEAT-1:0]            out_interior,
    output logic        [        SIDE_W-1:0]            out_side
);

  localparam int unsigned WIN = 3 * TONES_PER_BEAT;
  localparam int unsigned SUM_W = IN_W + 3;
  localparam int unsigned EDGE_W = IN_W + 5;
  localparam logic signed [IN_W+2:0] ERR_MAX = (IN_W + 3)'((1 << (ERR_W - 1)) - 1);

  // ==========================================================================
  // Three-beat window
  // ==========================================================================

  // The window shifts every cycle. Tones near an edge or the guard band use
  // shorter or one-sided filters that look only inward, so the outer beats
  // are never needed across a symbol boundary, the DC gap or the band.
  logic signed [           WIN-1:0][      IN_W-1:0] win_re_q;
  logic signed [           WIN-1:0][      IN_W-1:0] win_im_q;
  logic        [               1:0]                 win_valid_q;
  logic        [    TONE_IDX_W-1:0]                 mid_active_q;
  logic        [    TONE_IDX_W-1:0]                 new_active_q;
  logic        [        SIDE_W-1:0]                 mid_side_q;
  logic        [        SIDE_W-1:0]                 new_side_q;
  logic        [TONES_PER_BEAT-1:0][TONE_IDX_W-1:0] new_tone_q;
  filter_e     [TONES_PER_BEAT-1:0]                 mid_filter_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid_q <= '0;
    end else begin
      win_valid_q <= {win_valid_q[0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    win_re_q     <= {in_re, win_re_q[WIN-1:TONES_PER_BEAT]};
    win_im_q     <= {in_im, win_im_q[WIN-1:TONES_PER_BEAT]};
    new_active_q <= in_active;
    mid_active_q <= new_active_q;
    new_side_q   <= in_side;
    mid_side_q   <= new_side_q;
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      new_tone_q[l]   <= active_tone(in_active + TONE_IDX_W'(l));
      mid_filter_q[l] <= tone_filter(new_tone_q[l], guard);
    end
  end

  // ==========================================================================
  // Filters
  // ==========================================================================

  function automatic logic signed [IN_W-1:0] round_shift(input logic signed [SUM_W-1:0] sum,
                                                         input logic [1:0] shift);
    logic signed [SUM_W-1:0] half;
    half = (shift == 2'd3) ? SUM_W'(4) : SUM_W'(2);
    return IN_W'((sum + half) >>> shift);
  endfunction

  function automatic logic signed [IN_W-1:0] round_edge(input logic signed [EDGE_W-1:0] sum);
    return IN_W'((sum + EDGE_W'(8)) >>> 4);
  endfunction

  function automatic logic signed [SUM_W-1:0] drop_fraction(input logic signed [SUM_W-1:0] value);
    if (ERR_DROP == 0) return value;
    return (value + SUM_W'(1 << (ERR_DROP - 1))) >>> ERR_DROP;
  endfunction

  function automatic logic signed [ERR_W-1:0] saturate_err(input logic signed [SUM_W-1:0] value);
    if (value > ERR_MAX) return ERR_W'(ERR_MAX);
    if (value < -ERR_MAX) return ERR_W'(-ERR_MAX);
    return ERR_W'(value);
  endfunction

  // Stage 1: pair sums around each tone
  typedef logic signed [SUM_W-1:0] sum_t;

  sum_t [TONES_PER_BEAT-1:0] centre_re_s1;
  sum_t [TONES_PER_BEAT-1:0] centre_im_s1;
  sum_t [TONES_PER_BEAT-1:0] outer_re_s1;
  sum_t [TONES_PER_BEAT-1:0] outer_im_s1;
  sum_t [TONES_PER_BEAT-1:0] inner_re_s1;
  sum_t [TONES_PER_BEAT-1:0] inner_im_s1;
  logic [TONES_PER_BEAT-1:0] edge_s1;
  logic [TONES_PER_BEAT-1:0] near_s1;
  filter_e [TONES_PER_BEAT-1:0] filter_s1;

  // One-sided terms: 8 t0 + 4 t1, 2 (t0 + t1) and t2 - t4, with ti the
  // i-th tone inward of the edge
  typedef logic signed [EDGE_W-1:0] edge_t;

  edge_t [TONES_PER_BEAT-1:0] lead_re_s1;
  edge_t [TONES_PER_BEAT-1:0] lead_im_s1;
  edge_t [TONES_PER_BEAT-1:0] pair_re_s1;
  edge_t [TONES_PER_BEAT-1:0] pair_im_s1;
  edge_t [TONES_PER_BEAT-1:0] tail_re_s1;
  edge_t [TONES_PER_BEAT-1:0] tail_im_s1;
  logic  [    TONE_IDX_W-1:0] active_s1;
  logic  [        SIDE_W-1:0] side_s1;

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      logic        [TONE_IDX_W-1:0] active;
      int unsigned                  c;
      c      = TONES_PER_BEAT + l;
      active = mid_active_q + TONE_IDX_W'(l);
      edge_s1[l]       <= (active == '0) || (active == TONE_IDX_W'(ACTIVE_MAX - 1)) ||
          (active == TONE_IDX_W'(ACTIVE_MAX)) || (active == TONE_IDX_W'(ACTIVE_TONES - 1));
      near_s1[l]       <= (active == TONE_IDX_W'(1)) || (active == TONE_IDX_W'(ACTIVE_MAX - 2)) ||
          (active == TONE_IDX_W'(ACTIVE_MAX + 1)) || (active == TONE_IDX_W'(ACTIVE_TONES - 2));
      centre_re_s1[l] <= SUM_W'($signed(win_re_q[c]));
      centre_im_s1[l] <= SUM_W'($signed(win_im_q[c]));
      outer_re_s1[l] <= SUM_W'($signed(win_re_q[c-2])) + SUM_W'($signed(win_re_q[c+2]));
      outer_im_s1[l] <= SUM_W'($signed(win_im_q[c-2])) + SUM_W'($signed(win_im_q[c+2]));
      inner_re_s1[l] <= SUM_W'($signed(win_re_q[c-1])) + SUM_W'($signed(win_re_q[c+1]));
      inner_im_s1[l] <= SUM_W'($signed(win_im_q[c-1])) + SUM_W'($signed(win_im_q[c+1]));

      filter_s1[l] <= mid_filter_q[l];

      // Inward is up in k at the first tone of a run, down at the last
      if (mid_filter_q[l] == FILTER_UP) begin
        lead_re_s1[l] <= (EDGE_W'($signed(
            win_re_q[c]
        )) <<< 3) + (EDGE_W'($signed(
            win_re_q[c+1]
        )) <<< 2);
        lead_im_s1[l] <= (EDGE_W'($signed(
            win_im_q[c]
        )) <<< 3) + (EDGE_W'($signed(
            win_im_q[c+1]
        )) <<< 2);
        pair_re_s1[l] <= (EDGE_W'($signed(win_re_q[c])) + EDGE_W'($signed(win_re_q[c+1]))) <<< 1;
        pair_im_s1[l] <= (EDGE_W'($signed(win_im_q[c])) + EDGE_W'($signed(win_im_q[c+1]))) <<< 1;
        tail_re_s1[l] <= EDGE_W'($signed(win_re_q[c+2])) - EDGE_W'($signed(win_re_q[c+4]));
        tail_im_s1[l] <= EDGE_W'($signed(win_im_q[c+2])) - EDGE_W'($signed(win_im_q[c+4]));
      end else begin
        lead_re_s1[l] <= (EDGE_W'($signed(
            win_re_q[c]
        )) <<< 3) + (EDGE_W'($signed(
            win_re_q[c-1]
        )) <<< 2);
        lead_im_s1[l] <= (EDGE_W'($signed(
            win_im_q[c]
        )) <<< 3) + (EDGE_W'($signed(
            win_im_q[c-1]
        )) <<< 2);
        pair_re_s1[l] <= (EDGE_W'($signed(win_re_q[c])) + EDGE_W'($signed(win_re_q[c-1]))) <<< 1;
        pair_im_s1[l] <= (EDGE_W'($signed(win_im_q[c])) + EDGE_W'($signed(win_im_q[c-1]))) <<< 1;
        tail_re_s1[l] <= EDGE_W'($signed(win_re_q[c-2])) - EDGE_W'($signed(win_re_q[c-4]));
        tail_im_s1[l] <= EDGE_W'($signed(win_im_q[c-2])) - EDGE_W'($signed(win_im_q[c-4]));
      end
    end
    active_s1 <= mid_active_q;
    side_s1   <= mid_side_q;
  end

  // Stage 2: filter sums, weights (1 2 2 2 1) / 8, (1 2 1) / 4 and the
  // one-sided (10 6 3 0 -3) / 16
  sum_t    [TONES_PER_BEAT-1:0] centre_re_s2;
  sum_t    [TONES_PER_BEAT-1:0] centre_im_s2;
  sum_t    [TONES_PER_BEAT-1:0] five_re_s2;
  sum_t    [TONES_PER_BEAT-1:0] five_im_s2;
  sum_t    [TONES_PER_BEAT-1:0] three_re_s2;
  sum_t    [TONES_PER_BEAT-1:0] three_im_s2;
  edge_t   [TONES_PER_BEAT-1:0] side_re_s2;
  edge_t   [TONES_PER_BEAT-1:0] side_im_s2;
  logic    [TONES_PER_BEAT-1:0] edge_s2;
  logic    [TONES_PER_BEAT-1:0] near_s2;
  filter_e [TONES_PER_BEAT-1:0] filter_s2;
  logic    [    TONE_IDX_W-1:0] active_s2;
  logic    [        SIDE_W-1:0] side_s2;

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      five_re_s2[l]  <= outer_re_s1[l] + ((inner_re_s1[l] + centre_re_s1[l]) <<< 1);
      five_im_s2[l]  <= outer_im_s1[l] + ((inner_im_s1[l] + centre_im_s1[l]) <<< 1);
      three_re_s2[l] <= inner_re_s1[l] + (centre_re_s1[l] <<< 1);
      three_im_s2[l] <= inner_im_s1[l] + (centre_im_s1[l] <<< 1);
      side_re_s2[l]  <= lead_re_s1[l] + pair_re_s1[l] + (tail_re_s1[l] <<< 1) + tail_re_s1[l];
      side_im_s2[l]  <= lead_im_s1[l] + pair_im_s1[l] + (tail_im_s1[l] <<< 1) + tail_im_s1[l];
    end
    centre_re_s2 <= centre_re_s1;
    centre_im_s2 <= centre_im_s1;
    edge_s2      <= edge_s1;
    near_s2      <= near_s1;
    filter_s2    <= filter_s1;
    active_s2    <= active_s1;
    side_s2      <= side_s1;
  end

  // Stage 3: rounding, residual and choice
  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      logic signed [IN_W-1:0] five_re;
      logic signed [IN_W-1:0] five_im;
      five_re = round_shift(five_re_s2[l], 2'd3);
      five_im = round_shift(five_im_s2[l], 2'd3);
      out_err_re[l]   <= saturate_err(drop_fraction(centre_re_s2[l] - SUM_W'(five_re)));
      out_err_im[l]   <= saturate_err(drop_fraction(centre_im_s2[l] - SUM_W'(five_im)));
      out_interior[l] <= !edge_s2[l] && !near_s2[l];
      if (!enable || filter_s2[l] == FILTER_NONE) begin
        out_re[l] <= IN_W'(centre_re_s2[l]);
        out_im[l] <= IN_W'(centre_im_s2[l]);
      end else if (filter_s2[l] == FILTER_UP || filter_s2[l] == FILTER_DOWN) begin
        out_re[l] <= round_edge(side_re_s2[l]);
        out_im[l] <= round_edge(side_im_s2[l]);
      end else if (filter_s2[l] == FILTER_NEAR) begin
        out_re[l] <= round_shift(three_re_s2[l], 2'd2);
        out_im[l] <= round_shift(three_im_s2[l], 2'd2);
      end else begin
        out_re[l] <= five_re;
        out_im[l] <= five_im;
      end
    end
    out_active <= active_s2;
    out_side   <= side_s2;
  end

  logic [2:0] out_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= '0;
    end else begin
      out_valid_q <= {out_valid_q[1:0], win_valid_q[1]};
    end
  end

  assign out_valid = out_valid_q[2];

endmodule
