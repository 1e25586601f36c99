// ============================================================================
// amr_frame_ctrl_checker.sv : marker order, bounded return and arming rules
// ============================================================================

module amr_frame_ctrl_checker
  import amr_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input cfg_ctrl_t                 cfg,
    input logic        [CYCLE_W-1:0] ctrl_det_cycle,
    input logic                      ctrl_dly_slot_start,
    input logic        [CYCLE_W-1:0] ctrl_dly_slot_cycle,
    input logic        [ LANE_W-1:0] ctrl_dly_phase,
    input slot_desc_t                ctrl_dly_desc,
    input logic                      ctrl_est_start,
    input logic                      est_ctrl_valid,
    input logic                      ctrl_corr_arm,
    input logic                      ctrl_dmp_verdict_valid,
    input logic                      dmp_ctrl_hdr_valid,
    input logic                      dmp_hdr_last,
    input ctrl_state_e               ctrl_regs_state,
    input logic                      lose_lock,
    input logic                      late_acquire,
    input logic                      progress,
    input logic                      watchdog,
    input logic                      hdr_win_dropped,
    input logic                      verdict_ok
);

  localparam int unsigned OUTSTANDING_MAX = 8;
  localparam int unsigned MARKER_LATE_MAX = 1100;
  localparam int unsigned RETURN_BOUND = 16;
  localparam int unsigned VERDICT_BOUND = 8;
  localparam int unsigned DROP_VERDICT_BOUND = 3;

  // ==========================================================================
  // Marker order, outstanding count and lateness
  // ==========================================================================

  // Stamps are compared as times on the checker's own cycle count, so that
  // the order also holds after 2^15 cycles or more without a marker.
  longint               now;
  longint               stamp_time;
  longint               last_time;
  logic                 any_marker;
  logic   [CYCLE_W-1:0] open_stamp  [$];
  int                   outstanding;

  assign stamp_time = now - longint'(signed'(CYCLE_W'(ctrl_det_cycle - ctrl_dly_slot_cycle)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now        <= 0;
      any_marker <= 1'b0;
      open_stamp.delete();
    end else begin
      now <= now + 1;
      // A marker stays outstanding until its output cycle, stamp + 1,152.
      while (open_stamp.size() > 0
             && CYCLE_W'(ctrl_det_cycle - open_stamp[0]) == CYCLE_W'(DELAY_CYCLES)) begin
        void'(open_stamp.pop_front());
      end
      if (ctrl_dly_slot_start) begin
        open_stamp.push_back(ctrl_dly_slot_cycle);
        last_time  <= stamp_time;
        any_marker <= 1'b1;
      end
    end
  end

  assign outstanding = open_stamp.size();

  a_marker_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_dly_slot_start && any_marker |-> stamp_time > last_time);

  a_marker_late :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_dly_slot_start |->
      signed'(CYCLE_W'(ctrl_det_cycle - ctrl_dly_slot_cycle)) <= signed'(17'(MARKER_LATE_MAX)));

  a_marker_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= OUTSTANDING_MAX);

  // ==========================================================================
  // Window moves
  // ==========================================================================

  // The previous marker's slot, and its first beat before a short prefix
  slot_desc_t               prev_desc;
  logic       [CYCLE_W-1:0] prev_first;
  logic                     any_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      any_prev <= 1'b0;
    end else if (ctrl_dly_slot_start) begin
      any_prev   <= 1'b1;
      prev_desc  <= ctrl_dly_desc;
      prev_first <= ctrl_dly_slot_cycle - CYCLE_W'(ctrl_dly_desc.prefix_short);
    end
  end

  a_short_prefix_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_dly_slot_start && ctrl_dly_desc.prefix_short |->
      ctrl_dly_phase == '1 && ctrl_dly_desc.slot_type inside {SLOT_HDR, SLOT_DATA});

  // A slot directly after the previous marked one never starts inside its
  // window, which ends 287 beats after that slot's first sample.
  a_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_dly_slot_start && any_prev
      && ctrl_dly_desc.slot_num == prev_desc.slot_num + SLOT_NUM_W'(1)
      && ctrl_dly_desc.sf_seq == prev_desc.sf_seq
    |-> CYCLE_W'(ctrl_dly_slot_cycle - prev_first) >= CYCLE_W'(SLOT_CYCLES));

  a_pair_shares_position :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_dly_slot_start && any_prev && ctrl_dly_desc.slot_type == SLOT_PAIR2
      && prev_desc.slot_type == SLOT_PAIR
    |-> ctrl_dly_desc.win_offset == prev_desc.win_offset
        && CYCLE_W'(ctrl_dly_slot_cycle - prev_first) == CYCLE_W'(SLOT_CYCLES));

  c_short_prefix :
  cover property (@(posedge clk) disable iff (!rst_n)
    ctrl_dly_slot_start && ctrl_dly_desc.prefix_short);

  c_window_move :
  cover property (@(posedge clk) disable iff (!rst_n)
    ctrl_dly_slot_start && any_prev && ctrl_dly_desc.sf_seq == prev_desc.sf_seq
      && ctrl_dly_desc.win_offset != prev_desc.win_offset);

  // ==========================================================================
  // States
  // ==========================================================================

  a_lost_to_search :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_regs_state == ST_LOST |=> ctrl_regs_state == ST_SEARCH);

  a_bounded_return :
  assert property (@(posedge clk) disable iff (!rst_n)
    lose_lock |-> ##[1:RETURN_BOUND] ctrl_regs_state == ST_SEARCH);

  a_disabled_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    !cfg.enable [* 2] |-> !ctrl_dly_slot_start && !ctrl_est_start
                          && ctrl_regs_state inside {ST_SEARCH, ST_LOST});

  // A late loss-of-lock verdict keeps the superframe whose sync was confirmed
  a_late_to_acquire :
  assert property (@(posedge clk) disable iff (!rst_n)
    late_acquire |=> ctrl_regs_state == ST_ACQUIRE);

  c_late_verdict :
  cover property (@(posedge clk) disable iff (!rst_n) late_acquire);

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_regs_state inside {ST_SEARCH, ST_ACQUIRE, ST_TRACK, ST_HOLDOVER, ST_LOST});

  // Cycles without progress outside SEARCH stay within the watchdog limit
  logic [24:0] idle_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_cycles <= '0;
    end else if (ctrl_regs_state inside {ST_SEARCH, ST_LOST} || progress) begin
      idle_cycles <= '0;
    end else begin
      idle_cycles <= idle_cycles + 25'd1;
    end
  end

  a_watchdog_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) watchdog && $stable(
      cfg.watchdog
  ) |-> $past(
      idle_cycles
  ) + 25'd1 >= 25'(cfg.watchdog));

  a_watchdog_bound :
  assert property (@(posedge clk) disable iff (!rst_n) cfg.watchdog != '0 && $stable(
      cfg.watchdog
  ) |-> idle_cycles <= 25'(cfg.watchdog));

  // ==========================================================================
  // Estimates and headers
  // ==========================================================================

  a_arm_after_result :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_corr_arm |-> $past(est_ctrl_valid));

  a_verdict_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmp_ctrl_hdr_valid && dmp_hdr_last |-> ##[1:VERDICT_BOUND] ctrl_dmp_verdict_valid);

  // A dropped HDR window fails its header at once.
  a_hdr_drop_fails :
  assert property (@(posedge clk) disable iff (!rst_n)
    hdr_win_dropped |-> ##[1:DROP_VERDICT_BOUND] ctrl_dmp_verdict_valid && !verdict_ok);

  c_return :
  cover property (@(posedge clk) disable iff (!rst_n) lose_lock ##[1:$] ctrl_regs_state == ST_SEARCH);

endmodule

bind amr_frame_ctrl amr_frame_ctrl_checker u_amr_frame_ctrl_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .cfg                   (cfg),
    .ctrl_det_cycle        (ctrl_det_cycle),
    .ctrl_dly_slot_start   (ctrl_dly_slot_start),
    .ctrl_dly_slot_cycle   (ctrl_dly_slot_cycle),
    .ctrl_dly_phase        (ctrl_dly_phase),
    .ctrl_dly_desc         (ctrl_dly_desc),
    .ctrl_est_start        (ctrl_est_start),
    .est_ctrl_valid        (est_ctrl_valid),
    .ctrl_corr_arm         (ctrl_corr_arm),
    .ctrl_dmp_verdict_valid(ctrl_dmp_verdict_valid),
    .dmp_ctrl_hdr_valid    (dmp_ctrl_hdr_valid),
    .dmp_hdr_last          (dmp_ctrl_hdr.last),
    .ctrl_regs_state       (ctrl_regs_state),
    .lose_lock             (u_state.state_lose_lock),
    .late_acquire          (u_state.state_late_acquire),
    .progress              (u_state.progress_c),
    .watchdog              (ctrl_regs_watchdog),
    .hdr_win_dropped       (fft_ctrl_win_dropped && fft_ctrl_drop_desc.slot_type == SLOT_HDR),
    .verdict_ok            (ctrl_dmp_verdict.ok)
);

// ============================================================================
// EVM results: the queue never overflows
// ============================================================================

module amr_ctrl_evm_checker (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic head_out,
    input logic full
);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push && full |-> head_out);

  c_result_waits :
  cover property (@(posedge clk) disable iff (!rst_n) push);

endmodule

bind amr_ctrl_evm amr_ctrl_evm_checker u_amr_ctrl_evm_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .push    (push),
    .head_out(head_out),
    .full    (queue_q[DEPTH-1].valid)
);
