// ============================================================================
// amr_est_noise.sv : noise ratio of the training pair
// ============================================================================

module amr_est_noise
  import amr_pkg::*;
  import amr_math_pkg::*;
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

  // Every sum is scaled by the shift that gives the total power P 36 bits,
  // which keeps them whole at the bin store's normal level. A group's
  // P_j - 2 |C_j| is N_j / (P_j + 2 |C_j|) with N_j = P_j^2 - 4 |C_j|^2
  // from the squares of 18-bit halves, kept from bit 26, so only the
  // denominator comes from a 16-bit square root.
  localparam int unsigned NORM_W = 36;
  localparam int unsigned HALF_W = NORM_W / 2;
  localparam int unsigned PART_W = 2 * HALF_W;
  localparam int unsigned SQUARE_DROP = 26;
  localparam int unsigned SQUARE_W = 2 * NORM_W - SQUARE_DROP;
  localparam int unsigned DIFF_W = SQUARE_W + 3;
  localparam int unsigned WIDTH_W = SQUARE_W + 2;
  localparam int unsigned ROOT_IN_W = 32;
  localparam int unsigned DEN_SHIFT = NORM_W - 16;
  localparam int unsigned ROOT_DROP = 2 * DEN_SHIFT - SQUARE_DROP;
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

  function automatic logic [NORM_W-1:0] scale(input logic [SUM_W-1:0] value,
                                              input logic signed [LEAD_W:0] shift);
    if (shift >= 0) return NORM_W'(value >> shift);
    return NORM_W'(value << (-shift));
  endfunction

  // Mantissa of a positive value to 16 bits, with its shift
  function automatic logic [VAL_W-1:0] mant16(input logic [63:0] value,
                                              input logic [LEAD_W-1:0] lead);
    if (lead >= LEAD_W'(VAL_W - 1)) return VAL_W'(value >> (lead - LEAD_W'(VAL_W - 1)));
    return VAL_W'(value << (LEAD_W'(VAL_W - 1) - lead));
  endfunction

  // ==========================================================================
  // Control state
  // ==========================================================================

  // Every stage restarts with a new pair and on a flush, and clears to the
  // reset value of its record.
  typedef struct packed {
    logic lead_valid;
    logic ready;
  } scale_ctrl_t;

  typedef struct packed {
    logic               run;
    logic [1:0]         phase;
    logic [GROUP_W-1:0] index;
    logic               sum_valid;
    logic               abs_valid;
    logic               norm_valid;
  } group_ctrl_t;

  typedef struct packed {
    logic [2:0] issue;
    logic       part_valid;
    logic       part_first;
    logic       part_last;
    logic       valid;
    logic       first;
    logic       last;
    logic       group_done;
  } square_ctrl_t;

  typedef struct packed {
    logic               recip_go;
    logic               recip_final;
    logic [GROUP_W-1:0] root_out_index;
    logic               part_valid;
    logic [GROUP_W:0]   parts_done;
    logic [ACC_W-1:0]   parts_sum;
    logic               final_started;
    logic               final_valid;
  } quotient_ctrl_t;

  logic           restart;
  scale_ctrl_t    scale_ctrl_q;
  group_ctrl_t    group_ctrl_q;
  square_ctrl_t   square_ctrl_q;
  quotient_ctrl_t quotient_ctrl_q;

  assign restart = flush || post_noise_start;

  // ==========================================================================
  // Scale of the total power
  // ==========================================================================

  logic        [LEAD_W-1:0] power_lead_q;
  logic        [ SUM_W-1:0] power_q;
  logic signed [  LEAD_W:0] norm_shift_q;
  logic        [NORM_W-1:0] power_norm_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_ctrl_q <= '0;
    end else if (flush) begin
      scale_ctrl_q <= '0;
    end else begin
      scale_ctrl_q.lead_valid <= post_noise_start;
      scale_ctrl_q.ready      <= scale_ctrl_q.lead_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (post_noise_start) begin
      power_q      <= post_noise_power;
      power_lead_q <= LEAD_W'(lead_one(64'(post_noise_power)));
    end
  end

  always_ff @(posedge clk) begin
    if (scale_ctrl_q.lead_valid) begin
      logic signed [LEAD_W:0] shift;
      shift = $signed({1'b0, power_lead_q}) - (LEAD_W + 1)'(NORM_W - 1);
      norm_shift_q <= shift;
      power_norm_q <= scale(power_q, shift);
    end
  end

  // ==========================================================================
  // Group sums, one group every three cycles
  // ==========================================================================

  // An element of a signed packed array is unsigned, so each lane's Moose
  // sum is sign-extended explicitly. Lanes of opposite sign would otherwise
  // add 2^40 to a component near zero.

  logic                     group_issue;
  logic        [GSUM_W-1:0] sum_power_q;
  logic signed [GSUM_W-1:0] sum_re_q;
  logic signed [GSUM_W-1:0] sum_im_q;
  logic        [GSUM_W-1:0] abs_power_q;
  logic        [GSUM_W-1:0] abs_re_q;
  logic        [GSUM_W-1:0] abs_im_q;
  logic        [NORM_W-1:0] norm_power_q;
  logic        [NORM_W-1:0] norm_re_q;
  logic        [NORM_W-1:0] norm_im_q;

  assign group_issue = group_ctrl_q.run && group_ctrl_q.phase == 2'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_ctrl_q <= '0;
    end else if (restart) begin
      group_ctrl_q <= '0;
    end else begin
      if (scale_ctrl_q.ready) begin
        group_ctrl_q.run <= 1'b1;
      end else if (group_issue && group_ctrl_q.index == GROUP_W'(EST_GROUPS - 1)) begin
        group_ctrl_q.run <= 1'b0;
      end
      if (group_ctrl_q.run) begin
        group_ctrl_q.phase <= group_ctrl_q.phase == 2'd2 ? 2'd0 : group_ctrl_q.phase + 2'd1;
      end
      if (group_issue) begin
        group_ctrl_q.index <= group_ctrl_q.index + 1'b1;
      end
      group_ctrl_q.sum_valid  <= group_issue;
      group_ctrl_q.abs_valid  <= group_ctrl_q.sum_valid;
      group_ctrl_q.norm_valid <= group_ctrl_q.abs_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (group_issue) begin
      sum_power_q <= GSUM_W'(lane_post_group_power[0][group_ctrl_q.index]) +
          GSUM_W'(lane_post_group_power[1][group_ctrl_q.index]);
      sum_re_q <= GSUM_W'($signed(lane_post_group_moose_re[0][group_ctrl_q.index])) +
          GSUM_W'($signed(lane_post_group_moose_re[1][group_ctrl_q.index]));
      sum_im_q <= GSUM_W'($signed(lane_post_group_moose_im[0][group_ctrl_q.index])) +
          GSUM_W'($signed(lane_post_group_moose_im[1][group_ctrl_q.index]));
    end
  end

  always_ff @(posedge clk) begin
    if (group_ctrl_q.sum_valid) begin
      abs_power_q <= sum_power_q;
      abs_re_q    <= sum_re_q[GSUM_W-1] ? GSUM_W'(-sum_re_q) : sum_re_q;
      abs_im_q    <= sum_im_q[GSUM_W-1] ? GSUM_W'(-sum_im_q) : sum_im_q;
    end
  end

  always_ff @(posedge clk) begin
    if (group_ctrl_q.abs_valid) begin
      norm_power_q <= scale(SUM_W'(abs_power_q), norm_shift_q);
      norm_re_q    <= scale(SUM_W'(abs_re_q), norm_shift_q);
      norm_im_q    <= scale(SUM_W'(abs_im_q), norm_shift_q);
    end
  end

  // ==========================================================================
  // Squares of P_j, Re C_j and Im C_j, one a cycle
  // ==========================================================================

  logic        [  NORM_W-1:0] operand_q      [3];
  logic        [  NORM_W-1:0] operand;
  logic        [  PART_W-1:0] part_high_q;
  logic        [    PART_W:0] part_cross_q;
  logic        [  PART_W-1:0] part_low_q;
  logic        [SQUARE_W-1:0] square_q;
  logic signed [  DIFF_W-1:0] diff_q;
  logic        [ WIDTH_W-1:0] width_q;
  logic        [   VAL_W-1:0] power_part_q;
  logic        [   VAL_W-1:0] power_square_q;
  logic        [   VAL_W-1:0] power_hold_q;

  // At most one issue bit is set after reset. A priority select keeps the
  // simulator's unique-case check quiet on the random state before reset.
  always_comb begin
    if (square_ctrl_q.issue[1]) begin
      operand = operand_q[1];
    end else if (square_ctrl_q.issue[2]) begin
      operand = operand_q[2];
    end else begin
      operand = operand_q[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_ctrl_q <= '0;
    end else if (restart) begin
      square_ctrl_q <= '0;
    end else begin
      square_ctrl_q.issue <= {square_ctrl_q.issue[1:0], group_ctrl_q.norm_valid};
      square_ctrl_q.part_valid   <= |square_ctrl_q.issue;
      square_ctrl_q.part_first   <= square_ctrl_q.issue[0];
      square_ctrl_q.part_last    <= square_ctrl_q.issue[2];
      square_ctrl_q.valid <= square_ctrl_q.part_valid;
      square_ctrl_q.first <= square_ctrl_q.part_first;
      square_ctrl_q.last  <= square_ctrl_q.part_last;
      square_ctrl_q.group_done   <= square_ctrl_q.valid && square_ctrl_q.last;
    end
  end

  always_ff @(posedge clk) begin
    if (group_ctrl_q.norm_valid) begin
      operand_q <= '{norm_power_q, norm_re_q, norm_im_q};
    end
  end

  // P_j from bit 20 follows its square, for the denominator
  always_ff @(posedge clk) begin
    if (square_ctrl_q.issue[0]) begin
      power_part_q <= VAL_W'(operand_q[0] >> DEN_SHIFT);
    end
    if (square_ctrl_q.part_valid && square_ctrl_q.part_first) begin
      power_square_q <= power_part_q;
    end
    if (square_ctrl_q.valid && square_ctrl_q.first) begin
      power_hold_q <= power_square_q;
    end
  end

  // x^2 = h^2 2^36 + 2 h l 2^18 + l^2, taken from bit 26
  always_ff @(posedge clk) begin
    if (|square_ctrl_q.issue) begin
      part_high_q <= PART_W'(operand[NORM_W-1:HALF_W]) * PART_W'(operand[NORM_W-1:HALF_W]);
      part_cross_q <= (PART_W + 1)'(operand[NORM_W-1:HALF_W]) *
          (PART_W + 1)'({operand[HALF_W-1:0], 1'b0});
      part_low_q <= PART_W'(operand[HALF_W-1:0]) * PART_W'(operand[HALF_W-1:0]);
    end
  end

  always_ff @(posedge clk) begin
    if (square_ctrl_q.part_valid) begin
      square_q <= (SQUARE_W'(part_high_q) << (2 * HALF_W - SQUARE_DROP)) +
          SQUARE_W'(part_cross_q >> (SQUARE_DROP - HALF_W)) +
          SQUARE_W'(part_low_q >> SQUARE_DROP);
    end
  end

  // N_j = P_j^2 - 4 |C_j|^2 and W_j^2 = 4 |C_j|^2
  always_ff @(posedge clk) begin
    if (square_ctrl_q.valid) begin
      if (square_ctrl_q.first) begin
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
  logic        [  VAL_W-1:0] part_mant_q     [EST_GROUPS];
  logic signed [   LEAD_W:0] part_shift_q    [EST_GROUPS];
  logic        [  VAL_W-1:0] part_power_q    [EST_GROUPS];
  logic                      root_valid;
  logic        [  VAL_W-1:0] root;
  logic        [ LEAD_W-1:0] diff_lead;

  assign diff_lead = LEAD_W'(lead_one(64'(diff_q[DIFF_W-2:0])));

  amr_sqrt #(
      .IN_W(ROOT_IN_W)
  ) u_sqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (square_ctrl_q.group_done),
      .in_x     (ROOT_IN_W'(width_q >> ROOT_DROP)),
      .out_valid(root_valid),
      .out_root (root)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_in_index_q <= '0;
    end else if (restart) begin
      root_in_index_q <= '0;
    end else if (square_ctrl_q.group_done) begin
      root_in_index_q <= root_in_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (square_ctrl_q.group_done) begin
      part_mant_q[root_in_index_q] <= diff_q <= 0 ? '0 : mant16(64'(diff_q[DIFF_W-2:0]), diff_lead);
      part_shift_q[root_in_index_q] <= $signed({1'b0, diff_lead}) - (LEAD_W + 1)'(VAL_W - 1);
      part_power_q[root_in_index_q] <= power_hold_q;
    end
  end

  // ==========================================================================
  // Group quotients and their sum
  // ==========================================================================

  logic        [ROOT_IN_W-1:0] recip_x_q;
  logic                        recip_valid;
  logic        [   MANT_W-1:0] recip_mant;
  logic        [          5:0] recip_shift;
  logic        [    VAL_W-1:0] recip_mant16;
  logic        [  2*VAL_W-1:0] part_prod_q;
  logic signed [EXP_SUM_W-1:0] part_exp_q;
  logic                        final_go;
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
      .in_valid (quotient_ctrl_q.recip_go),
      .in_x     (recip_x_q),
      .out_valid(recip_valid),
      .out_mant (recip_mant),
      .out_shift(recip_shift)
  );

  // The mantissa lies in (2^16, 2^17], so two bits off leaves 16 bits.
  assign recip_mant16 = VAL_W'((recip_mant + MANT_W'(2)) >> 2);

  // 2 S = P - sum, in the same units
  assign rest = (ACC_W'(power_norm_q) << SUM_FRAC) - quotient_ctrl_q.parts_sum;
  assign sum_lead = LEAD_W'(lead_one(64'(quotient_ctrl_q.parts_sum)));
  assign sum_mant = mant16(64'(quotient_ctrl_q.parts_sum), sum_lead);
  assign sum_shift = $signed({1'b0, sum_lead}) - (LEAD_W + 1)'(VAL_W - 1);
  assign final_go     = quotient_ctrl_q.parts_done == (GROUP_W + 1)'(EST_GROUPS) && !quotient_ctrl_q.final_started;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quotient_ctrl_q <= '0;
    end else if (restart) begin
      quotient_ctrl_q <= '0;
    end else begin
      quotient_ctrl_q.recip_go    <= root_valid || final_go;
      quotient_ctrl_q.part_valid <= recip_valid && !quotient_ctrl_q.recip_final;
      quotient_ctrl_q.final_valid <= recip_valid && quotient_ctrl_q.recip_final;
      if (root_valid) begin
        quotient_ctrl_q.root_out_index <= quotient_ctrl_q.root_out_index + 1'b1;
      end
      if (final_go) begin
        quotient_ctrl_q.final_started <= 1'b1;
        quotient_ctrl_q.recip_final   <= 1'b1;
      end
      if (quotient_ctrl_q.part_valid) begin
        quotient_ctrl_q.parts_done <= quotient_ctrl_q.parts_done + 1'b1;
        quotient_ctrl_q.parts_sum <= quotient_ctrl_q.parts_sum + ACC_W'(place(
            part_prod_q, int'(part_exp_q), ACC_W
        ));
      end
    end
  end

  // The root and the scaled P_j both stand for 2^20 units.
  always_ff @(posedge clk) begin
    if (root_valid) begin
      recip_x_q <= ROOT_IN_W'(part_power_q[quotient_ctrl_q.root_out_index]) + ROOT_IN_W'(root);
    end else if (final_go) begin
      recip_x_q <= ROOT_IN_W'(rest >> FINAL_DROP);
    end
  end

  // The part is N_j 2^26 / (2^20 den) = mant x recip 2^(shift - rshift - 9),
  // placed with SUM_FRAC fractional bits. Results come in group order.
  logic [GROUP_W-1:0] recip_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_index_q <= '0;
    end else if (restart) begin
      recip_index_q <= '0;
    end else if (recip_valid && !quotient_ctrl_q.recip_final) begin
      recip_index_q <= recip_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (recip_valid) begin
      part_prod_q <= (2 * VAL_W)'(part_mant_q[recip_index_q]) * (2 * VAL_W)'(recip_mant16);
      part_exp_q  <= EXP_SUM_W'(part_shift_q[recip_index_q]) - EXP_SUM_W'(recip_shift) +
          EXP_SUM_W'(SUM_FRAC) + EXP_SUM_W'(SQUARE_DROP) -
          EXP_SUM_W'(DEN_SHIFT + 15);
    end
  end

  // ==========================================================================
  // q = sum / (P - sum)
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (final_go) begin
      sum_mant_q  <= sum_mant;
      sum_shift_q <= sum_shift;
      sum_zero_q  <= quotient_ctrl_q.parts_sum == '0;
      rest_zero_q <= rest[ACC_W-1] || (rest >> FINAL_DROP) == '0;
    end
  end

  // With the rest scaled by 2^-FINAL_DROP, q = prod 2^(shift - 15 - rshift - FINAL_DROP).
  always_ff @(posedge clk) begin
    if (recip_valid && quotient_ctrl_q.recip_final) begin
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
    end else if (restart) begin
      noise_post_ready <= 1'b0;
    end else if (quotient_ctrl_q.final_valid) begin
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
