// ============================================================================
// amr_equalizer_checker.sv : equalizer stream, loop and erasure rules
// ============================================================================

module amr_equalizer_checker
  import amr_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input cfg_eq_t    cfg,
    input logic       ch_eq_valid,
    input ch_beat_t   ch_eq_beat,
    input logic       ch_eq_status_valid,
    input ch_status_t ch_eq_status,
    input logic       eq_dmp_valid,
    input eq_beat_t   eq_dmp_beat,
    input logic       eq_ctrl_valid,
    input eq_status_t eq_ctrl_status,
    input timing_t    eq_timing,
    input logic       eq_ch_ce_lost,
    input logic       moved_valid,
    input logic       evm_valid,
    input logic       stat_valid
);

  // ==========================================================================
  // Output framing
  // ==========================================================================

  logic [8:0] beats_q;
  logic       open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_q <= '0;
      open_q  <= 1'b0;
    end else if (eq_dmp_valid) begin
      beats_q <= eq_dmp_beat.first ? 9'd1 : beats_q + 9'd1;
      open_q  <= !eq_dmp_beat.last;
    end
  end

  a_data_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      eq_dmp_valid && eq_dmp_beat.last |->
      (eq_dmp_beat.first ? 9'd1 : beats_q + 9'd1) == 9'(DATA_TONES / TONES_PER_BEAT));

  a_first_opens :
  assert property (@(posedge clk) disable iff (!rst_n) eq_dmp_valid |-> eq_dmp_beat.first == !open_q);

  a_no_pilot_out :
  assert property (@(posedge clk) disable iff (!rst_n) eq_dmp_valid |-> eq_dmp_beat.pilot == '0);

  a_erased_tones :
  assert property (@(posedge clk) disable iff (!rst_n)
      eq_dmp_valid && eq_dmp_beat.sym_erase |-> eq_dmp_beat.erase == '1);

  // A bad channel word always erases its tone
  a_bad_word_known :
  assert property (@(posedge clk) disable iff (!rst_n) ch_eq_valid |-> !$isunknown(
      ch_eq_beat.h_bad
  ));

  // ==========================================================================
  // Slip erasure by window epoch
  // ==========================================================================

  // Each decision is queued with whether a slip had been reported for its
  // superframe and epoch, and the symbol must leave erased if so.
  logic                slip_seen_q;
  logic [SF_SEQ_W-1:0] slip_sf_q;
  logic [ EPOCH_W-1:0] slip_epoch_q;
  logic                must_erase;
  bit                  must_erase_queue[$];

  // A header keeps its own slip. After a header gave up the channel every
  // later symbol of its superframe is erased.
  logic                lost_seen_q;
  logic [SF_SEQ_W-1:0] lost_sf_q;
  logic                lost_match;

  assign lost_match = lost_seen_q && eq_ctrl_status.desc.sf_seq == lost_sf_q;
  assign must_erase = (eq_ctrl_status.slip != '0 && eq_ctrl_status.desc.slot_type != SLOT_HDR) ||
      (slip_seen_q && eq_ctrl_status.desc.sf_seq == slip_sf_q &&
       eq_ctrl_status.desc.epoch == slip_epoch_q) || lost_match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_seen_q <= 1'b0;
      lost_sf_q   <= '0;
    end else if (eq_ch_ce_lost) begin
      lost_seen_q <= 1'b1;
      lost_sf_q   <= eq_ctrl_status.desc.sf_seq;
    end else if (eq_ctrl_valid && !lost_match) begin
      lost_seen_q <= 1'b0;
    end
  end

  // The channel is given up only at a header's decision, and a symbol of a
  // superframe whose channel was given up reports no slip and no EVM of its
  // own.
  a_lost_at_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      eq_ch_ce_lost |-> eq_ctrl_valid && eq_ctrl_status.desc.slot_type == SLOT_HDR);

  a_lost_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      eq_ctrl_valid && lost_match |-> eq_ctrl_status.slip == '0 && eq_ctrl_status.evm_none);

  c_channel_lost :
  cover property (@(posedge clk) disable iff (!rst_n) eq_ch_ce_lost);

  c_header_slip_dropped :
  cover property (@(posedge clk) disable iff (!rst_n)
      eq_ch_ce_lost && eq_ctrl_status.slip == '0 && eq_ctrl_status.evm_erase);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_seen_q  <= 1'b0;
      slip_sf_q    <= '0;
      slip_epoch_q <= '0;
    end else if (ch_eq_status_valid && ch_eq_status.slip != '0) begin
      slip_seen_q  <= 1'b1;
      slip_sf_q    <= ch_eq_status.desc.sf_seq;
      slip_epoch_q <= ch_eq_status.desc.epoch;
    end else if (eq_ctrl_valid && eq_ctrl_status.slip != '0) begin
      slip_seen_q  <= 1'b1;
      slip_sf_q    <= eq_ctrl_status.desc.sf_seq;
      slip_epoch_q <= eq_ctrl_status.desc.epoch;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      must_erase_queue.delete();
    end else begin
      if (eq_ctrl_valid) begin
        must_erase_queue.push_back(must_erase);
      end
      if (eq_dmp_valid && eq_dmp_beat.first) begin
        if (must_erase_queue.size() == 0) begin
          $error("%m: data symbol left without a decision");
        end else if (must_erase_queue.pop_front() && !eq_dmp_beat.sym_erase) begin
          $error("%m: symbol of a slipped epoch left unerased");
        end
      end
    end
  end

  // The moved phase of a header is ready two cycles before its decision
  a_moved_phase_ready :
  assert property (@(posedge clk) disable iff (!rst_n) moved_valid |-> ##2 stat_valid);

  // The plain error sum comes with the moved magnitude, so the slip's fit is
  // compared one cycle ahead of the decision
  a_moved_fit_ready :
  assert property (@(posedge clk) disable iff (!rst_n) evm_valid |-> moved_valid);

  c_header_slip_kept :
  cover property (@(posedge clk) disable iff (!rst_n)
      eq_dmp_valid && eq_dmp_beat.first && eq_dmp_beat.desc.slot_type == SLOT_HDR &&
      !eq_dmp_beat.sym_erase && slip_seen_q && eq_dmp_beat.desc.sf_seq == slip_sf_q &&
      eq_dmp_beat.desc.epoch == slip_epoch_q);

  // ==========================================================================
  // Timing loop publication
  // ==========================================================================

  a_slip_published :
  assert property (@(posedge clk) disable iff (!rst_n)
      eq_ctrl_valid && eq_ctrl_status.slip != '0 && cfg.timing_enable |-> eq_timing.valid);

  a_timing_off :
  assert property (@(posedge clk) disable iff (!rst_n) !cfg.timing_enable |-> !eq_timing.valid);

  a_timing_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(eq_timing.valid));

  c_status :
  cover property (@(posedge clk) disable iff (!rst_n) eq_ctrl_valid);

  c_slip :
  cover property (@(posedge clk) disable iff (!rst_n) eq_ctrl_valid && eq_ctrl_status.slip != '0);

  c_straddle :
  cover property (@(posedge clk) disable iff (!rst_n)
      eq_ctrl_valid && eq_ctrl_status.slip == '0 && !eq_ctrl_status.evm_none &&
      (eq_ctrl_status.slope > 16'sd320 || eq_ctrl_status.slope < -16'sd320));

endmodule

// ============================================================================
// Tracker: one prediction at a time, never under a decision
// ============================================================================

module amr_eq_track_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       sym_start,
    input logic       result_valid,
    input logic [4:0] pred_valid_q
);

  a_one_prediction :
  assert property (@(posedge clk) disable iff (!rst_n) sym_start |-> pred_valid_q == '0);

  a_decision_after_prediction :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> pred_valid_q == '0);

endmodule

// ============================================================================
// Rotation: results before data, tone steps within the table
// ============================================================================

module amr_eq_rotate_checker
  import amr_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      apply_valid,
    input logic                                      apply_parity,
    input logic                                      wait_valid,
    input logic                                      wait_first,
    input logic                                      wait_parity,
    input logic [TONES_PER_BEAT-1:0][TONE_IDX_W-1:0] wait_k,
    input logic                                      leak_valid,
    input logic                                      leak_parity,
    input logic                                      leak_read,
    input logic                                      leak_read_parity
);

  // The first data beat of a symbol leaves the wait line only after its
  // own symbol's results were written.
  logic [1:0] written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else begin
      if (apply_valid) written_q[apply_parity] <= 1'b1;
      if (wait_valid && wait_first) written_q[wait_parity] <= 1'b0;
    end
  end

  a_result_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      wait_valid && wait_first |-> written_q[wait_parity]);

  // The first data tone of a symbol reads the leakage constant only after
  // its own symbol's constant was written.
  logic [1:0] leak_written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leak_written_q <= '0;
    end else begin
      if (leak_valid) leak_written_q[leak_parity] <= 1'b1;
      if (leak_read) leak_written_q[leak_read_parity] <= 1'b0;
    end
  end

  a_leak_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      leak_read |-> leak_written_q[leak_read_parity]);

  // The ramp adds one to seven steps per tone
  logic signed [TONE_IDX_W-1:0] k_last_q;
  logic                         steps_ok;

  always_comb begin
    logic signed [TONE_IDX_W:0] previous;
    logic signed [TONE_IDX_W:0] gap;
    steps_ok = 1'b1;
    previous = wait_first ? -(TONE_IDX_W + 1)'(561) : (TONE_IDX_W + 1)'(k_last_q);
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      gap      = $signed({wait_k[l][TONE_IDX_W-1], wait_k[l]}) - previous;
      steps_ok = steps_ok && gap >= 1 && gap <= 7;
      previous = $signed({wait_k[l][TONE_IDX_W-1], wait_k[l]});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k_last_q <= '0;
    end else if (wait_valid) begin
      k_last_q <= $signed(wait_k[TONES_PER_BEAT-1]);
    end
  end

  a_ramp_steps :
  assert property (@(posedge clk) disable iff (!rst_n) wait_valid |-> steps_ok);

endmodule

// ============================================================================
// Fine residual: each positive pilot meets its own mirror
// ============================================================================

module amr_eq_fine_checker
  import amr_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      in_valid,
    input logic [               3:0]                 in_beat,
    input logic [TONES_PER_BEAT-1:0][TONE_IDX_W-1:0] in_k
);

  logic [PILOT_BEATS/2-1:0][TONES_PER_BEAT-1:0][TONE_IDX_W-1:0] neg_k_q;
  logic                                                         mirrors_ok;

  always_ff @(posedge clk) begin
    if (in_valid && in_beat < 4'(PILOT_BEATS / 2)) begin
      neg_k_q[in_beat[2:0]] <= in_k;
    end
  end

  always_comb begin
    logic [2:0] mirror;
    mirror     = 3'(4'(PILOT_BEATS - 1) - in_beat);
    mirrors_ok = 1'b1;
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      mirrors_ok = mirrors_ok &&
          in_k[l] == TONE_IDX_W'(-$signed(neg_k_q[mirror][TONES_PER_BEAT-1-l]));
    end
  end

  a_mirror_pairs :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_beat >= 4'(PILOT_BEATS / 2) |-> mirrors_ok);

endmodule

// ============================================================================
// Pilot statistics: the error sum is ready before the phase
// ============================================================================

module amr_eq_pilot_checker (
    input logic clk,
    input logic rst_n,
    input logic cpe_valid,
    input logic error_valid
);

  a_error_before_phase :
  assert property (@(posedge clk) disable iff (!rst_n) cpe_valid |-> $past(error_valid));

endmodule

bind amr_equalizer amr_equalizer_checker u_checker (.*);

bind amr_eq_track amr_eq_track_checker u_checker (.*);

bind amr_eq_rotate amr_eq_rotate_checker u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .apply_valid     (apply_valid),
    .apply_parity    (apply_parity),
    .wait_valid      (wait_valid),
    .wait_first      (wait_out.first),
    .wait_parity     (wait_out.parity),
    .wait_k          (wait_out.k),
    .leak_valid      (u_leakage.leak_valid_q[u_leakage.LEAK_STAGES-1]),
    .leak_parity     (u_leakage.leak_parity_q),
    .leak_read       (out_valid_q[7] && out_side_q[7].first),
    .leak_read_parity(out_side_q[7].parity)
);

bind amr_eq_fine amr_eq_fine_checker u_checker (.*);

bind amr_eq_pilot amr_eq_pilot_checker u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .cpe_valid  (cpe_valid),
    .error_valid(error_valid)
);
