// ============================================================================
// amr_ctrl_state.sv : lock states, loss counters and watchdog
// ============================================================================

module amr_ctrl_state
  import amr_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  cfg_ctrl_t   cfg,
    input  logic        sched_state_acquire,
    input  logic        sched_state_confirm,
    input  logic        sched_state_retime,
    input  logic        sched_state_far,
    input  logic        sched_state_miss,
    input  logic        sched_state_est_valid,
    input  logic        sched_state_est_pass,
    input  logic        sched_state_est_far,
    input  logic        hdr_state_valid,
    input  logic        hdr_state_ok,
    input  logic        hdr_state_current,
    input  logic        hdr_state_late,
    input  logic        eq_state_valid,
    input  logic        eq_state_evm_loss,
    input  logic        eq_state_late,
    output ctrl_state_e state_q,
    output logic        state_lose_lock,
    output logic        state_late_q,
    output logic        state_has_set_q,
    output logic        state_lock_lost_q,
    output logic        state_watchdog_q
);

  localparam int unsigned WATCHDOG_W = 24;
  localparam int unsigned HOLDOVER_W = 4;
  localparam int unsigned HDR_FAIL_W = 4;
  localparam int unsigned EVM_COUNT_W = 8;

  logic [ HOLDOVER_W-1:0] holdover_count_q;
  logic [ HDR_FAIL_W-1:0] hdr_fail_count_q;
  logic [EVM_COUNT_W-1:0] evm_count_q;
  logic [ WATCHDOG_W-1:0] watchdog_count_q;
  logic                   header_passed_q;

  logic                   locked_c;
  logic                   progress_c;
  logic                   holdover_out_c;
  logic                   hdr_out_c;
  logic                   hdr_lose_c;
  logic                   evm_out_c;
  logic                   evm_lose_c;
  logic                   state_late_acquire;
  logic                   watchdog_out_c;
  logic                   reject_out_c;
  logic                   far_drop_c;

  // ==========================================================================
  // Loss-of-lock causes
  // ==========================================================================

  // A count limit of zero disables that rule.
  always_comb begin
    locked_c = state_q == ST_ACQUIRE || state_q == ST_TRACK || state_q == ST_HOLDOVER;
    progress_c     = sched_state_confirm | sched_state_retime | sched_state_far
                   | (sched_state_est_valid & sched_state_est_pass)
                   | (hdr_state_valid & hdr_state_ok);
    holdover_out_c = sched_state_miss && holdover_count_q >= cfg.holdover_max;
    hdr_out_c      = hdr_state_valid && !hdr_state_ok && cfg.hdr_fail_max != '0
                   && hdr_fail_count_q + HDR_FAIL_W'(1'b1) >= cfg.hdr_fail_max;
    evm_out_c      = eq_state_valid && eq_state_evm_loss && cfg.evm_loss_count != '0
                   && evm_count_q + EVM_COUNT_W'(1'b1) >= cfg.evm_loss_count;
    hdr_lose_c = hdr_out_c && !hdr_state_late;
    evm_lose_c = evm_out_c && !eq_state_late;
    watchdog_out_c = cfg.watchdog != '0 && !progress_c
                   && watchdog_count_q + WATCHDOG_W'(1'b1) >= cfg.watchdog;
    reject_out_c = sched_state_est_valid && !sched_state_est_pass && !state_has_set_q;
    far_drop_c     = sched_state_est_valid && sched_state_est_pass && sched_state_est_far
                   && (state_q == ST_TRACK || state_q == ST_HOLDOVER);

    state_lose_lock = locked_c && (!cfg.enable || holdover_out_c || hdr_lose_c || evm_lose_c
                                   || watchdog_out_c || reject_out_c);

    // A count completed by a verdict of an earlier superframe, after the
    // sync of the one being created was confirmed, keeps that superframe.
    state_late_acquire = locked_c && ((hdr_out_c && hdr_state_late) || (evm_out_c && eq_state_late))
                       && !state_lose_lock;
  end

  logic unused_cfg;
  assign unused_cfg = ^{cfg.n_data, cfg.mod_mask, cfg.backoff};

  // ==========================================================================
  // State register
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q           <= ST_SEARCH;
      state_lock_lost_q <= 1'b0;
      state_watchdog_q  <= 1'b0;
      state_late_q      <= 1'b0;
      header_passed_q   <= 1'b0;
    end else begin
      state_lock_lost_q <= state_lose_lock | far_drop_c | state_late_acquire;
      state_late_q      <= state_late_acquire;
      state_watchdog_q  <= locked_c & watchdog_out_c;

      case (state_q)
        ST_SEARCH: begin
          header_passed_q <= 1'b0;
          if (cfg.enable && sched_state_acquire) begin
            state_q <= ST_ACQUIRE;
          end
        end

        ST_LOST: begin
          state_q <= ST_SEARCH;
        end

        ST_ACQUIRE, ST_TRACK, ST_HOLDOVER: begin
          if (state_lose_lock) begin
            state_q <= ST_LOST;
          end else if (state_late_acquire) begin
            state_q         <= ST_ACQUIRE;
            header_passed_q <= 1'b0;
          end else if (far_drop_c) begin
            state_q         <= ST_ACQUIRE;
            header_passed_q <= 1'b0;
          end else if (sched_state_miss) begin
            state_q <= ST_HOLDOVER;
          end else if (state_q == ST_HOLDOVER && (sched_state_confirm || sched_state_retime)) begin
            state_q <= header_passed_q ? ST_TRACK : ST_ACQUIRE;
          end else if (state_q == ST_ACQUIRE && hdr_state_valid && hdr_state_ok
                       && hdr_state_current) begin
            state_q         <= ST_TRACK;
            header_passed_q <= 1'b1;
          end
        end

        default: begin
          state_q <= ST_SEARCH;
        end
      endcase
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holdover_count_q <= '0;
      hdr_fail_count_q <= '0;
      evm_count_q      <= '0;
      watchdog_count_q <= '0;
      state_has_set_q  <= 1'b0;
    end else if (!locked_c || state_lose_lock) begin
      holdover_count_q <= '0;
      hdr_fail_count_q <= '0;
      evm_count_q      <= '0;
      watchdog_count_q <= '0;
      state_has_set_q  <= 1'b0;
    end else if (state_late_acquire) begin
      holdover_count_q <= '0;
      hdr_fail_count_q <= '0;
      evm_count_q      <= '0;
      watchdog_count_q <= progress_c ? '0 : watchdog_count_q + WATCHDOG_W'(1'b1);
      if (sched_state_est_valid && sched_state_est_pass) begin
        state_has_set_q <= 1'b1;
      end
    end else begin
      if (sched_state_miss) begin
        holdover_count_q <= holdover_count_q + HOLDOVER_W'(1'b1);
      end else if (sched_state_confirm || sched_state_retime || far_drop_c) begin
        holdover_count_q <= '0;
      end

      if (hdr_state_valid) begin
        hdr_fail_count_q <= hdr_state_ok ? '0 : hdr_fail_count_q + HDR_FAIL_W'(1'b1);
      end

      if (eq_state_valid) begin
        evm_count_q <= eq_state_evm_loss ? evm_count_q + EVM_COUNT_W'(1'b1) : '0;
      end

      watchdog_count_q <= progress_c ? '0 : watchdog_count_q + WATCHDOG_W'(1'b1);

      if (sched_state_est_valid && sched_state_est_pass) begin
        state_has_set_q <= 1'b1;
      end
    end
  end

endmodule
