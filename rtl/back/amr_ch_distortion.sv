// ============================================================================
// amr_ch_distortion.sv : smoother distortion by tone group
// ============================================================================

module amr_ch_distortion
  import amr_pkg::*;
  import amr_ch_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      residual_valid,
    input  logic [    TONE_IDX_W-1:0]                 residual_active,
    input  logic [    RES_BEAT_W-1:0]                 residual_sum,
    input  fig_t                                      noise_sigma,
    input  fig_t                                      noise_sigma_edge,
    input  logic [TONES_PER_BEAT-1:0][TONE_IDX_W-1:0] look_k,
    output fig_t [TONES_PER_BEAT-1:0]                 distortion
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned SUM_W = RES_BEAT_W + 2;
  localparam int unsigned HALF_GROUPS = GROUPS / 2;
  localparam int unsigned EDGES = 4;
  localparam int unsigned BEAT_GROUP_SHIFT = $clog2(GROUP_TONES / TONES_PER_BEAT);
  localparam fig_t FIG_MAX = '1;

  // The outer groups of a half hold 14 residual tones and the edge tones
  // |k| = 1 and 560. Groups 0 and 69 hold k = -560 and 560, 34 and 35 hold
  // k = -1 and 1.
  function automatic logic [1:0] edge_slot(input logic [GROUP_W-1:0] group);
    if (group == GROUP_W'(0)) return 2'd0;
    if (group == GROUP_W'(HALF_GROUPS - 1)) return 2'd1;
    if (group == GROUP_W'(HALF_GROUPS)) return 2'd2;
    return 2'd3;
  endfunction

  function automatic logic outer_group(input logic [GROUP_W-1:0] group);
    return group == GROUP_W'(0) || group == GROUP_W'(HALF_GROUPS - 1) ||
        group == GROUP_W'(HALF_GROUPS) || group == GROUP_W'(GROUPS - 1);
  endfunction

  function automatic fig_t saturate(input logic [SUM_W+1:0] value);
    return (value >> FIG_W) != '0 ? FIG_MAX : FIG_W'(value);
  endfunction

  // ==========================================================================
  // Group sums
  // ==========================================================================

  // A beat holds four tones of one group. With four fractional bits, the
  // mean of a 16-tone group is its sum.
  logic [GROUP_W-1:0] beat_group;
  logic               beat_first;
  logic               beat_last;
  logic [  SUM_W-1:0] group_sum_q;
  logic               group_done_q;
  logic [GROUP_W-1:0] group_q;
  logic               group_outer_q;

  assign beat_group = GROUP_W'(residual_active >> $clog2(GROUP_TONES));
  assign beat_first = residual_active[BEAT_GROUP_SHIFT+1:2] == '0;
  assign beat_last  = residual_active[BEAT_GROUP_SHIFT+1:2] == '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_sum_q   <= '0;
      group_done_q  <= 1'b0;
      group_q       <= '0;
      group_outer_q <= 1'b0;
    end else begin
      group_done_q <= residual_valid && beat_last;
      if (residual_valid) begin
        group_sum_q   <= (beat_first ? '0 : group_sum_q) + SUM_W'(residual_sum);
        group_q       <= beat_group;
        group_outer_q <= outer_group(beat_group);
      end
    end
  end

  // ==========================================================================
  // Group means
  // ==========================================================================

  // The outer groups scale by 16/14 as 1 + 1/8 + 1/64 + 1/512 + 1/4096, and
  // their edge tones by a further 1.6 as 1 + 1/2 + 1/16 + 1/32 + 1/256 +
  // 1/512, each within 3e-4.
  logic [  SUM_W+1:0] mean_part_a_q;
  logic [  SUM_W+1:0] mean_part_b_q;
  logic [GROUP_W-1:0] mean_group_q;
  logic               mean_valid_q;
  fig_t               mean_q;
  logic [GROUP_W-1:0] write_group_q;
  logic               write_valid_q;
  logic [  SUM_W+1:0] edge_part_a_q;
  logic [  SUM_W+1:0] edge_part_b_q;
  logic [GROUP_W-1:0] edge_group_q;
  logic               edge_valid_q;
  fig_t               mean_table_q  [GROUPS];
  fig_t               edge_table_q  [ EDGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mean_valid_q  <= 1'b0;
      write_valid_q <= 1'b0;
      edge_valid_q  <= 1'b0;
    end else begin
      mean_valid_q  <= group_done_q;
      write_valid_q <= mean_valid_q;
      edge_valid_q  <= mean_valid_q && outer_group(mean_group_q);
    end
  end

  always_ff @(posedge clk) begin
    if (group_done_q) begin
      mean_group_q <= group_q;
      if (group_outer_q) begin
        mean_part_a_q <= (SUM_W + 2)'(group_sum_q) + (SUM_W + 2)'(group_sum_q >> 3);
        mean_part_b_q <= (SUM_W + 2)'(group_sum_q >> 6) + (SUM_W + 2)'(group_sum_q >> 9) +
            (SUM_W + 2)'(group_sum_q >> 12);
      end else begin
        mean_part_a_q <= (SUM_W + 2)'(group_sum_q);
        mean_part_b_q <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mean_valid_q) begin
      mean_q        <= saturate(mean_part_a_q + mean_part_b_q);
      write_group_q <= mean_group_q;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid_q) begin
      edge_part_a_q <= (SUM_W + 2)'(mean_q) + (SUM_W + 2)'(mean_q >> 1) + (SUM_W + 2)'(mean_q >> 4);
      edge_part_b_q <= (SUM_W + 2)'(mean_q >> 5) + (SUM_W + 2)'(mean_q >> 8) +
          (SUM_W + 2)'(mean_q >> 9);
      edge_group_q <= write_group_q;
    end
  end

  // ==========================================================================
  // Tables
  // ==========================================================================

  // A CE symbol rewrites every group while its own figures are formed. The
  // symbols before it have been looked up by then, because the first group
  // is written more than 48 cycles after the CE symbol's first beat.
  logic edge_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_write_q <= 1'b0;
    end else begin
      edge_write_q <= edge_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned g = 0; g < GROUPS; g++) begin
        mean_table_q[g] <= '0;
      end
      for (int unsigned e = 0; e < EDGES; e++) begin
        edge_table_q[e] <= '0;
      end
    end else begin
      if (write_valid_q) begin
        mean_table_q[write_group_q] <= mean_q;
      end
      if (edge_write_q) begin
        edge_table_q[edge_slot(edge_group_q)] <= saturate(edge_part_a_q + edge_part_b_q);
      end
    end
  end

  // ==========================================================================
  // Lookup
  // ==========================================================================

  fig_t [TONES_PER_BEAT-1:0] look_mean_q;
  fig_t [TONES_PER_BEAT-1:0] look_sigma_q;

  // The variance to take off is chosen with the read, so that the last
  // stage holds only the compare and the difference.
  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      logic signed [TONE_IDX_W-1:0] k;
      logic        [TONE_IDX_W-1:0] offset;
      logic        [   GROUP_W-1:0] group;
      logic                         edge_tone;
      k = $signed(look_k[l]);
      offset = k[TONE_IDX_W-1] ? TONE_IDX_W'(k + TONE_IDX_W'(ACTIVE_MAX)) :
          TONE_IDX_W'(k + TONE_IDX_W'(ACTIVE_MAX - 1));
      group = GROUP_W'(offset >> $clog2(GROUP_TONES));
      edge_tone = k == TONE_IDX_W'(1) || k == -TONE_IDX_W'(1) ||
          k == TONE_IDX_W'(ACTIVE_MAX) || k == -TONE_IDX_W'(ACTIVE_MAX);
      look_mean_q[l] <= edge_tone ? edge_table_q[edge_slot(
          group
      )] : mean_table_q[group>=GROUP_W'(GROUPS)?GROUP_W'(0) : group];
      look_sigma_q[l] <= edge_tone ? noise_sigma_edge : noise_sigma;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      distortion[l] <= look_mean_q[l] > look_sigma_q[l] ? look_mean_q[l] - look_sigma_q[l] : '0;
    end
  end

endmodule
