// ============================================================================
// amr_ctrl_sched.sv : input-side slot schedule, markers and captures
// ============================================================================

module amr_ctrl_sched
  import amr_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  cfg_ctrl_t                  cfg,
    input  logic                       timing_enable,
    input  logic        [ CYCLE_W-1:0] cycle,
    input  ctrl_state_e                state,
    input  logic                       state_lose_lock,
    input  logic                       det_sched_valid,
    input  det_sync_t                  det_sched_sync,
    input  logic signed [COARSE_W-1:0] est_sched_mid_coarse,
    input  timing_t                    eq_sched_timing,
    input  logic                       eq_sched_valid,
    input  eq_status_t                 eq_sched_status,
    input  logic                       ch_sched_valid,
    input  ch_status_t                 ch_sched_status,
    output logic                       sched_dly_slot_start,
    output logic        [ CYCLE_W-1:0] sched_dly_slot_cycle,
    output logic        [  LANE_W-1:0] sched_dly_phase,
    output slot_desc_t                 sched_dly_desc,
    output logic                       sched_est_start,
    output logic                       sched_est_lower_half,
    output logic signed [COARSE_W-1:0] sched_est_coarse,
    output logic                       sched_est_far,
    output logic                       sched_state_acquire,
    output logic                       sched_state_confirm,
    output logic                       sched_state_retime,
    output logic                       sched_state_far,
    output logic                       sched_state_miss,
    output logic                       sched_slip_taken,
    output logic                       sched_sf_boundary,
    output logic                       sched_sync_start,
    output logic        [SF_SEQ_W-1:0] sched_sf_seq,
    output logic                       sched_hdr_copy_valid,
    output logic        [SF_SEQ_W-1:0] sched_hdr_copy_sf_seq,
    output logic        [N_DATA_W-1:0] sched_hdr_copy_n_data,
    output logic        [         5:0] sched_hdr_copy_mod_mask,
    output logic                       sched_gain_block,
    output logic                       sched_sym_framed,
    output logic                       sched_sym_abandoned
);

  localparam int unsigned SAMPLE_IDX_W = CYCLE_W + LANE_W;
  localparam logic [SAMPLE_IDX_W-1:0] SLOT_STEP = SAMPLE_IDX_W'(SLOT_SAMPLES);
  localparam logic [CYCLE_W-1:0] SLOT_STEP_CYCLES = CYCLE_W'(SLOT_CYCLES);

  // Markers are issued this many cycles after the slot's nominal start, so
  // that no marker of an abandoned schedule can overtake the pair marker of
  // a newly detected sync (reported up to 72 cycles after its end).
  localparam logic [CYCLE_W-1:0] MARKER_LAG = CYCLE_W'(96);
  localparam logic [CYCLE_W-1:0] MARKER_LATE_MAX = CYCLE_W'(1100);

  // The T1 capture starts 4 cycles ahead of T1, inside the pair's prefix,
  // on the estimator's stream, which trails the input by EST_DELAY_CYCLES.
  // The start is registered, so it is launched one cycle earlier.
  localparam logic [CYCLE_W-1:0] CAPTURE_LEAD = CYCLE_W'(PAIR_CP_CYCLES - 4 - 1 + EST_DELAY_CYCLES);

  // A predicted sync may arrive up to one prefix late, and the detector
  // reports it up to 72 cycles after its end when the first path leads the
  // strongest one by most of a prefix.
  localparam int unsigned REPORT_LATENCY_MAX = 72;
  localparam logic [CYCLE_W-1:0] CONFIRM_WAIT = CYCLE_W'(CP_CYCLES + REPORT_LATENCY_MAX);

  localparam logic [SAMPLE_IDX_W-1:0] CONFIRM_TOL = SAMPLE_IDX_W'(2);
  localparam logic [SAMPLE_IDX_W-1:0] RETIME_TOL = SAMPLE_IDX_W'(CP_LEN);
  localparam int unsigned SYNC_OFS_W = 3;
  localparam int unsigned MID_IDX_W = $clog2(MIDAMBLE_PERIOD);

  function automatic logic reached(input logic [CYCLE_W-1:0] now, input logic [CYCLE_W-1:0] target);
    logic [CYCLE_W-1:0] diff;
    diff = now - target;
    return !diff[CYCLE_W-1];
  endfunction

  function automatic logic [N_DATA_W-1:0] clamp_n_data(input logic [N_DATA_W-1:0] n_data);
    if (n_data == '0) begin
      return N_DATA_W'(1'b1);
    end else if (n_data > N_DATA_W'(N_DATA_MAX)) begin
      return N_DATA_W'(N_DATA_MAX);
    end
    return n_data;
  endfunction

  // ==========================================================================
  // Schedule state
  // ==========================================================================

  logic                           run_q;
  slot_type_e                     slot_type_q;
  logic                           slot_mid_q;
  logic                           slot_lower_q;
  logic        [  DATA_IDX_W-1:0] slot_index_q;
  logic        [SAMPLE_IDX_W-1:0] slot_p_q;
  logic        [     CYCLE_W-1:0] next_bound_q;
  logic                           mid_lower_next_q;

  logic        [    SF_SEQ_W-1:0] sf_seq_q;
  logic        [    SF_SEQ_W-1:0] sf_next_q;
  logic        [    N_DATA_W-1:0] n_data_q;
  logic        [             5:0] mod_mask_q;
  logic        [             7:0] backoff_q;
  logic                           sf_marked_q;
  logic                           sf_predicted_q;

  logic                           marker_pending_q;
  logic        [     CYCLE_W-1:0] marker_stamp_q;
  logic        [      LANE_W-1:0] marker_phase_q;
  logic        [     CYCLE_W-1:0] marker_due_q;
  slot_desc_t                     marker_desc_q;
  logic        [     CYCLE_W-1:0] last_stamp_q;
  logic                           issued_any_q;

  logic                           capture_pending_q;
  logic        [     CYCLE_W-1:0] capture_due_q;
  logic                           capture_lower_q;
  logic                           capture_mid_q;
  logic                           capture_far_q;
  logic signed [    COARSE_W-1:0] capture_coarse_q;
  logic signed [    COARSE_W-1:0] next_coarse_q;

  logic                           confirm_open_q;
  logic        [     CYCLE_W-1:0] confirm_due_q;
  logic        [SAMPLE_IDX_W-1:0] predicted_e_q;

  logic signed [             1:0] timing_move;
  logic        [  SLOT_NUM_W-1:0] timing_slot_num;
  logic signed [   WIN_OFS_W-1:0] timing_win_offset;
  logic        [     EPOCH_W-1:0] timing_epoch;
  logic                           timing_lock_first;
  logic                           timing_erase;

  // ==========================================================================
  // Next slot
  // ==========================================================================

  slot_type_e                     next_type_c;
  logic                           next_mid_c;
  logic                           next_lower_c;
  logic        [  DATA_IDX_W-1:0] next_index_c;
  logic        [SAMPLE_IDX_W-1:0] next_p_c;
  logic                           next_new_sf_c;
  logic                           last_data_c;

  always_comb begin
    last_data_c = slot_type_q == SLOT_DATA && N_DATA_W'(slot_index_q) + N_DATA_W'(1'b1) == n_data_q;
    next_type_c = slot_type_q;
    next_mid_c = slot_mid_q;
    next_lower_c = slot_lower_q;
    next_index_c = slot_index_q;
    next_new_sf_c = 1'b0;

    case (slot_type_q)
      SLOT_PAIR: next_type_c = SLOT_PAIR2;
      SLOT_PAIR2: begin
        next_type_c  = slot_mid_q ? SLOT_DATA : SLOT_CE;
        next_mid_c   = 1'b0;
        next_lower_c = 1'b0;
      end
      SLOT_CE:   next_type_c = SLOT_HDR;
      SLOT_HDR: begin
        next_type_c  = SLOT_DATA;
        next_index_c = '0;
      end
      SLOT_DATA: begin
        next_index_c = slot_index_q + DATA_IDX_W'(1'b1);
        if (last_data_c) begin
          next_type_c = SLOT_SYNC;
        end else if (next_index_c[MID_IDX_W-1:0] == '0) begin
          next_type_c  = SLOT_PAIR;
          next_mid_c   = 1'b1;
          next_lower_c = mid_lower_next_q;
        end
      end
      default: begin
        next_type_c   = SLOT_PAIR;
        next_mid_c    = 1'b0;
        next_lower_c  = 1'b0;
        next_index_c  = '0;
        next_new_sf_c = 1'b1;
      end
    endcase
  end

  // Window moves, from the timing accumulator or a slip, shift this slot and
  // every later one.
  assign next_p_c = slot_p_q + SLOT_STEP + unsigned'(SAMPLE_IDX_W'(timing_move));

  // ==========================================================================
  // Detection classes
  // ==========================================================================

  logic        [SAMPLE_IDX_W-1:0] det_e_c;
  logic signed [SAMPLE_IDX_W-1:0] det_offset_c;
  logic        [SAMPLE_IDX_W-1:0] det_abs_c;
  logic                           det_search_c;
  logic                           det_locked_c;
  logic                           det_confirm_c;
  logic                           det_retime_c;
  logic                           det_far_c;
  logic                           rebase_c;
  logic                           reuse_c;
  logic                           stop_c;

  always_comb begin
    det_e_c = {det_sched_sync.cycle, det_sched_sync.lane};
    det_offset_c = signed'(det_e_c - predicted_e_q);
    det_abs_c = det_offset_c[SAMPLE_IDX_W-1] ? unsigned'(-det_offset_c) : unsigned'(det_offset_c);

    det_search_c = det_sched_valid && cfg.enable && state == ST_SEARCH;
    det_locked_c = det_sched_valid && cfg.enable && run_q && !state_lose_lock
                 && (state == ST_ACQUIRE || state == ST_TRACK || state == ST_HOLDOVER);
    det_confirm_c = det_locked_c && confirm_open_q && det_abs_c <= CONFIRM_TOL;
    det_retime_c  = det_locked_c && confirm_open_q && det_abs_c > CONFIRM_TOL
                  && det_abs_c <= RETIME_TOL;
    det_far_c = det_locked_c && !det_confirm_c && !det_retime_c;

    rebase_c = det_search_c | det_retime_c | det_far_c;
    reuse_c  = det_retime_c && sf_predicted_q && !sf_marked_q && slot_type_q == SLOT_PAIR
             && !slot_mid_q;
    stop_c = !cfg.enable || state == ST_LOST || (state == ST_SEARCH && !det_search_c);
  end

  // ==========================================================================
  // Slot creation
  // ==========================================================================

  // One slot may be created a cycle: at a slot boundary or at a rebase.
  logic                          bound_c;
  logic                          create_c;
  slot_type_e                    create_type_c;
  logic                          create_mid_c;
  logic                          create_lower_c;
  logic       [  DATA_IDX_W-1:0] create_index_c;
  logic       [SAMPLE_IDX_W-1:0] create_p_c;
  logic                          create_new_sf_c;
  logic       [    SF_SEQ_W-1:0] create_sf_seq_c;
  logic       [    N_DATA_W-1:0] create_n_data_c;
  logic       [             5:0] create_mod_mask_c;
  logic       [             7:0] create_backoff_c;
  logic       [SAMPLE_IDX_W-1:0] create_start_c;
  logic                          create_short_c;
  logic       [     CYCLE_W-1:0] create_stamp_c;
  slot_desc_t                    create_desc_c;

  always_comb begin
    bound_c = run_q && !stop_c && !rebase_c && reached(cycle, next_bound_q);

    if (rebase_c) begin
      create_type_c   = SLOT_PAIR;
      create_mid_c    = 1'b0;
      create_lower_c  = 1'b0;
      create_index_c  = '0;
      create_new_sf_c = !reuse_c;
    end else begin
      create_type_c   = next_type_c;
      create_mid_c    = next_mid_c;
      create_lower_c  = next_lower_c;
      create_index_c  = next_index_c;
      create_new_sf_c = next_new_sf_c;
    end

    create_c = !stop_c && (rebase_c || bound_c);

    if (create_new_sf_c) begin
      create_sf_seq_c   = sf_next_q;
      create_n_data_c   = clamp_n_data(cfg.n_data);
      create_mod_mask_c = cfg.mod_mask;
      create_backoff_c  = cfg.backoff;
    end else begin
      create_sf_seq_c   = sf_seq_q;
      create_n_data_c   = n_data_q;
      create_mod_mask_c = mod_mask_q;
      create_backoff_c  = backoff_q;
    end
  end

  // Position and marker stamp
  always_comb begin
    create_p_c     = rebase_c ? det_e_c : next_p_c;
    create_start_c = create_p_c - SAMPLE_IDX_W'(create_backoff_c);

    // A move of -1 that wraps the lane from 0 to 7 would mark the slot on
    // the previous window's last beat. The marker goes one beat later
    // instead, and the aligner drops one prefix beat fewer.
    create_short_c = !rebase_c && timing_move == -2'sd1 && create_start_c[LANE_W-1:0] == '1;
    create_stamp_c = create_start_c[SAMPLE_IDX_W-1:LANE_W] + CYCLE_W'(create_short_c);
  end

  // Descriptor
  always_comb begin
    create_desc_c = '0;
    create_desc_c.sf_seq = create_sf_seq_c;
    create_desc_c.slot_type = create_type_c;
    create_desc_c.midamble = create_mid_c;
    create_desc_c.lower_half = create_lower_c;
    create_desc_c.data_index = create_index_c;
    create_desc_c.last_data       = create_type_c == SLOT_DATA
                                  && N_DATA_W'(create_index_c) + N_DATA_W'(1'b1) == create_n_data_c;
    create_desc_c.erase = timing_erase;
    create_desc_c.cfg_n_data = create_n_data_c;
    create_desc_c.cfg_mod_mask = create_mod_mask_c;
    create_desc_c.backoff = create_backoff_c;
    create_desc_c.slot_num = timing_slot_num;
    create_desc_c.win_offset = timing_win_offset;
    create_desc_c.epoch = timing_epoch;
    create_desc_c.prefix_short = create_short_c;
    create_desc_c.lock_first = timing_lock_first;
  end

  // ==========================================================================
  // Marker issue
  // ==========================================================================

  logic               issue_due_c;
  logic               issue_force_c;
  logic               issue_c;
  logic               discard_c;
  logic               issue_in_order_c;
  logic               issue_in_time_c;
  logic [CYCLE_W-1:0] stamp_gap_c;
  logic [CYCLE_W-1:0] stamp_age_c;
  logic [CYCLE_W-1:0] overtake_gap_c;

  always_comb begin
    stamp_gap_c      = marker_stamp_q - last_stamp_q;
    stamp_age_c      = cycle - marker_stamp_q;
    overtake_gap_c   = marker_stamp_q - create_stamp_c;
    issue_in_order_c = !issued_any_q || (!stamp_gap_c[CYCLE_W-1] && stamp_gap_c != '0);
    issue_in_time_c  = stamp_age_c[CYCLE_W-1] || stamp_age_c <= MARKER_LATE_MAX;

    issue_due_c      = marker_pending_q && reached(cycle, marker_due_q);

    // A marker still waiting when the next slot is created goes out at once.
    // At a rebase it is dropped instead when it would overtake the new pair,
    // or when it is the first of a superframe that the rebase replaces.
    if (rebase_c) begin
      issue_force_c = marker_pending_q && overtake_gap_c[CYCLE_W-1]
                    && (sf_marked_q || marker_desc_q.sf_seq != sf_seq_q);
    end else begin
      issue_force_c = marker_pending_q && bound_c;
    end

    issue_c   = !stop_c && (issue_due_c || issue_force_c) && issue_in_order_c && issue_in_time_c;
    discard_c = marker_pending_q && !issue_c && (stop_c || create_c || issue_due_c);
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q            <= 1'b0;
      slot_type_q      <= SLOT_NONE;
      slot_mid_q       <= 1'b0;
      slot_lower_q     <= 1'b0;
      slot_index_q     <= '0;
      slot_p_q         <= '0;
      next_bound_q     <= '0;
      mid_lower_next_q <= 1'b1;
      sf_seq_q         <= '0;
      sf_next_q        <= '0;
      n_data_q         <= N_DATA_W'(1'b1);
      mod_mask_q       <= '0;
      backoff_q        <= '0;
      sf_marked_q      <= 1'b0;
      sf_predicted_q   <= 1'b0;
    end else if (stop_c) begin
      run_q       <= 1'b0;
      slot_type_q <= SLOT_NONE;
    end else if (create_c) begin
      run_q        <= 1'b1;
      slot_type_q  <= create_type_c;
      slot_mid_q   <= create_mid_c;
      slot_lower_q <= create_lower_c;
      slot_index_q <= create_index_c;
      slot_p_q     <= create_p_c;
      next_bound_q <= create_p_c[SAMPLE_IDX_W-1:LANE_W] + SLOT_STEP_CYCLES;
      if (create_type_c == SLOT_PAIR && create_mid_c) begin
        mid_lower_next_q <= !mid_lower_next_q;
      end
      if (create_new_sf_c) begin
        mid_lower_next_q <= 1'b1;
        sf_seq_q         <= sf_next_q;
        sf_next_q        <= sf_next_q + SF_SEQ_W'(1'b1);
        n_data_q         <= create_n_data_c;
        mod_mask_q       <= create_mod_mask_c;
        backoff_q        <= create_backoff_c;
        sf_marked_q      <= 1'b0;
        sf_predicted_q   <= !rebase_c;
      end else begin
        if (rebase_c) begin
          sf_predicted_q <= 1'b0;
        end
        if (issue_c && marker_desc_q.sf_seq == sf_seq_q) begin
          sf_marked_q <= 1'b1;
        end
      end
    end else if (issue_c && marker_desc_q.sf_seq == sf_seq_q) begin
      sf_marked_q <= 1'b1;
    end
  end

  // Pending marker and issue order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_pending_q <= 1'b0;
      marker_stamp_q   <= '0;
      marker_phase_q   <= '0;
      marker_due_q     <= '0;
      marker_desc_q    <= '0;
      last_stamp_q     <= '0;
      issued_any_q     <= 1'b0;
    end else begin
      if (stop_c) begin
        marker_pending_q <= 1'b0;
      end else if (create_c && create_type_c != SLOT_SYNC) begin
        marker_pending_q <= 1'b1;
        marker_stamp_q   <= create_stamp_c;
        marker_phase_q   <= create_start_c[LANE_W-1:0];
        marker_due_q     <= create_p_c[SAMPLE_IDX_W-1:LANE_W] + MARKER_LAG;
        marker_desc_q    <= create_desc_c;
      end else if (create_c || issue_due_c) begin
        marker_pending_q <= 1'b0;
      end

      // The order guard restarts with the schedule, because after 2^15 cycles
      // in SEARCH every new stamp would look older than the last one issued.
      if (stop_c) begin
        issued_any_q <= 1'b0;
      end else if (issue_c) begin
        last_stamp_q <= marker_stamp_q;
        issued_any_q <= 1'b1;
      end
    end
  end

  // Every DATA slot created is framed, and one whose marker is never issued
  // is abandoned.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_sym_framed    <= 1'b0;
      sched_sym_abandoned <= 1'b0;
    end else begin
      sched_sym_framed    <= create_c && create_type_c == SLOT_DATA;
      sched_sym_abandoned <= discard_c && marker_desc_q.slot_type == SLOT_DATA;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_dly_slot_start <= 1'b0;
      sched_dly_slot_cycle <= '0;
      sched_dly_phase      <= '0;
      sched_dly_desc       <= '0;
    end else begin
      sched_dly_slot_start <= issue_c;
      if (issue_c) begin
        sched_dly_slot_cycle <= marker_stamp_q;
        sched_dly_phase      <= marker_phase_q;
        sched_dly_desc       <= marker_desc_q;
      end
    end
  end

  // ==========================================================================
  // Estimator captures
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_pending_q    <= 1'b0;
      capture_due_q        <= '0;
      capture_lower_q      <= 1'b0;
      capture_mid_q        <= 1'b0;
      capture_far_q        <= 1'b0;
      capture_coarse_q     <= '0;
      next_coarse_q        <= '0;
      sched_est_start      <= 1'b0;
      sched_est_lower_half <= 1'b0;
      sched_est_coarse     <= '0;
      sched_est_far        <= 1'b0;
    end else begin
      sched_est_start <= 1'b0;
      if (stop_c) begin
        capture_pending_q <= 1'b0;
      end else if (create_c && create_type_c == SLOT_PAIR) begin
        capture_pending_q <= 1'b1;
        capture_due_q     <= create_p_c[SAMPLE_IDX_W-1:LANE_W] + CAPTURE_LEAD;
        capture_lower_q   <= create_lower_c;
        capture_mid_q     <= create_mid_c;
        capture_far_q     <= det_far_c;
        if (rebase_c) begin
          capture_coarse_q <= det_sched_sync.coarse;
        end else if (create_mid_c) begin
          capture_coarse_q <= est_sched_mid_coarse;
        end else begin
          capture_coarse_q <= next_coarse_q;
        end
      end else if (capture_pending_q && reached(cycle, capture_due_q)) begin
        capture_pending_q    <= 1'b0;
        sched_est_start      <= 1'b1;
        sched_est_lower_half <= capture_lower_q;
        sched_est_coarse     <= capture_coarse_q;
        sched_est_far        <= capture_far_q;
      end else if (det_confirm_c && capture_pending_q && !capture_mid_q) begin
        capture_coarse_q <= det_sched_sync.coarse;
      end

      // Without a confirmed sync the predicted pair is read at the last
      // accepted offset.
      if (create_c && create_type_c == SLOT_SYNC) begin
        next_coarse_q <= est_sched_mid_coarse;
      end else if (det_confirm_c) begin
        next_coarse_q <= det_sched_sync.coarse;
      end
    end
  end

  // ==========================================================================
  // Sync prediction
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      confirm_open_q      <= 1'b0;
      confirm_due_q       <= '0;
      predicted_e_q       <= '0;
      sched_state_miss    <= 1'b0;
      sched_state_confirm <= 1'b0;
      sched_state_retime  <= 1'b0;
      sched_state_far     <= 1'b0;
      sched_sf_boundary   <= 1'b0;
      sched_sync_start    <= 1'b0;
    end else begin
      sched_state_miss    <= 1'b0;
      sched_state_confirm <= det_confirm_c;
      sched_state_retime  <= det_retime_c;
      sched_state_far     <= det_far_c;
      sched_sf_boundary   <= create_c && ((rebase_c && !reuse_c) || create_type_c == SLOT_SYNC);
      sched_sync_start    <= create_c && create_type_c == SLOT_SYNC;

      if (stop_c || rebase_c || det_confirm_c) begin
        confirm_open_q <= 1'b0;
      end else if (create_c && create_type_c == SLOT_SYNC) begin
        confirm_open_q <= 1'b1;
        predicted_e_q  <= create_p_c + SLOT_STEP;
        confirm_due_q  <= create_p_c[SAMPLE_IDX_W-1:LANE_W] + SLOT_STEP_CYCLES + CONFIRM_WAIT;
      end else if (confirm_open_q && reached(cycle, confirm_due_q)) begin
        confirm_open_q   <= 1'b0;
        sched_state_miss <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Timing accumulator and slips
  // ==========================================================================

  // A slip is taken only for the superframe whose slots are being created,
  // which from its SYNC slot on is the next one. A move taken later would
  // land on the next superframe's HDR slot, after its CE window.
  logic                sync_created_c;
  logic [SF_SEQ_W-1:0] slip_sf_seq_c;

  assign sync_created_c = slot_type_q == SLOT_SYNC || (create_c && create_type_c == SLOT_SYNC);
  assign slip_sf_seq_c  = sync_created_c ? sf_next_q : sf_seq_q;

  amr_ctrl_timing #(
      .SYNC_OFS_W(SYNC_OFS_W)
  ) u_timing (
      .clk(clk),
      .rst_n(rst_n),
      .locked(run_q && (state == ST_ACQUIRE || state == ST_TRACK || state == ST_HOLDOVER)),
      .stop(stop_c),
      .timing_enable(timing_enable),
      .sync_confirm(det_confirm_c),
      .sync_offset(det_offset_c[SYNC_OFS_W-1:0]),
      .create(create_c),
      .create_type(create_type_c),
      .create_midamble(create_mid_c),
      .create_rebase(rebase_c),
      .create_acquire(det_search_c),
      .create_new_sf(create_new_sf_c),
      .create_sf_seq(create_sf_seq_c),
      .current_sf_seq(slip_sf_seq_c),
      .eq_timing(eq_sched_timing),
      .eq_status_valid(eq_sched_valid),
      .eq_status(eq_sched_status),
      .ch_status_valid(ch_sched_valid),
      .ch_status(ch_sched_status),
      .timing_move(timing_move),
      .timing_slot_num(timing_slot_num),
      .timing_win_offset(timing_win_offset),
      .timing_epoch(timing_epoch),
      .timing_lock_first(timing_lock_first),
      .timing_erase(timing_erase),
      .timing_slip_taken(sched_slip_taken)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================

  logic unused_inputs;
  assign unused_inputs = ^{cfg.holdover_max, cfg.hdr_fail_max, cfg.evm_loss_count, cfg.watchdog,
                           det_sched_sync.metric};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_hdr_copy_valid    <= 1'b0;
      sched_hdr_copy_sf_seq   <= '0;
      sched_hdr_copy_n_data   <= '0;
      sched_hdr_copy_mod_mask <= '0;
      sched_gain_block        <= 1'b0;
    end else begin
      sched_hdr_copy_valid <= create_c && create_new_sf_c;
      if (create_c && create_new_sf_c) begin
        sched_hdr_copy_sf_seq   <= create_sf_seq_c;
        sched_hdr_copy_n_data   <= create_n_data_c;
        sched_hdr_copy_mod_mask <= create_mod_mask_c;
      end
      sched_gain_block <= run_q && slot_type_q != SLOT_DATA;
    end
  end

  // The acquisition event is not registered, so that the state leaves SEARCH
  // in the cycle after the rebase, before the schedule would be stopped.
  assign sched_state_acquire = det_search_c;
  assign sched_sf_seq        = sf_seq_q;

endmodule
