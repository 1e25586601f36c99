// ============================================================================
// amr_ctrl_timing.sv : input-side timing accumulator, moves and slips
// ============================================================================

module amr_ctrl_timing
  import amr_pkg::*;
#(
    parameter int unsigned SYNC_OFS_W = 3
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         locked,
    input  logic                         stop,
    input  logic                         timing_enable,
    input  logic                         sync_confirm,
    input  logic signed [SYNC_OFS_W-1:0] sync_offset,
    input  logic                         create,
    input  slot_type_e                   create_type,
    input  logic                         create_midamble,
    input  logic                         create_rebase,
    input  logic                         create_acquire,
    input  logic                         create_new_sf,
    input  logic        [  SF_SEQ_W-1:0] create_sf_seq,
    input  logic        [  SF_SEQ_W-1:0] current_sf_seq,
    input  timing_t                      eq_timing,
    input  logic                         eq_status_valid,
    input  eq_status_t                   eq_status,
    input  logic                         ch_status_valid,
    input  ch_status_t                   ch_status,
    output logic signed [           1:0] timing_move,
    output logic        [SLOT_NUM_W-1:0] timing_slot_num,
    output logic signed [ WIN_OFS_W-1:0] timing_win_offset,
    output logic        [   EPOCH_W-1:0] timing_epoch,
    output logic                         timing_lock_first,
    output logic                         timing_erase,
    output logic                         timing_slip_taken
);

  localparam int unsigned POS_W = 16;
  localparam int unsigned RATE16_W = RATE_W - (RATE_FRAC - TAU_FRAC) + 1;
  localparam int unsigned PROD_W = RATE_W + SLOT_NUM_W + 1;
  localparam int unsigned RATE_SHIFT = RATE_FRAC - TAU_FRAC;
  localparam int unsigned SF_SLOTS = 4;
  localparam int unsigned SF_IDX_W = $clog2(SF_SLOTS);
  localparam int unsigned RECENT_W = 6;

  // A confirmed sync pulls A by a quarter of its error
  localparam int unsigned SYNC_GAIN_SHIFT = 2;

  // Hysteresis of 5/8 sample in the format of tau
  localparam logic signed [TAU_W-1:0] MOVE_UP = TAU_W'(5 << (TAU_FRAC - 3));
  localparam logic signed [TAU_W-1:0] MOVE_DOWN = -TAU_W'(5 << (TAU_FRAC - 3));

  // A move against the latest one needs 7/8 sample, so that the noise of
  // the sync correction cannot turn a window back and forth.
  localparam logic signed [TAU_W-1:0] TURN_UP = TAU_W'(7 << (TAU_FRAC - 3));
  localparam logic signed [TAU_W-1:0] TURN_DOWN = -TAU_W'(7 << (TAU_FRAC - 3));

  // Rate rounded half up to the fraction of tau
  function automatic logic signed [RATE_W:0] round_rate(input logic signed [RATE_W-1:0] rate);
    logic signed [RATE_W:0] wide;
    wide = (RATE_W + 1)'(rate) + (RATE_W + 1)'(signed'(1 << (RATE_SHIFT - 1)));
    return wide >>> RATE_SHIFT;
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================

  // The accumulator is held as the difference D = A - W, because only that
  // difference and W relative to a CE window are ever used.
  logic signed [     TAU_W-1:0] diff_q;
  logic signed [     TAU_W-1:0] diff_adv_q;
  logic signed [  RATE16_W-1:0] rate16_q;
  logic        [     POS_W-1:0] pos_q;
  logic        [     POS_W-1:0] pos_ce_q;
  logic        [SLOT_NUM_W-1:0] slot_num_q;
  logic        [   EPOCH_W-1:0] epoch_q;
  logic                         lock_first_q;
  logic signed [           1:0] last_move_q;

  logic                         slip_pending_q;
  logic signed [           1:0] slip_dir_q;
  logic        [SLOT_NUM_W-1:0] slip_slot_q;
  logic        [  RECENT_W-1:0] slip_recent_q;

  logic        [  SF_SLOTS-1:0] ce_valid_q;
  logic        [  SF_SEQ_W-1:0] ce_sf_q         [SF_SLOTS];
  logic        [     POS_W-1:0] ce_pos_q        [SF_SLOTS];
  logic signed [     TAU_W-1:0] ce_diff_q       [SF_SLOTS];

  // ==========================================================================
  // Move of the slot being created
  // ==========================================================================

  // Only SYNC, HDR and DATA slots move. The pair's two slots share one
  // position, and the CE slot keeps the pair's position so that the
  // reference of a superframe is known when its pair is created.
  logic                         movable_c;
  logic                         hyst_up_c;
  logic                         hyst_down_c;
  logic signed [           1:0] move_c;
  logic                         slip_move_c;
  logic        [     POS_W-1:0] pos_next_c;
  logic        [     POS_W-1:0] pos_ce_next_c;
  logic        [SLOT_NUM_W-1:0] slot_num_next_c;
  logic        [   EPOCH_W-1:0] epoch_next_c;
  logic signed [     TAU_W-1:0] diff_create_c;

  always_comb begin
    movable_c   = !create_rebase
                && (create_type == SLOT_SYNC || create_type == SLOT_HDR || create_type == SLOT_DATA);
    hyst_up_c = diff_adv_q > (last_move_q < 0 ? TURN_UP : MOVE_UP);
    hyst_down_c = diff_adv_q < (last_move_q > 0 ? TURN_DOWN : MOVE_DOWN);
    slip_move_c = movable_c && slip_pending_q;

    if (!movable_c) begin
      move_c = 2'sd0;
    end else if (slip_pending_q) begin
      move_c = slip_dir_q;
    end else if (hyst_up_c) begin
      move_c = 2'sd1;
    end else if (hyst_down_c) begin
      move_c = -2'sd1;
    end else begin
      move_c = 2'sd0;
    end

    pos_next_c      = create_acquire ? '0 : pos_q + POS_W'(unsigned'(POS_W'(move_c)));
    pos_ce_next_c   = create_type == SLOT_PAIR && !create_midamble ? pos_next_c : pos_ce_q;
    slot_num_next_c = create_acquire ? '0 : slot_num_q + SLOT_NUM_W'(1'b1);
    epoch_next_c    = create_acquire ? '0 : epoch_q + EPOCH_W'(slip_move_c);
  end

  assign timing_move       = move_c;
  assign timing_slot_num   = slot_num_next_c;
  assign timing_win_offset = WIN_OFS_W'(pos_next_c - pos_ce_next_c);
  assign timing_epoch      = epoch_next_c;
  assign timing_lock_first = create_new_sf ? create_acquire : lock_first_q;
  assign timing_erase      = slip_pending_q && !slip_move_c && !create_rebase;

  // ==========================================================================
  // Sync correction
  // ==========================================================================

  // The error d = (E - P) - (A_P - W) is formed from the confirmed offset and
  // A - W after the preamble pair. Both settle hundreds of cycles before the
  // CE slot, so the two stages below just follow them while a confirmation
  // is pending.
  logic                         sync_pending_q;
  logic signed [SYNC_OFS_W-1:0] sync_offset_q;
  logic signed [     TAU_W-1:0] sync_pair_diff_q;
  logic signed [     TAU_W-1:0] sync_error_q;
  logic signed [     TAU_W-1:0] sync_corr_q;
  logic                         sync_apply_q;
  logic                         sync_take_c;
  logic                         sync_ce_c;

  always_comb begin
    sync_take_c = sync_confirm && timing_enable && locked && !stop;
    sync_ce_c   = create && create_type == SLOT_CE && sync_pending_q && !slip_pending_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_pending_q   <= 1'b0;
      sync_offset_q    <= '0;
      sync_pair_diff_q <= '0;
      sync_error_q     <= '0;
      sync_corr_q      <= '0;
      sync_apply_q     <= 1'b0;
    end else begin
      sync_apply_q <= sync_ce_c && !stop;
      if (sync_pending_q) begin
        sync_error_q <= (TAU_W'(sync_offset_q) <<< TAU_FRAC) - sync_pair_diff_q;
        sync_corr_q  <= (sync_error_q + TAU_W'(1 << (SYNC_GAIN_SHIFT - 1))) >>> SYNC_GAIN_SHIFT;
      end

      if (create && create_type == SLOT_PAIR && !create_midamble) begin
        sync_pair_diff_q <= diff_create_c;
      end

      if (stop || (create && (create_rebase || create_type == SLOT_SYNC || create_type == SLOT_CE)))
      begin
        sync_pending_q <= 1'b0;
      end else if (sync_take_c) begin
        sync_pending_q <= 1'b1;
        sync_offset_q  <= sync_offset;
      end
    end
  end

  // ==========================================================================
  // Timing reports
  // ==========================================================================

  // A report is applied in three steps: take, form the two terms, add. A
  // slot created or a sync correction between the second and third step
  // changes W, the slot count, A or A_CE, so the terms are formed again.
  typedef enum logic [1:0] {
    REP_IDLE,
    REP_FORM,
    REP_ADD
  } rep_state_e;

  rep_state_e                   rep_state_q;
  logic                         disturb_c;
  timing_t                      rep_q;
  logic        [  SF_IDX_W-1:0] rep_idx;
  logic                         rep_known_c;
  logic                         rep_recent_c;
  logic        [SLOT_NUM_W-1:0] rep_age_c;
  logic        [SLOT_NUM_W-1:0] rep_since_slip_c;
  logic signed [    PROD_W-1:0] rep_prod_c;
  logic signed [     TAU_W-1:0] rep_base_c;
  logic signed [    PROD_W-1:0] rep_prod_q;
  logic signed [     TAU_W-1:0] rep_base_q;
  logic signed [     TAU_W-1:0] rep_drift_c;
  logic signed [     TAU_W-1:0] rep_diff_c;
  logic signed [  RATE16_W-1:0] rep_rate16_c;
  logic                         rep_drop_c;
  logic                         rep_apply_c;

  assign disturb_c = create || sync_apply_q;

  always_comb begin
    rep_idx = rep_q.sf_seq[SF_IDX_W-1:0];
    rep_known_c = ce_valid_q[rep_idx] && ce_sf_q[rep_idx] == rep_q.sf_seq;
    rep_age_c = slot_num_q - rep_q.slot_num;
    rep_since_slip_c = rep_q.slot_num - slip_slot_q;
    rep_recent_c = slip_recent_q != '0 && rep_since_slip_c[SLOT_NUM_W-1];
    rep_prod_c = PROD_W'(rep_q.rate) * signed'(PROD_W'({1'b0, rep_age_c}));
    rep_base_c = (TAU_W'(signed'(WIN_OFS_W'(ce_pos_q[rep_idx] - pos_q))) <<< TAU_FRAC)
               + ce_diff_q[rep_idx] + rep_q.tau;
    rep_drift_c = TAU_W'((rep_prod_q + PROD_W'(1 << (RATE_SHIFT - 1))) >>> RATE_SHIFT);
    rep_diff_c = rep_base_q + rep_drift_c;
    rep_rate16_c = RATE16_W'(round_rate(rep_q.rate));

    // Reports wait while a slip waits, and a report of a slot created
    // before the latest slip move is stale.
    rep_drop_c = !locked || stop || !rep_known_c || rep_recent_c;
    rep_apply_c = rep_state_q == REP_ADD && !disturb_c && !slip_pending_q && !rep_drop_c;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_state_q <= REP_IDLE;
      rep_q       <= '0;
      rep_prod_q  <= '0;
      rep_base_q  <= '0;
    end else begin
      if (eq_timing.valid) begin
        rep_q       <= eq_timing;
        rep_state_q <= REP_FORM;
      end else begin
        case (rep_state_q)
          REP_FORM: begin
            rep_state_q <= disturb_c ? REP_FORM : REP_ADD;
          end
          REP_ADD: begin
            if (disturb_c) begin
              rep_state_q <= REP_FORM;
            end else if (!slip_pending_q || rep_drop_c) begin
              rep_state_q <= REP_IDLE;
            end
          end
          default: begin
            rep_state_q <= REP_IDLE;
          end
        endcase
      end
      if (rep_state_q == REP_FORM) begin
        rep_prod_q <= rep_prod_c;
        rep_base_q <= rep_base_c;
      end
    end
  end

  // ==========================================================================
  // Accumulator and window position
  // ==========================================================================

  always_comb begin
    diff_create_c = diff_q + TAU_W'(rate16_q);
    if (!slip_move_c) begin
      diff_create_c = diff_create_c - (TAU_W'(move_c) <<< TAU_FRAC);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diff_q       <= '0;
      diff_adv_q   <= '0;
      rate16_q     <= '0;
      pos_q        <= '0;
      pos_ce_q     <= '0;
      slot_num_q   <= '0;
      epoch_q      <= '0;
      lock_first_q <= 1'b0;
      last_move_q  <= '0;
    end else begin
      diff_adv_q <= diff_q + TAU_W'(rate16_q);
      if (create && create_acquire) begin
        diff_q   <= '0;
        rate16_q <= '0;
      end else if (create && create_rebase) begin
        diff_q <= '0;
      end else if (create) begin
        diff_q <= diff_create_c;
      end else if (sync_apply_q) begin
        diff_q <= diff_q + sync_corr_q;
      end else if (rep_apply_c) begin
        diff_q   <= rep_diff_c;
        rate16_q <= rep_rate16_c;
      end
      if (create) begin
        pos_q      <= pos_next_c;
        pos_ce_q   <= pos_ce_next_c;
        slot_num_q <= slot_num_next_c;
        epoch_q    <= epoch_next_c;
      end
      if (create && create_new_sf) begin
        lock_first_q <= create_acquire;
      end
      if (create && (create_acquire || create_rebase)) begin
        last_move_q <= '0;
      end else if (create && move_c != 2'sd0 && !slip_move_c) begin
        last_move_q <= move_c;
      end
    end
  end

  // Each superframe's CE: its W, taken at the pair, and its A - W, taken
  // when the CE slot is created
  logic [SF_IDX_W-1:0] create_idx;

  assign create_idx = create_sf_seq[SF_IDX_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_valid_q <= '0;
      for (int i = 0; i < SF_SLOTS; i++) begin
        ce_sf_q[i]   <= '0;
        ce_pos_q[i]  <= '0;
        ce_diff_q[i] <= '0;
      end
    end else if (create && create_type == SLOT_PAIR && !create_midamble) begin
      if (create_acquire) begin
        ce_valid_q <= '0;
      end else begin
        ce_valid_q[create_idx] <= 1'b0;
      end
      ce_sf_q[create_idx]  <= create_sf_seq;
      ce_pos_q[create_idx] <= pos_next_c;
    end else if (create && create_type == SLOT_CE) begin
      ce_valid_q[create_idx] <= 1'b1;
      ce_diff_q[create_idx]  <= diff_create_c;
    end else if (sync_apply_q) begin
      for (int i = 0; i < SF_SLOTS; i++) begin
        ce_diff_q[i] <= ce_diff_q[i] + sync_corr_q;
      end
    end
  end

  // ==========================================================================
  // Slips
  // ==========================================================================

  // A slip report counts only for a symbol of the current epoch and of the
  // superframe still being created, so one slip moves the window once.
  logic              eq_slip_c;
  logic              ch_slip_c;
  logic              slip_take_c;
  logic signed [1:0] slip_value_c;

  always_comb begin
    eq_slip_c    = eq_status_valid && eq_status.slip != 2'sd0
                 && eq_status.desc.epoch == epoch_q && eq_status.desc.sf_seq == current_sf_seq;
    ch_slip_c    = ch_status_valid && ch_status.slip != 2'sd0
                 && ch_status.desc.epoch == epoch_q && ch_status.desc.sf_seq == current_sf_seq;
    slip_value_c = eq_slip_c ? eq_status.slip : ch_status.slip;
    slip_take_c = (eq_slip_c || ch_slip_c) && locked && !stop && !slip_pending_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_pending_q    <= 1'b0;
      slip_dir_q        <= '0;
      slip_slot_q       <= '0;
      slip_recent_q     <= '0;
      timing_slip_taken <= 1'b0;
    end else begin
      timing_slip_taken <= slip_take_c;
      if (stop || (create && create_rebase)) begin
        slip_pending_q <= 1'b0;
      end else if (slip_take_c) begin
        slip_pending_q <= 1'b1;
        slip_dir_q     <= slip_value_c;
      end else if (create && slip_move_c) begin
        slip_pending_q <= 1'b0;
      end

      // The move is forgotten when the schedule stops or the slot count
      // restarts, because its slot number means nothing in a new count.
      if (stop || (create && create_acquire)) begin
        slip_recent_q <= '0;
      end else if (create && slip_move_c) begin
        slip_slot_q   <= slot_num_next_c;
        slip_recent_q <= '1;
      end else if (create && slip_recent_q != '0) begin
        slip_recent_q <= slip_recent_q - RECENT_W'(1'b1);
      end
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{eq_status.evm, eq_status.evm_erase, eq_status.evm_loss,
                           eq_status.pilots_short, eq_status.evm_none, eq_status.slope, eq_status.desc,
                           ch_status.desc,
                           rep_q.valid};

endmodule
