// ============================================================================
// amr_ch_refresh.sv : midamble half store and refresh control
// ============================================================================

module amr_ch_refresh
  import amr_pkg::*;
  import amr_ch_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             smooth_valid,
    input  est_side_t                        smooth_side,
    input  est_t        [TONES_PER_BEAT-1:0] smooth_re,
    input  est_t        [TONES_PER_BEAT-1:0] smooth_im,
    input  logic                             t1_first,
    input  logic                             t2_first,
    input  slot_desc_t                       desc,
    input  logic                             sym_bad,
    input  logic                             ce_valid,
    input  logic                             result_valid,
    input  logic signed [         ANG_W-1:0] theta,
    input  logic signed [        SLIP_W-1:0] slip,
    input  logic                             eq_status_valid,
    input  eq_status_t                       eq_status,
    output logic                             refresh_valid,
    output est_side_t                        refresh_side,
    output est_t        [TONES_PER_BEAT-1:0] refresh_re,
    output est_t        [TONES_PER_BEAT-1:0] refresh_im,
    output logic signed [         ANG_W-1:0] refresh_theta,
    output logic                             lower,
    output logic                             skipped,
    output logic                             store_lost,
    output logic                             status_valid,
    output ch_status_t                       status
);

  localparam int unsigned TONE_BITS = 2 * EST_W + 1;
  localparam int unsigned TEMP_W = TONES_PER_BEAT * TONE_BITS;

  // ==========================================================================
  // Temporary half store
  // ==========================================================================

  logic               temp_we;
  logic               temp_re;
  logic [TEMP_AW-1:0] temp_wr_addr;
  logic [TEMP_AW-1:0] temp_rd_addr;
  logic [ TEMP_W-1:0] temp_wdata;
  logic [ TEMP_W-1:0] temp_rdata;

  always_comb begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      temp_wdata[l*TONE_BITS+:TONE_BITS] = {smooth_side.pilot[l], smooth_re[l], smooth_im[l]};
    end
  end

  assign temp_we = smooth_valid && smooth_side.kind == PASS_PAIR;
  assign temp_wr_addr = TEMP_AW'((smooth_side.active >> 2) >= TONE_IDX_W'(HALF_BEATS) ?
                                 (smooth_side.active >> 2) - TONE_IDX_W'(HALF_BEATS) :
                                 (smooth_side.active >> 2));

  amr_ram_sp #(
      .DEPTH(HALF_BEATS),
      .WIDTH(TEMP_W)
  ) u_temp (
      .clk  (clk),
      .en   (temp_we || temp_re),
      .we   (temp_we),
      .addr (temp_we ? temp_wr_addr : temp_rd_addr),
      .wdata(temp_wdata),
      .rdata(temp_rdata)
  );

  // ==========================================================================
  // Refresh control
  // ==========================================================================

  logic                       t1_bad_q;
  logic                       lower_q;
  slot_desc_t                 pair_desc_q;
  logic                       pair_seen_q;
  logic                       t2_seen_q;
  logic                       t2_ok_q;
  logic                       t2_ce_q;
  logic                       result_ready_q;
  logic signed [   ANG_W-1:0] theta_q;
  logic signed [  SLIP_W-1:0] slip_q;
  logic                       refresh_run_q;
  logic        [ TEMP_AW-1:0] refresh_addr_q;
  logic                       refresh_rd_q;
  logic        [ TEMP_AW-1:0] refresh_rd_addr_q;
  logic                       refresh_last_q;
  logic                       skip_pulse_q;
  logic                       status_valid_q;
  ch_status_t                 status_q;
  logic                       eq_slip_q;
  logic        [SF_SEQ_W-1:0] eq_slip_sf_q;
  logic        [ EPOCH_W-1:0] eq_slip_epoch_q;
  logic                       in_interval;
  logic                       refresh_ok;
  logic                       decide;
  logic                       measured;
  logic                       refresh_go;

  // T2's flags and a slope inside the bound both gate the refresh. The
  // slope comes from T1 alone, so a slip is reported even when T2 is bad.
  // A slip that the equalizer found before the pair already moved its tau,
  // which the pair's ramp then removes, so the slope shows nothing. The
  // pair still lies in the slip interval when its superframe and epoch
  // match, and it neither refreshes nor reports the slip a second time.
  assign in_interval = eq_slip_q && pair_desc_q.sf_seq == eq_slip_sf_q &&
      pair_desc_q.epoch == eq_slip_epoch_q;
  assign refresh_ok = pair_seen_q && !t1_bad_q && !sym_bad && ce_valid;
  assign decide = t2_seen_q && result_ready_q;
  assign measured = !t1_bad_q && t2_ce_q && !in_interval;
  assign refresh_go = t2_ok_q && slip_q == '0 && !in_interval;

  // A slip inside T1 can leave the pair's slope inside the bound and part of
  // the slip in the refreshed half. When the first symbol after a refresh
  // shows a slip of the pair's superframe and epoch, the stored estimate is
  // given up until the next CE, because that half cannot be trusted.
  logic watch_q;
  logic store_lost_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_q      <= 1'b0;
      store_lost_q <= 1'b0;
    end else begin
      store_lost_q <= 1'b0;
      if (decide && refresh_go) begin
        watch_q <= 1'b1;
      end else if (eq_status_valid) begin
        watch_q <= 1'b0;
        store_lost_q <= watch_q && eq_status.slip != '0 &&
            eq_status.desc.sf_seq == pair_desc_q.sf_seq && eq_status.desc.epoch == pair_desc_q.epoch;
      end
    end
  end

  // Latest slip found by the equalizer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_slip_q       <= 1'b0;
      eq_slip_sf_q    <= '0;
      eq_slip_epoch_q <= '0;
    end else if (eq_status_valid && eq_status.slip != '0) begin
      eq_slip_q       <= 1'b1;
      eq_slip_sf_q    <= eq_status.desc.sf_seq;
      eq_slip_epoch_q <= eq_status.desc.epoch;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_bad_q       <= 1'b0;
      lower_q        <= 1'b0;
      pair_desc_q    <= '0;
      pair_seen_q    <= 1'b0;
      t2_seen_q      <= 1'b0;
      t2_ok_q        <= 1'b0;
      t2_ce_q        <= 1'b0;
      result_ready_q <= 1'b0;
      theta_q        <= '0;
      slip_q         <= '0;
      refresh_run_q  <= 1'b0;
      refresh_addr_q <= '0;
      skip_pulse_q   <= 1'b0;
      status_valid_q <= 1'b0;
      status_q       <= '0;
    end else begin
      skip_pulse_q   <= 1'b0;
      status_valid_q <= 1'b0;

      // T1 of a midamble
      if (t1_first) begin
        t1_bad_q       <= sym_bad;
        lower_q        <= desc.lower_half;
        pair_desc_q    <= desc;
        pair_seen_q    <= 1'b1;
        t2_seen_q      <= 1'b0;
        result_ready_q <= 1'b0;
      end

      // T2 flags
      if (t2_first) begin
        pair_seen_q <= 1'b0;
        t2_seen_q   <= pair_seen_q;
        t2_ok_q     <= refresh_ok;
        t2_ce_q     <= ce_valid;
      end

      if (result_valid) begin
        result_ready_q <= 1'b1;
        theta_q        <= theta;
        slip_q         <= slip;
      end

      // One decision and one report a pair
      if (decide) begin
        t2_seen_q      <= 1'b0;
        skip_pulse_q   <= t2_ce_q && !refresh_go;
        status_valid_q <= 1'b1;
        status_q.desc  <= pair_desc_q;
        status_q.slip  <= measured ? slip_q : '0;
      end

      // Second pass, one temporary word a cycle
      if (decide && refresh_go) begin
        refresh_run_q  <= 1'b1;
        refresh_addr_q <= '0;
      end else if (refresh_run_q) begin
        refresh_addr_q <= refresh_addr_q + TEMP_AW'(1);
        if (refresh_addr_q == TEMP_AW'(HALF_BEATS - 1)) begin
          refresh_run_q <= 1'b0;
        end
      end
    end
  end

  assign temp_re      = refresh_run_q;
  assign temp_rd_addr = refresh_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refresh_rd_q <= 1'b0;
    end else begin
      refresh_rd_q <= refresh_run_q;
    end
  end

  always_ff @(posedge clk) begin
    refresh_rd_addr_q <= refresh_addr_q;
    refresh_last_q    <= refresh_addr_q == TEMP_AW'(HALF_BEATS - 1);
  end

  // ==========================================================================
  // Read words to the ramp return
  // ==========================================================================

  always_comb begin
    logic [TONE_IDX_W-1:0] base;
    logic [TONE_IDX_W-1:0] active;
    base = TONE_IDX_W'(refresh_rd_addr_q) * TONE_IDX_W'(TONES_PER_BEAT) +
        (lower_q ? '0 : TONE_IDX_W'(ACTIVE_MAX));
    refresh_side.kind = PASS_WRITE;
    refresh_side.first = refresh_rd_addr_q == '0;
    refresh_side.last = refresh_last_q;
    refresh_side.active = base;
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      active = base + TONE_IDX_W'(l);
      refresh_side.k[l]     = (active < TONE_IDX_W'(ACTIVE_MAX)) ? active - TONE_IDX_W'(ACTIVE_MAX) :
          active - TONE_IDX_W'(ACTIVE_MAX - 1);
      refresh_side.pilot[l] = temp_rdata[l*TONE_BITS+2*EST_W];
      refresh_re[l] = temp_rdata[l*TONE_BITS+EST_W+:EST_W];
      refresh_im[l] = temp_rdata[l*TONE_BITS+:EST_W];
    end
  end

  assign refresh_valid = refresh_rd_q;
  assign refresh_theta = theta_q;
  assign lower         = lower_q;
  assign skipped       = skip_pulse_q;
  assign store_lost    = store_lost_q;
  assign status_valid  = status_valid_q;
  assign status        = status_q;

  logic unused_side;
  assign unused_side = ^{
      smooth_side.first, smooth_side.last, smooth_side.k, eq_status.evm, eq_status.evm_erase,
      eq_status.evm_loss, eq_status.pilots_short, eq_status.evm_none, eq_status.slope,
      eq_status.desc.slot_type,
      eq_status.desc.midamble, eq_status.desc.lower_half, eq_status.desc.data_index,
      eq_status.desc.last_data, eq_status.desc.erase, eq_status.desc.cfg_n_data,
      eq_status.desc.cfg_mod_mask, eq_status.desc.coef_id, eq_status.desc.est_rejected,
      eq_status.desc.backoff, eq_status.desc.slot_num, eq_status.desc.win_offset,
      eq_status.desc.prefix_short, eq_status.desc.lock_first
  };

endmodule
