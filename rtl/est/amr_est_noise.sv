// ============================================================================
// amr_est_noise.sv : noise ratio of the training pair
// ============================================================================

module amr_est_noise
  import amr_pkg::*;
  import amr_est_table_pkg::*;
#(
    parameter int unsigned SUM_W = 44,
    parameter int unsigned GROUP_SUM_W = 40
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic post_noise_start,
    input logic [SUM_W-1:0] post_noise_power,
    input logic [1:0][EST_GROUPS-1:0][GROUP_SUM_W-1:0] lane_post_group_power,
    input logic signed [1:0][EST_GROUPS-1:0][GROUP_SUM_W-1:0] lane_post_group_moose_re,
    input logic signed [1:0][EST_GROUPS-1:0][GROUP_SUM_W-1:0] lane_post_group_moose_im,
    output logic noise_post_ready,
    output logic [NOISE_RATIO_W-1:0] noise_post_ratio
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  // Every sum is scaled by the shift that gives the total power P 30 bits.
  // A group's P_j - 2 |C_j| is N_j / (P_j + 2 |C_j|) with the exact
  // N_j = P_j^2 - 4 |C_j|^2 from the squares of 15-bit halves, kept from
  // bit 16, so only the denominator comes from a 16-bit square root.
  localparam int unsigned NORM_W = 30;
  localparam int unsigned HALF_W = NORM_W / 2;
  localparam int unsigned PART_W = 2 * HALF_W;
  localparam int unsigned SQUARE_DROP = 16;
  localparam int unsigned SQUARE_W = 2 * NORM_W - SQUARE_DROP;
  localparam int unsigned DIFF_W = SQUARE_W + 3;
  localparam int unsigned WIDTH_W = SQUARE_W + 2;
  localparam int unsigned ROOT_IN_W = 32;
  localparam int unsigned ROOT_DROP = 2 * HALF_W - SQUARE_DROP;
  localparam int unsigned GSUM_W = GROUP_SUM_W + 1;
  localparam int unsigned LEAD_W = 7;
  localparam int unsigned VAL_W = 16;
  localparam int unsigned MANT_W = 18;
  localparam int unsigned EXP_SUM_W = 9;
  localparam int unsigned GROUP_W = EST_GROUP_W;

  // The sum of P_j - 2 |C_j| is kept in units of the scaled P with 8
  // fractional bits.
  localparam int unsigned SUM_FRAC = 8;
  localparam int unsigned ACC_W = NORM_W + SUM_FRAC + 2;
  localparam int unsigned FINAL_DROP = ACC_W - ROOT_IN_W;

  localparam logic [NOISE_RATIO_W-1:0] RATIO_MAX = {
    NOISE_RATIO_EXP_W'(0), {NOISE_RATIO_MANT_W{1'b1}}
  };
  localparam int EXP_MAX = (1 << NOISE_RATIO_EXP_W) - 1;

  function automatic logic [LEAD_W-1:0] lead_one(input logic [63:0] value);
    logic [LEAD_W-1:0] position;
    position = '0;
    for (int unsigned i = 0; i < 64; i++) begin
      if (value[i]) position = LEAD_W'(i);
    end
    return position;
  endfunction

  function automatic logic [NORM_W-1:0] scale(input logic [SUM_W-1:0] value,
                                              input logic signed [LEAD_W:0] shift);
    if (shift >= 0) return NORM_W'(value >> shift);
    return NORM_W'(value << (-shift));
  endfunction

  // value x 2^shift in ACC_W bits, saturated
  function automatic logic [ACC_W-1:0] place(input logic [2*VAL_W-1:0] value,
                                             input logic signed [EXP_SUM_W-1:0] shift);
    int          amount;
    logic [95:0] wide;
    amount = int'(shift);
    if (amount <= -int'(2 * VAL_W)) return '0;
    if (amount < 0) return ACC_W'(value >> (-amount));
    if (value == '0) return '0;
    if (amount >= int'(ACC_W)) return '1;
    wide = 96'(value) << amount;
    if ((wide >> ACC_W) != '0) return '1;
    return ACC_W'(wide);
  endfunction

  // Mantissa of a positive value to 16 bits, with its shift
  function automatic logic [VAL_W-1:0] mant16(input logic [63:0] value,
                                              input logic [LEAD_W-1:0] lead);
    if (lead >= LEAD_W'(VAL_W - 1)) return VAL_W'(value >> (lead - LEAD_W'(VAL_W - 1)));
    return VAL_W'(value << (LEAD_W'(VAL_W - 1) - lead));
  endfunction

  // ==========================================================================
  // Scale of the total power
  // ==========================================================================

  logic                     lead_valid_q;
  logic                     scale_ready_q;
  logic        [LEAD_W-1:0] power_lead_q;
  logic        [ SUM_W-1:0] power_q;
  logic signed [  LEAD_W:0] norm_shift_q;
  logic        [NORM_W-1:0] power_norm_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_valid_q  <= 1'b0;
      scale_ready_q <= 1'b0;
    end else if (flush) begin
      lead_valid_q  <= 1'b0;
      scale_ready_q <= 1'b0;
    end else begin
      lead_valid_q  <= post_noise_start;
      scale_ready_q <= lead_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (post_noise_start) begin
      power_q      <= post_noise_power;
      power_lead_q <= lead_one(64'(post_noise_power));
    end
  end

  always_ff @(posedge clk) begin
    if (lead_valid_q) begin
      logic signed [LEAD_W:0] shift;
      shift = $signed({1'b0, power_lead_q}) - (LEAD_W + 1)'(NORM_W - 1);
      norm_shift_q <= shift;
      power_norm_q <= scale(power_q, shift);
    end
  end

  // ==========================================================================
  // Group sums, one group every three cycles
  // ==========================================================================

  logic                      group_run_q;
  logic        [        1:0] group_phase_q;
  logic        [GROUP_W-1:0] group_index_q;
  logic                      group_issue;
  logic                      sum_valid_q;
  logic        [ GSUM_W-1:0] sum_power_q;
  logic signed [ GSUM_W-1:0] sum_re_q;
  logic signed [ GSUM_W-1:0] sum_im_q;
  logic                      abs_valid_q;
  logic        [ GSUM_W-1:0] abs_power_q;
  logic        [ GSUM_W-1:0] abs_re_q;
  logic        [ GSUM_W-1:0] abs_im_q;
  logic                      norm_valid_q;
  logic        [ NORM_W-1:0] norm_power_q;
  logic        [ NORM_W-1:0] norm_re_q;
  logic        [ NORM_W-1:0] norm_im_q;

  assign group_issue = group_run_q && group_phase_q == 2'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_run_q   <= 1'b0;
      group_phase_q <= '0;
      group_index_q <= '0;
      sum_valid_q   <= 1'b0;
      abs_valid_q   <= 1'b0;
      norm_valid_q  <= 1'b0;
    end else if (flush || post_noise_start) begin
      group_run_q   <= 1'b0;
      group_phase_q <= '0;
      group_index_q <= '0;
      sum_valid_q   <= 1'b0;
      abs_valid_q   <= 1'b0;
      norm_valid_q  <= 1'b0;
    end else begin
      if (scale_ready_q) begin
        group_run_q <= 1'b1;
      end else if (group_issue && group_index_q == GROUP_W'(EST_GROUPS - 1)) begin
        group_run_q <= 1'b0;
      end
      if (group_run_q) begin
        group_phase_q <= group_phase_q == 2'd2 ? 2'd0 : group_phase_q + 2'd1;
      end
      if (group_issue) begin
        group_index_q <= group_index_q + 1'b1;
      end
      sum_valid_q  <= group_issue;
      abs_valid_q  <= sum_valid_q;
      norm_valid_q <= abs_valid_q;
    end
  end

  // A selected element of a signed packed array is unsigned, so each lane's
  // Moose sum is sign-extended on its own. A component near zero held with
  // opposite signs in the two lanes would otherwise come out 2^40 off.
  always_ff @(posedge clk) begin
    if (group_issue) begin
      sum_power_q <= GSUM_W'(lane_post_group_power[0][group_index_q]) +
          GSUM_W'(lane_post_group_power[1][group_index_q]);
      sum_re_q <= GSUM_W'($signed(
          lane_post_group_moose_re[0][group_index_q]
      )) + GSUM_W'($signed(
          lane_post_group_moose_re[1][group_index_q]
      ));
      sum_im_q <= GSUM_W'($signed(
          lane_post_group_moose_im[0][group_index_q]
      )) + GSUM_W'($signed(
          lane_post_group_moose_im[1][group_index_q]
      ));
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid_q) begin
      abs_power_q <= sum_power_q;
      abs_re_q    <= sum_re_q[GSUM_W-1] ? GSUM_W'(-sum_re_q) : sum_re_q;
      abs_im_q    <= sum_im_q[GSUM_W-1] ? GSUM_W'(-sum_im_q) : sum_im_q;
    end
  end

  always_ff @(posedge clk) begin
    if (abs_valid_q) begin
      norm_power_q <= scale(SUM_W'(abs_power_q), norm_shift_q);
      norm_re_q    <= scale(SUM_W'(abs_re_q), norm_shift_q);
      norm_im_q    <= scale(SUM_W'(abs_im_q), norm_shift_q);
    end
  end

  // ==========================================================================
  // Squares of P_j, Re C_j and Im C_j, one a cycle
  // ==========================================================================

  logic        [         2:0] square_issue_q;
  logic        [  NORM_W-1:0] operand_q      [3];
  logic        [  NORM_W-1:0] operand;
  logic                       part_valid_q;
  logic                       part_first_q;
  logic                       part_last_q;
  logic        [  PART_W-1:0] part_high_q;
  logic        [    PART_W:0] part_cross_q;
  logic        [  PART_W-1:0] part_low_q;
  logic                       square_valid_q;
  logic                       square_first_q;
  logic                       square_last_q;
  logic        [SQUARE_W-1:0] square_q;
  logic signed [  DIFF_W-1:0] diff_q;
  logic        [ WIDTH_W-1:0] width_q;
  logic                       group_done_q;
  logic        [   VAL_W-1:0] power_part_q;
  logic        [   VAL_W-1:0] power_square_q;
  logic        [   VAL_W-1:0] power_hold_q;

  // At most one issue bit is set after reset. A priority select keeps the
  // simulator's unique-case check quiet on the random state before reset.
  always_comb begin
    if (square_issue_q[1]) begin
      operand = operand_q[1];
    end else if (square_issue_q[2]) begin
      operand = operand_q[2];
    end else begin
      operand = operand_q[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_issue_q <= '0;
      part_valid_q   <= 1'b0;
      part_first_q   <= 1'b0;
      part_last_q    <= 1'b0;
      square_valid_q <= 1'b0;
      square_first_q <= 1'b0;
      square_last_q  <= 1'b0;
      group_done_q   <= 1'b0;
    end else if (flush || post_noise_start) begin
      square_issue_q <= '0;
      part_valid_q   <= 1'b0;
      part_first_q   <= 1'b0;
      part_last_q    <= 1'b0;
      square_valid_q <= 1'b0;
      square_first_q <= 1'b0;
      square_last_q  <= 1'b0;
      group_done_q   <= 1'b0;
    end else begin
      square_issue_q <= {square_issue_q[1:0], norm_valid_q};
      part_valid_q   <= |square_issue_q;
      part_first_q   <= square_issue_q[0];
      part_last_q    <= square_issue_q[2];
      square_valid_q <= part_valid_q;
      square_first_q <= part_first_q;
      square_last_q  <= part_last_q;
      group_done_q   <= square_valid_q && square_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (norm_valid_q) begin
      operand_q <= '{norm_power_q, norm_re_q, norm_im_q};
    end
  end

  // P_j from bit 15 follows its square, for the denominator
  always_ff @(posedge clk) begin
    if (square_issue_q[0]) begin
      power_part_q <= VAL_W'(operand_q[0] >> HALF_W);
    end
    if (part_valid_q && part_first_q) begin
      power_square_q <= power_part_q;
    end
    if (square_valid_q && square_first_q) begin
      power_hold_q <= power_square_q;
    end
  end

  // x^2 = h^2 2^30 + 2 h l 2^15 + l^2, taken from bit 16
  always_ff @(posedge clk) begin
    if (|square_issue_q) begin
      part_high_q <= PART_W'(operand[NORM_W-1:HALF_W]) * PART_W'(operand[NORM_W-1:HALF_W]);
      part_cross_q <= (PART_W + 1)'(operand[NORM_W-1:HALF_W]) *
          (PART_W + 1)'({operand[HALF_W-1:0], 1'b0});
      part_low_q <= PART_W'(operand[HALF_W-1:0]) * PART_W'(operand[HALF_W-1:0]);
    end
  end

  always_ff @(posedge clk) begin
    if (part_valid_q) begin
      square_q <= (SQUARE_W'(part_high_q) << (2 * HALF_W - SQUARE_DROP)) +
          SQUARE_W'(part_cross_q >> (SQUARE_DROP - HALF_W)) +
          SQUARE_W'(part_low_q >> SQUARE_DROP);
    end
  end

  // N_j = P_j^2 - 4 |C_j|^2 and W_j^2 = 4 |C_j|^2
  always_ff @(posedge clk) begin
    if (square_valid_q) begin
      if (square_first_q) begin
        diff_q  <= DIFF_W'(square_q);
        width_q <= '0;
      end else begin
        diff_q  <= diff_q - (DIFF_W'(square_q) <<< 2);
        width_q <= width_q + (WIDTH_W'(square_q) << 2);
      end
    end
  end

  // ==========================================================================
  // Denominator P_j + W_j through the square root
  // ==========================================================================

  // Groups leave the root in order, so their other values wait in a small
  // table by group number.
  logic        [GROUP_W-1:0] root_in_index_q;
  logic        [GROUP_W-1:0] root_out_index_q;
  logic        [  VAL_W-1:0] part_mant_q      [EST_GROUPS];
  logic signed [   LEAD_W:0] part_shift_q     [EST_GROUPS];
  logic        [  VAL_W-1:0] part_power_q     [EST_GROUPS];
  logic                      root_valid;
  logic        [  VAL_W-1:0] root;
  logic        [ LEAD_W-1:0] diff_lead;

  assign diff_lead = lead_one(64'(diff_q[DIFF_W-2:0]));

  amr_sqrt #(
      .IN_W(ROOT_IN_W)
  ) u_sqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (group_done_q),
      .in_x     (ROOT_IN_W'(width_q >> ROOT_DROP)),
      .out_valid(root_valid),
      .out_root (root)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_in_index_q <= '0;
    end else if (flush || post_noise_start) begin
      root_in_index_q <= '0;
    end else if (group_done_q) begin
      root_in_index_q <= root_in_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (group_done_q) begin
      part_mant_q[root_in_index_q] <= diff_q <= 0 ? '0 : mant16(64'(diff_q[DIFF_W-2:0]), diff_lead);
      part_shift_q[root_in_index_q] <= $signed({1'b0, diff_lead}) - (LEAD_W + 1)'(VAL_W - 1);
      part_power_q[root_in_index_q] <= power_hold_q;
    end
  end

  // ==========================================================================
  // Group quotients and their sum
  // ==========================================================================

  logic                        recip_go_q;
  logic        [ROOT_IN_W-1:0] recip_x_q;
  logic                        recip_valid;
  logic        [   MANT_W-1:0] recip_mant;
  logic        [          5:0] recip_shift;
  logic        [    VAL_W-1:0] recip_mant16;
  logic                        recip_final_q;
  logic                        part_valid2_q;
  logic        [  2*VAL_W-1:0] part_prod_q;
  logic signed [EXP_SUM_W-1:0] part_exp_q;
  logic        [    GROUP_W:0] parts_done_q;
  logic        [    ACC_W-1:0] parts_sum_q;
  logic                        final_go;
  logic                        final_started_q;
  logic                        final_valid_q;
  logic        [  2*VAL_W-1:0] final_prod_q;
  logic signed [EXP_SUM_W-1:0] final_exp_q;
  logic                        final_zero_q;
  logic                        final_max_q;
  logic        [    VAL_W-1:0] sum_mant;
  logic signed [     LEAD_W:0] sum_shift;
  logic        [    ACC_W-1:0] rest;
  logic        [   LEAD_W-1:0] sum_lead;
  logic        [    VAL_W-1:0] sum_mant_q;
  logic signed [     LEAD_W:0] sum_shift_q;
  logic                        sum_zero_q;
  logic                        rest_zero_q;

  amr_recip #(
      .IN_W (ROOT_IN_W),
      .OUT_W(MANT_W)
  ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (recip_go_q),
      .in_x     (recip_x_q),
      .out_valid(recip_valid),
      .out_mant (recip_mant),
      .out_shift(recip_shift)
  );

  // The mantissa lies in (2^16, 2^17], so two bits off leaves 16 bits.
  assign recip_mant16 = VAL_W'((recip_mant + MANT_W'(2)) >> 2);

  // 2 S = P - sum, in the same units
  assign rest         = (ACC_W'(power_norm_q) << SUM_FRAC) - parts_sum_q;
  assign sum_lead     = lead_one(64'(parts_sum_q));
  assign sum_mant     = mant16(64'(parts_sum_q), sum_lead);
  assign sum_shift    = $signed({1'b0, sum_lead}) - (LEAD_W + 1)'(VAL_W - 1);
  assign final_go     = parts_done_q == (GROUP_W + 1)'(EST_GROUPS) && !final_started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_go_q       <= 1'b0;
      recip_final_q    <= 1'b0;
      root_out_index_q <= '0;
      part_valid2_q    <= 1'b0;
      parts_done_q     <= '0;
      parts_sum_q      <= '0;
      final_started_q  <= 1'b0;
      final_valid_q    <= 1'b0;
    end else if (flush || post_noise_start) begin
      recip_go_q       <= 1'b0;
      recip_final_q    <= 1'b0;
      root_out_index_q <= '0;
      part_valid2_q    <= 1'b0;
      parts_done_q     <= '0;
      parts_sum_q      <= '0;
      final_started_q  <= 1'b0;
      final_valid_q    <= 1'b0;
    end else begin
      recip_go_q    <= root_valid || final_go;
      part_valid2_q <= recip_valid && !recip_final_q;
      final_valid_q <= recip_valid && recip_final_q;
      if (root_valid) begin
        root_out_index_q <= root_out_index_q + 1'b1;
      end
      if (final_go) begin
        final_started_q <= 1'b1;
        recip_final_q   <= 1'b1;
      end
      if (part_valid2_q) begin
        parts_done_q <= parts_done_q + 1'b1;
        parts_sum_q  <= parts_sum_q + place(part_prod_q, part_exp_q);
      end
    end
  end

  // The root and the scaled P_j both stand for 2^15 units.
  always_ff @(posedge clk) begin
    if (root_valid) begin
      recip_x_q <= ROOT_IN_W'(part_power_q[root_out_index_q]) + ROOT_IN_W'(root);
    end else if (final_go) begin
      recip_x_q <= ROOT_IN_W'(rest >> FINAL_DROP);
    end
  end

  // The part is N_j 2^16 / (2^15 den) = mant x recip 2^(shift - rshift - 14),
  // placed with SUM_FRAC fractional bits. Results come in group order.
  logic [GROUP_W-1:0] recip_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_index_q <= '0;
    end else if (flush || post_noise_start) begin
      recip_index_q <= '0;
    end else if (recip_valid && !recip_final_q) begin
      recip_index_q <= recip_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (recip_valid) begin
      part_prod_q <= (2 * VAL_W)'(part_mant_q[recip_index_q]) * (2 * VAL_W)'(recip_mant16);
      part_exp_q  <= EXP_SUM_W'(part_shift_q[recip_index_q]) - EXP_SUM_W'(recip_shift) +
          EXP_SUM_W'(SUM_FRAC) - EXP_SUM_W'(14);
    end
  end

  // ==========================================================================
  // q = sum / (P - sum)
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (final_go) begin
      sum_mant_q  <= sum_mant;
      sum_shift_q <= sum_shift;
      sum_zero_q  <= parts_sum_q == '0;
      rest_zero_q <= rest[ACC_W-1] || (rest >> FINAL_DROP) == '0;
    end
  end

  // With the rest scaled by 2^-FINAL_DROP, q = prod 2^(shift - 15 - rshift - FINAL_DROP).
  always_ff @(posedge clk) begin
    if (recip_valid && recip_final_q) begin
      final_prod_q <= (2 * VAL_W)'(sum_mant_q) * (2 * VAL_W)'(recip_mant16);
      final_exp_q  <= EXP_SUM_W'(recip_shift) + EXP_SUM_W'(15 + FINAL_DROP) -
          EXP_SUM_W'(sum_shift_q);
      final_zero_q <= sum_zero_q;
      final_max_q <= rest_zero_q;
    end
  end

  // ==========================================================================
  // Float and result
  // ==========================================================================

  function automatic logic [NOISE_RATIO_W-1:0] ratio_float(
      input logic [2*VAL_W-1:0] value, input logic signed [EXP_SUM_W-1:0] exp_in);
    int unsigned                        msb;
    int                                 exp_out;
    logic        [NOISE_RATIO_MANT_W:0] mant;
    msb = 0;
    for (int unsigned i = 0; i < 2 * VAL_W; i++) begin
      if (value[i]) msb = i;
    end
    if (msb < NOISE_RATIO_MANT_W) begin
      mant = (NOISE_RATIO_MANT_W + 1)'(value << (NOISE_RATIO_MANT_W - 1 - msb));
    end else begin
      mant = (NOISE_RATIO_MANT_W + 1)'(((2 * VAL_W + 1)'(value) +
          ((2 * VAL_W + 1)'(1) << (msb - NOISE_RATIO_MANT_W))) >> (msb - (NOISE_RATIO_MANT_W - 1)));
    end
    if (mant[NOISE_RATIO_MANT_W]) begin
      mant = mant >> 1;
      msb  = msb + 1;
    end
    exp_out = int'(exp_in) - int'(msb);
    if (exp_out < 0) return RATIO_MAX;
    if (exp_out > EXP_MAX) begin
      if (exp_out - EXP_MAX > NOISE_RATIO_MANT_W) return '0;
      return {NOISE_RATIO_EXP_W'(EXP_MAX), NOISE_RATIO_MANT_W'(mant >> (exp_out - EXP_MAX))};
    end
    return {NOISE_RATIO_EXP_W'(exp_out), NOISE_RATIO_MANT_W'(mant)};
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_post_ready <= 1'b0;
      noise_post_ratio <= '0;
    end else if (flush || post_noise_start) begin
      noise_post_ready <= 1'b0;
    end else if (final_valid_q) begin
      noise_post_ready <= 1'b1;
      if (final_zero_q) begin
        noise_post_ratio <= '0;
      end else if (final_max_q) begin
        noise_post_ratio <= RATIO_MAX;
      end else begin
        noise_post_ratio <= ratio_float(final_prod_q, final_exp_q);
      end
    end
  end

endmodule
