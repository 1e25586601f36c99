// ============================================================================
// amr_corrector.sv : widely linear IQ correction and derotation
// ============================================================================

module amr_corrector
  import amr_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   dly_corr_valid,
    input  slot_beat_t             dly_corr_beat,
    input  logic                   ctrl_corr_arm,
    input  logic                   ctrl_corr_keep,
    input  coef_set_t              ctrl_corr_set,
    input  logic       [      1:0] ctrl_corr_set_id,
    input  logic                   eq_corr_delta_valid,
    input  logic       [NCO_W-1:0] eq_corr_delta,
    output logic                   corr_align_valid,
    output slot_beat_t             corr_align_beat
);

  localparam int unsigned TRIG_W = 17;
  localparam int unsigned LATENCY = 7;
  localparam int unsigned SET_ID_W = $bits(ctrl_corr_set_id);
  localparam int unsigned DELTA_HOLD = 576;
  localparam int unsigned HOLD_W = $clog2(DELTA_HOLD);
  localparam logic signed [COEF_W-1:0] COEF_ONE = COEF_W'(1 << COEF_FRAC);

  // Beat fields that bypass the arithmetic
  typedef struct packed {
    logic [LANES-1:0] sat;
    logic [LANES-1:0] unc;
    logic             slot_start;
    slot_desc_t       desc;
  } side_t;

  // ==========================================================================
  // Swap decision
  // ==========================================================================

  logic                       in_start;
  slot_type_e                 in_type;
  logic                       take_set;
  logic                       take_new;
  logic                       take_delta;

  logic                       set_pending_q;
  logic                       set_keep_q;
  coef_set_t                  set_q;
  logic        [SET_ID_W-1:0] set_id_q;
  logic                       delta_pending_q;
  logic        [   NCO_W-1:0] delta_q;
  logic                       delta_accept;
  logic        [  HOLD_W-1:0] delta_hold_q;

  logic signed [  COEF_W-1:0] c11_q;
  logic signed [  COEF_W-1:0] c12_q;
  logic signed [  COEF_W-1:0] c21_q;
  logic signed [  COEF_W-1:0] c22_q;
  logic        [   NCO_W-1:0] step_abs_q;
  logic        [   NCO_W-1:0] step_delta_q;
  logic        [   NCO_W-1:0] step_q;
  logic        [SET_ID_W-1:0] coef_id_q;
  logic                       rejected_q;
  logic        [   NCO_W-1:0] step_abs_next;
  logic        [   NCO_W-1:0] step_delta_next;
  logic        [SET_ID_W-1:0] coef_id_next;
  logic                       rejected_next;

  assign in_start = dly_corr_valid && dly_corr_beat.slot_start;
  assign in_type = dly_corr_beat.desc.slot_type;
  assign take_set = in_start && set_pending_q && in_type != SLOT_PAIR && in_type != SLOT_PAIR2;
  assign take_new = take_set && !set_keep_q;
  assign take_delta = in_start && delta_pending_q && in_type == SLOT_DATA && !take_new;

  // A delta that arrives less than two slots after a new set is taken was
  // formed from a symbol corrected under the old set, so it is dropped like
  // a pending one. The new set's first symbol gives its delta no earlier
  // than 727 cycles after the take.
  assign delta_accept = eq_corr_delta_valid && !take_new && delta_hold_q == '0;

  assign step_abs_next = take_new ? {set_q.nco_step} : step_abs_q;
  assign step_delta_next = take_new ? '0 : take_delta ? delta_q : step_delta_q;
  assign coef_id_next = take_new ? set_id_q : coef_id_q;
  assign rejected_next = take_set ? set_keep_q : rejected_q;

  // Pending set and delta
  // An arm in the cycle of a take replaces what was taken, so the newest
  // request is the one left pending.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_pending_q   <= 1'b0;
      set_keep_q      <= 1'b0;
      set_q           <= '0;
      set_id_q        <= '0;
      delta_pending_q <= 1'b0;
      delta_q         <= '0;
      delta_hold_q    <= '0;
    end else begin
      if (ctrl_corr_arm) begin
        set_pending_q <= 1'b1;
        set_keep_q    <= ctrl_corr_keep;
        set_q         <= ctrl_corr_set;
        set_id_q      <= ctrl_corr_set_id;
      end else if (take_set) begin
        set_pending_q <= 1'b0;
      end
      if (take_new) begin
        delta_hold_q <= HOLD_W'(DELTA_HOLD - 1);
      end else if (delta_hold_q != '0) begin
        delta_hold_q <= delta_hold_q - 1'b1;
      end
      if (delta_accept) begin
        delta_pending_q <= 1'b1;
        delta_q         <= eq_corr_delta;
      end else if (take_delta || take_new) begin
        delta_pending_q <= 1'b0;
      end
    end
  end

  // Active set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c11_q        <= COEF_ONE;
      c12_q        <= '0;
      c21_q        <= '0;
      c22_q        <= COEF_ONE;
      step_abs_q   <= '0;
      step_delta_q <= '0;
      step_q       <= '0;
      coef_id_q    <= '0;
      rejected_q   <= 1'b0;
    end else begin
      if (take_new) begin
        c11_q      <= set_q.c11;
        c12_q      <= set_q.c12;
        c21_q      <= set_q.c21;
        c22_q      <= set_q.c22;
        step_abs_q <= step_abs_next;
        coef_id_q  <= coef_id_next;
      end
      if (take_new || take_delta) begin
        step_delta_q <= step_delta_next;
        step_q       <= step_abs_next + step_delta_next;
      end
      if (take_set) begin
        rejected_q <= rejected_next;
      end
    end
  end

  // ==========================================================================
  // Input stage
  // ==========================================================================

  side_t             in_side;
  logic              s1_valid_q;
  cplx_t [LANES-1:0] s1_sample_q;
  side_t             s1_side_q;

  always_comb begin
    in_side                   = '0;
    in_side.sat               = dly_corr_beat.beat.sat;
    in_side.unc               = dly_corr_beat.beat.unc;
    in_side.slot_start        = dly_corr_beat.slot_start;
    in_side.desc              = dly_corr_beat.desc;
    in_side.desc.coef_id      = coef_id_next;
    in_side.desc.est_rejected = rejected_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= dly_corr_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_sample_q <= dly_corr_beat.beat.sample;
    s1_side_q   <= in_side;
  end

  // ==========================================================================
  // Matrix, NCO and rotation
  // ==========================================================================

  cplx_t       [ LANES-1:0] s4_sample;
  logic        [ LANES-1:0] s4_sat;
  logic signed [TRIG_W-1:0] s4_cos    [LANES];
  logic signed [TRIG_W-1:0] s4_sin    [LANES];
  cplx_t       [ LANES-1:0] s7_sample;
  logic        [ LANES-1:0] s7_sat;

  amr_corr_matrix u_matrix (
      .clk       (clk),
      .in_sample (s1_sample_q),
      .c11       (c11_q),
      .c12       (c12_q),
      .c21       (c21_q),
      .c22       (c22_q),
      .out_sample(s4_sample),
      .out_sat   (s4_sat)
  );

  amr_corr_nco #(
      .TRIG_W(TRIG_W)
  ) u_nco (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(s1_valid_q),
      .in_step (step_q),
      .out_cos (s4_cos),
      .out_sin (s4_sin)
  );

  amr_corr_rotate #(
      .TRIG_W(TRIG_W)
  ) u_rotate (
      .clk       (clk),
      .in_sample (s4_sample),
      .in_cos    (s4_cos),
      .in_sin    (s4_sin),
      .out_sample(s7_sample),
      .out_sat   (s7_sat)
  );

  // ==========================================================================
  // Side channel
  // ==========================================================================

  // Valid and bypass fields of stages 2 to 7. The matrix saturation joins
  // at stage 5, the rotation's at the output.
  logic  [LATENCY:2] valid_q;
  side_t             side_q  [2:LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-1:2], s1_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    side_q[2] <= s1_side_q;
    side_q[3] <= side_q[2];
    side_q[4] <= side_q[3];
    side_q[5] <= '{
        sat: side_q[4].sat | s4_sat,
        unc: side_q[4].unc,
        slot_start: side_q[4].slot_start,
        desc: side_q[4].desc
    };
    side_q[6] <= side_q[5];
    side_q[7] <= side_q[6];
  end

  // ==========================================================================
  // Output
  // ==========================================================================

  assign corr_align_valid = valid_q[LATENCY];

  always_comb begin
    corr_align_beat             = '0;
    corr_align_beat.beat.sample = s7_sample;
    corr_align_beat.beat.sat    = side_q[LATENCY].sat | s7_sat;
    corr_align_beat.beat.unc    = side_q[LATENCY].unc;
    corr_align_beat.slot_start  = side_q[LATENCY].slot_start && valid_q[LATENCY];
    corr_align_beat.desc        = side_q[LATENCY].desc;
  end

endmodule
