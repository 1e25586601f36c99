// ============================================================================
// amr_ctrl_state_formal.sv : bounded return to SEARCH, proof wrapper
// ============================================================================

module amr_ctrl_state_formal
  import amr_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input cfg_ctrl_t cfg,
    input logic      sched_state_acquire,
    input logic      sched_state_confirm,
    input logic      sched_state_retime,
    input logic      sched_state_far,
    input logic      sched_state_miss,
    input logic      sched_state_est_valid,
    input logic      sched_state_est_pass,
    input logic      sched_state_est_far,
    input logic      hdr_state_valid,
    input logic      hdr_state_ok,
    input logic      hdr_state_current,
    input logic      hdr_state_late,
    input logic      eq_state_valid,
    input logic      eq_state_evm_loss,
    input logic      eq_state_late
);

  localparam int unsigned RETURN_BOUND = 16;
  localparam int unsigned WATCHDOG_SMALL = 12;

  ctrl_state_e state_q;
  logic        state_lose_lock;
  logic        state_late_q;
  logic        state_has_set_q;
  logic        state_lock_lost_q;
  logic        state_watchdog_q;

  amr_ctrl_state u_state (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg                  (cfg),
      .sched_state_acquire  (sched_state_acquire),
      .sched_state_confirm  (sched_state_confirm),
      .sched_state_retime   (sched_state_retime),
      .sched_state_far      (sched_state_far),
      .sched_state_miss     (sched_state_miss),
      .sched_state_est_valid(sched_state_est_valid),
      .sched_state_est_pass (sched_state_est_pass),
      .sched_state_est_far  (sched_state_est_far),
      .hdr_state_valid      (hdr_state_valid),
      .hdr_state_ok         (hdr_state_ok),
      .hdr_state_current    (hdr_state_current),
      .hdr_state_late       (hdr_state_late),
      .eq_state_valid       (eq_state_valid),
      .eq_state_evm_loss    (eq_state_evm_loss),
      .eq_state_late        (eq_state_late),
      .state_q              (state_q),
      .state_lose_lock      (state_lose_lock),
      .state_late_q         (state_late_q),
      .state_has_set_q      (state_has_set_q),
      .state_lock_lost_q    (state_lock_lost_q),
      .state_watchdog_q     (state_watchdog_q)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic      started_q = 1'b0;
  cfg_ctrl_t cfg_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    cfg_q     <= cfg;
  end

  // Reset in the first cycle, then a fixed configuration with a small
  // watchdog so that its bound lies inside the induction depth
  always_comb begin
    if (!started_q) assume (!rst_n);
    if (started_q) assume (cfg == cfg_q);
    assume (cfg.watchdog != '0 && cfg.watchdog <= 24'(WATCHDOG_SMALL));
  end

  // ==========================================================================
  // Observers
  // ==========================================================================

  logic       return_pending_q;
  logic [4:0] return_cycles_q;
  logic [4:0] idle_cycles_q;
  logic       enable_low_q;
  logic       state_lost_q;
  logic       progress_c;

  assign progress_c = sched_state_confirm | sched_state_retime | sched_state_far
                    | (sched_state_est_valid & sched_state_est_pass)
                    | (hdr_state_valid & hdr_state_ok);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_pending_q <= 1'b0;
      return_cycles_q  <= '0;
      idle_cycles_q    <= '0;
      enable_low_q     <= 1'b0;
      state_lost_q     <= 1'b0;
    end else begin
      enable_low_q <= !cfg.enable;
      state_lost_q <= state_q == ST_LOST;

      if (state_q == ST_SEARCH) begin
        return_pending_q <= 1'b0;
        return_cycles_q  <= '0;
      end else if (state_lose_lock || return_pending_q) begin
        return_pending_q <= 1'b1;
        if (return_cycles_q != '1) return_cycles_q <= return_cycles_q + 5'd1;
      end else begin
        return_cycles_q <= '0;
      end

      if (state_q == ST_SEARCH || state_q == ST_LOST || progress_c) begin
        idle_cycles_q <= '0;
      end else if (idle_cycles_q != '1) begin
        idle_cycles_q <= idle_cycles_q + 5'd1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (rst_n) begin
      // Only the five named states occur
      assert (state_q inside {ST_SEARCH, ST_ACQUIRE, ST_TRACK, ST_HOLDOVER, ST_LOST});
      // A loss of lock reaches SEARCH within the bound
      assert (return_cycles_q <= 5'(RETURN_BOUND));
      assert (return_pending_q || return_cycles_q == '0);
      // LOST lasts one cycle
      assert (!state_lost_q || state_q == ST_SEARCH || state_q == ST_LOST);
      // After a loss the state is LOST or SEARCH until SEARCH
      assert (!return_pending_q || state_q == ST_LOST || state_q == ST_SEARCH);
      // Disabled, the controller is in SEARCH or on its way there
      assert (!enable_low_q || state_q == ST_SEARCH || state_q == ST_LOST);
      // Without progress the watchdog returns the controller to SEARCH
      assert (idle_cycles_q <= 5'(cfg.watchdog));
      // A late loss-of-lock verdict enters ACQUIRE, not LOST
      assert (!state_late_q || state_q == ST_ACQUIRE);
    end
  end

endmodule
