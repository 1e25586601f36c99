// ============================================================================
// amr_det_xcorr.sv : sign cross-correlation with the known references
// ============================================================================

module amr_det_xcorr
  import amr_pkg::*;
  import amr_det_pkg::*;
(
    input  logic               clk,
    input  logic               advance,
    input  logic [  LANES-1:0] in_sign_re,
    input  logic [  LANES-1:0] in_sign_im,
    input  logic [CYCLE_W-1:0] in_stamp,
    input  logic [CYCLE_W-1:0] in_index,
    output xc_t  [  LANES-1:0] xcorr_head,
    output xc_t  [  LANES-1:0] xcorr_tail,
    output xc_t  [  LANES-1:0] xcorr_pair,
    output logic [CYCLE_W-1:0] xcorr_stamp,
    output logic [CYCLE_W-1:0] xcorr_index
);

  // ==========================================================================
  // Reference levels
  // ==========================================================================

  localparam int unsigned HALF = SYNC_SEG_LEN / 2;
  localparam int unsigned HIST = HALF + LANES - 1;
  localparam int unsigned GROUP = 16;
  localparam int unsigned GROUPS = HALF / GROUP;
  localparam int unsigned PART_W = 9;
  localparam int unsigned SUM_W = 12;
  localparam int unsigned BANKS = 3;
  localparam int unsigned BANK_PAIR = 2;
  localparam int unsigned PAIR_START = FFT_N - 2 * CP_LEN;
  localparam real PI = 3.14159265358979323846;

  // Each reference is cut to eight levels per rail (odd values -7 to +7)
  // with a step of 0.75 of its rms, which loses about 0.3 dB against the
  // full values. Banks 0 and 1 are the two halves of the sync segment from
  // its 8-bit table (rms 45). Bank 2 is the first 128 samples of the pair's
  // prefix, t(1536 + n), built from the training signs (rms 16.7 per rail).
  localparam int SYNC_STEP = 34;
  localparam real PAIR_STEP = 12.55;

  typedef logic signed [3:0] level_t;

  function automatic level_t to_level(input int index);
    if (index > 3) return 4'sd7;
    if (index < -4) return -4'sd7;
    return level_t'(2 * index + 1);
  endfunction

  function automatic logic [BANKS-1:0][1:0][HALF-1:0][3:0] level_table();
    logic [BANKS-1:0][1:0][HALF-1:0][3:0] table_out;
    logic [7:0] code;
    int value;
    int index;
    real pair_re;
    real pair_im;
    real phase;
    for (int unsigned n = 0; n < SYNC_SEG_LEN; n++) begin
      for (int unsigned rail = 0; rail < 2; rail++) begin
        code = rail == 0 ? amr_seq_pkg::SYNC_SEG_RE[8*n+:8] : amr_seq_pkg::SYNC_SEG_IM[8*n+:8];
        value = int'(signed'(code));
        index = value >= 0 ? value / SYNC_STEP : -((-value + SYNC_STEP - 1) / SYNC_STEP);
        table_out[n/HALF][1-rail][n%HALF] = unsigned'(to_level(index));
      end
    end
    for (int unsigned n = 0; n < HALF; n++) begin
      pair_re = 0.0;
      pair_im = 0.0;
      for (int unsigned k = 1; k <= ACTIVE_MAX; k++) begin
        phase = 2.0 * PI * real'((k * (PAIR_START + n)) % FFT_N) / real'(FFT_N);
        pair_re += amr_seq_pkg::TRAIN_SIGN[k-1] ? -$cos(phase) : $cos(phase);
        pair_im += amr_seq_pkg::TRAIN_SIGN[k-1] ? -$sin(phase) : $sin(phase);
      end
      table_out[BANK_PAIR][1][n] = unsigned'(to_level(int'($floor(pair_re / PAIR_STEP))));
      table_out[BANK_PAIR][0][n] = unsigned'(to_level(int'($floor(pair_im / PAIR_STEP))));
    end
    return table_out;
  endfunction

  // Rail 1 is the real part and rail 0 the imaginary part.
  localparam logic [BANKS-1:0][1:0][HALF-1:0][3:0] LEVELS = level_table();

  function automatic logic [HALF-1:0] ref_sign(input int unsigned bank, input int unsigned rail);
    logic [HALF-1:0] bits;
    for (int unsigned i = 0; i < HALF; i++) bits[i] = LEVELS[bank][rail][i][3];
    return bits;
  endfunction

  function automatic logic [HALF-1:0][2:0] ref_mag(input int unsigned bank,
                                                   input int unsigned rail);
    logic [HALF-1:0][2:0] mags;
    level_t level;
    for (int unsigned i = 0; i < HALF; i++) begin
      level   = level_t'(LEVELS[bank][rail][i]);
      mags[i] = unsigned'(3'(level < 0 ? -level : level));
    end
    return mags;
  endfunction

  function automatic int ref_total(input int unsigned bank, input int unsigned rail);
    int total;
    level_t level;
    total = 0;
    for (int unsigned i = 0; i < HALF; i++) begin
      level = level_t'(LEVELS[bank][rail][i]);
      total += level < 0 ? -int'(level) : int'(level);
    end
    return total;
  endfunction

  // Weighted count of sign disagreements over one group of taps
  function automatic logic [PART_W-1:0] weighted_count(
      input logic [GROUP-1:0] bits, input logic [GROUP-1:0] sign, input logic [GROUP-1:0][2:0] mag);
    logic [PART_W-1:0] count;
    count = '0;
    for (int unsigned i = 0; i < GROUP; i++) begin
      if (bits[i] ^ sign[i]) count = count + PART_W'(mag[i]);
    end
    return count;
  endfunction

  // ==========================================================================
  // Sign history
  // ==========================================================================

  // Bit k of the window is sample 8(c - 16) + 1 + k of the stream, where c is
  // the beat held in the newest eight positions.
  logic [HIST-1:0] window_re_q;
  logic [HIST-1:0] window_im_q;
  logic [CYCLE_W-1:0] window_stamp_q;
  logic [CYCLE_W-1:0] window_index_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      window_re_q    <= {in_sign_re, window_re_q[HIST-1:LANES]};
      window_im_q    <= {in_sign_im, window_im_q[HIST-1:LANES]};
      window_stamp_q <= in_stamp;
      window_index_q <= in_index;
    end
  end

  // ==========================================================================
  // Group sums
  // ==========================================================================

  // For tap i of lane l the input sample is window bit l + i. With the
  // input signs a, b and the reference rails c, d, the real part needs the
  // disagreements of (a, c) and (b, d) and the imaginary part those of
  // (a, d) and (b, c).
  logic [BANKS-1:0][LANES-1:0][GROUPS-1:0][PART_W-1:0] part_re_q;
  logic [BANKS-1:0][LANES-1:0][GROUPS-1:0][PART_W-1:0] part_ad_q;
  logic [BANKS-1:0][LANES-1:0][GROUPS-1:0][PART_W-1:0] part_bc_q;
  logic [CYCLE_W-1:0] part_stamp_q;
  logic [CYCLE_W-1:0] part_index_q;

  for (genvar h = 0; h < BANKS; h++) begin : g_bank
    localparam logic [HALF-1:0] SIGN_C = ref_sign(h, 1);
    localparam logic [HALF-1:0] SIGN_D = ref_sign(h, 0);
    localparam logic [HALF-1:0][2:0] MAG_C = ref_mag(h, 1);
    localparam logic [HALF-1:0][2:0] MAG_D = ref_mag(h, 0);

    for (genvar l = 0; l < LANES; l++) begin : g_lane
      for (genvar g = 0; g < GROUPS; g++) begin : g_group
        localparam int unsigned BASE = l + g * GROUP;

        always_ff @(posedge clk) begin
          if (advance) begin
            part_re_q[h][l][g] <= weighted_count(
                window_re_q[BASE+:GROUP], SIGN_C[g*GROUP+:GROUP], MAG_C[g*GROUP+:GROUP]
            ) + weighted_count(
                window_im_q[BASE+:GROUP], SIGN_D[g*GROUP+:GROUP], MAG_D[g*GROUP+:GROUP]
            );
            part_ad_q[h][l][g] <= weighted_count(
                window_re_q[BASE+:GROUP], SIGN_D[g*GROUP+:GROUP], MAG_D[g*GROUP+:GROUP]
            );
            part_bc_q[h][l][g] <= weighted_count(
                window_im_q[BASE+:GROUP], SIGN_C[g*GROUP+:GROUP], MAG_C[g*GROUP+:GROUP]
            );
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      part_stamp_q <= window_stamp_q;
      part_index_q <= window_index_q;
    end
  end

  // ==========================================================================
  // Correlation sums
  // ==========================================================================

  // Each agreement adds the tap weight and each disagreement subtracts it, so
  // a rail sum is its total weight less twice the weighted disagreements.
  xc_t [BANKS-1:0][LANES-1:0] xcorr_q;
  logic [CYCLE_W-1:0] xcorr_stamp_q;
  logic [CYCLE_W-1:0] xcorr_index_q;

  for (genvar h = 0; h < BANKS; h++) begin : g_sum_bank
    localparam int TOTAL_C = ref_total(h, 1);
    localparam int TOTAL_D = ref_total(h, 0);

    for (genvar l = 0; l < LANES; l++) begin : g_sum_lane
      logic [SUM_W-1:0] sum_re;
      logic [SUM_W-1:0] sum_ad;
      logic [SUM_W-1:0] sum_bc;

      always_comb begin
        sum_re = '0;
        sum_ad = '0;
        sum_bc = '0;
        for (int unsigned g = 0; g < GROUPS; g++) begin
          sum_re = sum_re + SUM_W'(part_re_q[h][l][g]);
          sum_ad = sum_ad + SUM_W'(part_ad_q[h][l][g]);
          sum_bc = sum_bc + SUM_W'(part_bc_q[h][l][g]);
        end
      end

      always_ff @(posedge clk) begin
        if (advance) begin
          xcorr_q[h][l].re <= XC_W'(TOTAL_C + TOTAL_D) - signed'(XC_W'({sum_re, 1'b0}));
          xcorr_q[h][l].im <= XC_W'(TOTAL_C - TOTAL_D) + signed'(XC_W'({sum_ad, 1'b0}))
                            - signed'(XC_W'({sum_bc, 1'b0}));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      xcorr_stamp_q <= part_stamp_q;
      xcorr_index_q <= part_index_q;
    end
  end

  assign xcorr_head  = xcorr_q[0];
  assign xcorr_tail  = xcorr_q[1];
  assign xcorr_pair  = xcorr_q[BANK_PAIR];
  assign xcorr_stamp = xcorr_stamp_q;
  assign xcorr_index = xcorr_index_q;

endmodule
