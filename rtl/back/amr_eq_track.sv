// ============================================================================
// amr_eq_track.sv : timing loop, ramp set-up and residual offset loop
// ============================================================================

module amr_eq_track
  import amr_pkg::*;
#(
    parameter int unsigned RAMP_W    = TAU_FRAC + FFT_LOG2,
    parameter int unsigned STEP_W    = 3,
    parameter int unsigned ANG_W     = 16,
    parameter int unsigned FINE_W    = 24,
    parameter int unsigned FINE_FRAC = 22
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  cfg_eq_t                                   cfg,
    input  logic                                      sym_start,
    input  slot_desc_t                                sym_desc,
    input  logic                                      fine_valid,
    input  logic signed [     FINE_W-1:0]             fine_e,
    input  logic                                      result_valid,
    input  slot_desc_t                                result_desc,
    input  logic                                      result_parity,
    input  logic                                      result_erase,
    input  logic signed [     SLIP_W-1:0]             result_slip,
    input  logic signed [      ANG_W-1:0]             result_cpe,
    input  logic signed [      ANG_W-1:0]             loop_cpe,
    input  logic                                      ch_slip_valid,
    input  logic signed [     SLIP_W-1:0]             ch_slip,
    input  logic                                      ctrl_eq_loop_clear,
    output logic        [     RAMP_W-1:0]             pilot_base,
    output logic        [(1<<STEP_W)-1:1][RAMP_W-1:0] pilot_step,
    output logic                                      apply_valid,
    output logic                                      apply_parity,
    output logic                                      apply_erase,
    output logic signed [      ANG_W-1:0]             apply_cpe,
    output logic        [     RAMP_W-1:0]             apply_base,
    output logic        [(1<<STEP_W)-1:1][RAMP_W-1:0] apply_step,
    output logic signed [     RATE_W-1:0]             apply_rate,
    output logic                                      eq_corr_delta_valid,
    output logic        [      NCO_W-1:0]             eq_corr_delta,
    output timing_t                                   eq_timing
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned STEPS = (1 << STEP_W) - 1;
  localparam int unsigned D_W = SLOT_NUM_W + 1;
  localparam int unsigned RD_W = RATE_W + D_W;
  localparam int unsigned RD_DROP = RATE_FRAC - TAU_FRAC;
  localparam int unsigned SUM_W = TAU_W + 1;
  localparam int unsigned TAU_DROP = FINE_FRAC - TAU_FRAC;
  localparam logic signed [TAU_W-1:0] TAU_MAX = TAU_W'((1 << (TAU_W - 1)) - 1);
  localparam logic signed [RATE_W-1:0] RATE_MAX = RATE_W'((1 << (RATE_W - 1)) - 1);

  // Each ramp starts one step before its first tone. Pilots are 20 tones
  // apart from -550, and data tones start at -560.
  localparam int unsigned PILOT_SPACING = 20;
  localparam int unsigned PILOT_BEFORE = 570;
  localparam int unsigned DATA_BEFORE = 561;

  function automatic logic signed [TAU_W-1:0] clamp_tau(input logic signed [SUM_W:0] value);
    if (value > (SUM_W + 1)'(TAU_MAX)) return TAU_MAX;
    if (value < -(SUM_W + 1)'(TAU_MAX)) return -TAU_MAX;
    return TAU_W'(value);
  endfunction

  function automatic logic signed [RATE_W-1:0] clamp_rate(input logic signed [RATE_W:0] value);
    if (value > (RATE_W + 1)'(RATE_MAX)) return RATE_MAX;
    if (value < -(RATE_W + 1)'(RATE_MAX)) return -RATE_MAX;
    return RATE_W'(value);
  endfunction

  function automatic logic signed [RATE_W-1:0] clamp_fine(input logic signed [FINE_W-1:0] value);
    if (value > FINE_W'(RATE_MAX)) return RATE_MAX;
    if (value < -FINE_W'(RATE_MAX)) return -RATE_MAX;
    return RATE_W'(value);
  endfunction

  // ==========================================================================
  // Loop state
  // ==========================================================================

  logic signed [     TAU_W-1:0] tau_q;
  logic signed [    RATE_W-1:0] rate_q;
  logic        [SLOT_NUM_W-1:0] slot_q;
  logic        [  SF_SEQ_W-1:0] sf_q;
  logic                         sf_known_q;

  // Prediction of the symbol in flight
  logic signed [     TAU_W-1:0] tau_pred_q;
  logic        [SLOT_NUM_W-1:0] pred_slot_q;
  logic signed [ WIN_OFS_W-1:0] pred_win_q;

  // Fine residual scaled by the gain shifts, taken before the decision
  logic signed [     TAU_W-1:0] fine_tau_q;
  logic signed [    RATE_W-1:0] fine_rate_q;
  logic signed [     TAU_W-1:0] fine_full_q;

  // ==========================================================================
  // Rebase at a new superframe
  // ==========================================================================

  // The channel estimator passes no CE symbol on, so the CE event is applied
  // with the first header or data symbol of a new superframe, at the CE's
  // slot number found from the slot map.
  logic                         new_sf;
  logic        [SLOT_NUM_W-1:0] ce_slot;
  logic        [SLOT_NUM_W-1:0] data_offset;

  assign new_sf = !sf_known_q || sym_desc.sf_seq != sf_q;
  assign data_offset = SLOT_NUM_W'(sym_desc.data_index) +
      SLOT_NUM_W'({sym_desc.data_index >> $clog2(
      MIDAMBLE_PERIOD
  ), 1'b0});

  always_comb begin
    if (sym_desc.slot_type == SLOT_HDR) begin
      ce_slot = sym_desc.slot_num - SLOT_NUM_W'(1);
    end else begin
      ce_slot = sym_desc.slot_num - SLOT_NUM_W'(2) - data_offset;
    end
  end

  // ==========================================================================
  // Prediction, stages p1 to p4
  // ==========================================================================

  logic [4:0] pred_valid_q;
  logic [D_W-1:0] distance_q;
  logic signed [RD_W-1:0] rd_q;
  logic signed [TAU_W-1:0] rd_tau_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pred_valid_q <= '0;
    end else begin
      pred_valid_q <= {pred_valid_q[3:0], sym_start};
    end
  end

  always_ff @(posedge clk) begin
    if (sym_start) begin
      pred_slot_q <= sym_desc.slot_num;
      pred_win_q  <= sym_desc.win_offset;
    end
    if (pred_valid_q[0]) begin
      distance_q <= {1'b0, pred_slot_q - slot_q};
    end
    if (pred_valid_q[1]) begin
      rd_q <= rate_q * $signed(distance_q);
    end
    if (pred_valid_q[2]) begin
      rd_tau_q <= TAU_W'((rd_q + RD_W'(1 << (RD_DROP - 1))) >>> RD_DROP);
    end
  end

  // ==========================================================================
  // State writes
  // ==========================================================================

  // The state is written by the rebase at a symbol start, the prediction
  // (p4), the update at the symbol's decision and a slip reported by the
  // channel estimator. The update follows the prediction by far more than the prediction takes,
  // and a channel slip adds to both the state and the prediction, so it is
  // kept whatever it meets.
  logic                     update;
  logic                     update_slip;
  logic signed [ TAU_W-1:0] ch_step;
  logic signed [ TAU_W-1:0] update_step;
  logic signed [ TAU_W-1:0] tau_next;
  logic signed [ TAU_W-1:0] tau_measured;
  logic signed [RATE_W-1:0] rate_next;
  logic                     publish;

  assign update      = result_valid && (!result_erase || result_slip != '0);
  assign update_slip = result_slip != '0;
  assign update_step = update_slip ? TAU_W'(result_slip) <<< TAU_FRAC : fine_tau_q;

  always_comb begin
    ch_step = '0;
    if (ch_slip_valid) begin
      ch_step = TAU_W'(ch_slip) <<< TAU_FRAC;
    end
  end

  always_comb begin
    tau_next  = clamp_tau((SUM_W + 1)'(tau_q) + (SUM_W + 1)'(ch_step));
    rate_next = rate_q;
    if (update) begin
      tau_next =
          clamp_tau((SUM_W + 1)'(tau_pred_q) + (SUM_W + 1)'(update_step) + (SUM_W + 1)'(ch_step));
      if (!update_slip) begin
        rate_next = clamp_rate((RATE_W + 1)'(rate_q) + (RATE_W + 1)'(fine_rate_q));
      end
    end
    if (!cfg.timing_enable) begin
      tau_next  = '0;
      rate_next = '0;
    end
  end

  // The published timing is the full measurement tau_p + e, not the loop's
  // filtered tau. The loop's tau restarts at every CE, so a part of e left
  // out of the report would never reach the frame controller.
  always_comb begin
    tau_measured = tau_next;
    if (update && !update_slip) begin
      tau_measured =
          clamp_tau((SUM_W + 1)'(tau_pred_q) + (SUM_W + 1)'(fine_full_q) + (SUM_W + 1)'(ch_step));
    end
  end

  // Nothing is published while the loop is off, because a zero tau would
  // pull the frame controller's accumulator back over a slip move.
  assign publish = cfg.timing_enable && (update || (ch_slip_valid && ch_slip != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tau_q       <= '0;
      rate_q      <= '0;
      slot_q      <= '0;
      sf_q        <= '0;
      sf_known_q  <= 1'b0;
      tau_pred_q  <= '0;
      fine_tau_q  <= '0;
      fine_rate_q <= '0;
      fine_full_q <= '0;
    end else begin
      if (sym_start && new_sf) begin
        tau_q      <= '0;
        slot_q     <= ce_slot;
        sf_q       <= sym_desc.sf_seq;
        sf_known_q <= 1'b1;
        if (sym_desc.lock_first || !cfg.timing_enable) begin
          rate_q <= '0;
        end
      end else begin
        tau_q  <= tau_next;
        rate_q <= rate_next;
        if (update) begin
          slot_q <= result_desc.slot_num;
        end
      end

      if (pred_valid_q[3]) begin
        tau_pred_q <=
            clamp_tau((SUM_W + 1)'(tau_q) + (SUM_W + 1)'(rd_tau_q) + (SUM_W + 1)'(ch_step));
      end else if (ch_slip_valid) begin
        tau_pred_q <= clamp_tau((SUM_W + 1)'(tau_pred_q) + (SUM_W + 1)'(ch_step));
      end

      if (fine_valid) begin
        fine_tau_q  <= TAU_W'(fine_e >>> (TAU_DROP + 32'(cfg.timing_kt)));
        fine_rate_q <= clamp_fine(fine_e >>> cfg.timing_kr);
        fine_full_q <= TAU_W'(fine_e >>> TAU_DROP);
      end
    end
  end

  // ==========================================================================
  // Published state
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_timing <= '0;
    end else begin
      eq_timing.valid <= publish;
      if (publish) begin
        eq_timing.sf_seq   <= update ? result_desc.sf_seq : sf_q;
        eq_timing.slot_num <= update ? result_desc.slot_num : slot_q;
        eq_timing.tau      <= tau_measured;
        eq_timing.rate     <= rate_next;
      end
    end
  end

  // ==========================================================================
  // Ramp of the pilots, stages p5 to p8
  // ==========================================================================

  // Angles are in 2^-27 turns, so the step per tone, (tau - w) / 2,048 turns,
  // is tau - w in its own 2^-16 sample units, wrapped to one turn.
  typedef logic [RAMP_W-1:0] ramp_t;

  function automatic ramp_t ramp_of(input logic signed [TAU_W-1:0] tau,
                                    input logic signed [WIN_OFS_W-1:0] win);
    return ramp_t'(tau) - (ramp_t'(win) << TAU_FRAC);
  endfunction

  function automatic logic [STEPS:1][RAMP_W-1:0] multiples(input ramp_t unit);
    logic [STEPS:1][RAMP_W-1:0] table_bits;
    for (int unsigned m = 1; m <= STEPS; m++) begin
      table_bits[m] = ramp_t'(unit * ramp_t'(m));
    end
    return table_bits;
  endfunction

  logic  [1:0] pilot_valid_q;
  ramp_t       pilot_x_q;
  ramp_t       pilot_unit_q;
  ramp_t       pilot_high_q;
  ramp_t       pilot_low_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilot_valid_q <= '0;
    end else begin
      pilot_valid_q <= {pilot_valid_q[0], pred_valid_q[4]};
    end
  end

  always_ff @(posedge clk) begin
    if (pilot_valid_q[0] || pred_valid_q[4]) begin
      // p5: step per tone
      if (pred_valid_q[4]) begin
        pilot_x_q <= cfg.timing_enable ? ramp_of(tau_pred_q, pred_win_q) : '0;
      end
      // p6: step per pilot and the start angle in two halves
      if (pilot_valid_q[0]) begin
        pilot_unit_q <= ramp_t'(pilot_x_q * ramp_t'(PILOT_SPACING));
        pilot_high_q <= ramp_t'(-(pilot_x_q * ramp_t'(PILOT_BEFORE & ~32'hF)));
        pilot_low_q  <= ramp_t'(-(pilot_x_q * ramp_t'(PILOT_BEFORE & 32'hF)));
      end
    end
    // p7: table and start angle
    if (pilot_valid_q[1]) begin
      pilot_step <= multiples(pilot_unit_q);
      pilot_base <= pilot_high_q + pilot_low_q;
    end
  end

  // ==========================================================================
  // Ramp of the data tones, stages u1 to u3
  // ==========================================================================

  typedef struct packed {
    logic                    held;
    logic                    parity;
    logic                    erase;
    logic signed [ANG_W-1:0] cpe;
  } apply_side_t;

  logic        [2:0] apply_valid_q;
  apply_side_t       apply_side_q;
  ramp_t             data_x_q;
  ramp_t             data_high_q;
  ramp_t             data_low_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_valid_q <= '0;
      apply_side_q  <= '0;
    end else begin
      apply_valid_q <= {apply_valid_q[1:0], result_valid};
      if (result_valid) begin
        apply_side_q.held   <= !update;
        apply_side_q.parity <= result_parity;
        apply_side_q.erase  <= result_erase;
        apply_side_q.cpe    <= result_cpe;
      end
    end
  end

  // A held symbol keeps its prediction for its own data tones.
  always_ff @(posedge clk) begin
    logic signed [TAU_W-1:0] tau_used;

    // u1: step per tone from the updated or predicted tau, and the rate
    // after the symbol's own update
    if (apply_valid_q[0]) begin
      tau_used = apply_side_q.held ? tau_pred_q : tau_q;
      data_x_q   <= cfg.timing_enable ? ramp_of(tau_used, pred_win_q) : '0;
      apply_rate <= rate_q;
    end
    // u2: start angle in two halves
    if (apply_valid_q[1]) begin
      data_high_q <= ramp_t'(-(data_x_q * ramp_t'(DATA_BEFORE & ~32'hF)));
      data_low_q  <= ramp_t'(-(data_x_q * ramp_t'(DATA_BEFORE & 32'hF)));
      apply_step  <= multiples(data_x_q);
    end
    // u3
    if (apply_valid_q[2]) begin
      apply_base <= data_high_q + data_low_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_valid <= 1'b0;
    end else begin
      apply_valid <= apply_valid_q[2];
    end
  end

  assign apply_parity = apply_side_q.parity;
  assign apply_erase  = apply_side_q.erase;
  assign apply_cpe    = apply_side_q.cpe;

  // ==========================================================================
  // Residual offset loop
  // ==========================================================================

  // The phase error, in 2^-32 turns, drives a proportional and an integral
  // path. The delta is subtracted so that a positive error lowers the step.
  // The shifted terms are formed from the phase error while the EVM is
  // finished, because it is settled two cycles before the decision.
  logic signed [NCO_W-1:0] error;
  logic signed [NCO_W-1:0] integ_q;
  logic signed [NCO_W-1:0] term_p_q;
  logic signed [NCO_W-1:0] term_i_q;
  logic signed [NCO_W-1:0] term_i_late_q;
  logic signed [NCO_W-1:0] term_sum_neg_q;
  logic                    is_data;
  logic                    loop_update;

  assign error       = $signed({loop_cpe, 16'b0});
  assign is_data     = result_desc.slot_type == SLOT_DATA;
  assign loop_update = result_valid && is_data && !result_erase;

  always_ff @(posedge clk) begin
    term_p_q       <= error >>> cfg.loop_kp;
    term_i_q       <= error >>> cfg.loop_ki;
    term_i_late_q  <= term_i_q;
    term_sum_neg_q <= -(term_p_q + term_i_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integ_q             <= '0;
      eq_corr_delta       <= '0;
      eq_corr_delta_valid <= 1'b0;
    end else begin
      eq_corr_delta_valid <= result_valid && is_data;
      // A clear also drops the held delta, which was formed under the
      // estimate being replaced and would be sent again by an erased symbol.
      if (ctrl_eq_loop_clear) begin
        integ_q       <= '0;
        eq_corr_delta <= '0;
      end else if (loop_update) begin
        integ_q       <= integ_q + term_i_late_q;
        eq_corr_delta <= term_sum_neg_q - integ_q;
      end
    end
  end

  logic unused_signals;
  assign unused_signals = ^{cfg, sym_desc, result_desc};

endmodule
