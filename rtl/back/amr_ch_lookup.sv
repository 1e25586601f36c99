// ============================================================================
// amr_ch_lookup.sv : channel lookup for header and data tones
// ============================================================================

module amr_ch_lookup
  import amr_pkg::*;
  import amr_ch_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            fft_ch_valid,
    input  tone_beat_t                                      fft_ch_beat,
    input  sym_info_t                                       info,
    input  logic                                            ce_valid,
    input  logic                                            ce_stored,
    input  logic       [         EXP_W-1:0]                 ce_exponent,
    input  cplx_t      [TONES_PER_BEAT-1:0]                 rd_h,
    input  logic       [TONES_PER_BEAT-1:0]                 rd_bad,
    input  logic       [   NOISE_VAR_W-1:0]                 noise_var,
    input  logic                                            smoothed,
    input  fig_t       [TONES_PER_BEAT-1:0]                 distortion,
    output logic       [TONES_PER_BEAT-1:0][TONE_IDX_W-1:0] look_k,
    output logic       [TONES_PER_BEAT-1:0]                 lk_rd_valid,
    output logic       [TONES_PER_BEAT-1:0]                 lk_pilot,
    output logic       [TONES_PER_BEAT-1:0][TONE_IDX_W-1:0] lk_index,
    output logic                                            ch_eq_valid,
    output ch_beat_t                                        ch_eq_beat
);

  // Lookups wait this many cycles, so that the header pilots read after the
  // last CE tone is stored and the data of the symbol before a midamble has
  // been read before the pair reads the store.
  localparam int unsigned LOOKUP_DELAY = 48;
  localparam int unsigned LOOK_W = $bits(tone_beat_t);

  slot_type_e               slot;
  logic                     sym_bad;
  tone_beat_t               look_in;
  logic                     look_in_valid;
  logic        [LOOK_W-1:0] look_bits;
  tone_beat_t               look;
  logic                     look_valid;
  logic        [BEAT_W-1:0] look_beat_q;
  logic        [BEAT_W-1:0] look_beat;
  tone_beat_t  [       1:0] look_q;
  logic        [       1:0] look_valid_q;
  logic signed [       4:0] sym_exp_diff;

  assign slot    = info.desc.slot_type;
  assign sym_bad = info.flagged || info.overflow || info.desc.erase;

  // Erase flag and exponent on every beat
  // The header is erased only before the first stored estimate, because its
  // CRC protects it and a flagged CE leaves the previous estimate in place.
  always_comb begin
    sym_exp_diff = $signed({1'b0, info.exponent}) - $signed({1'b0, ce_exponent});
    look_in      = fft_ch_beat;
    look_in.info = info;
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      look_in.pilot[l] = is_pilot(fft_ch_beat.k[l]);
    end
    if (slot == SLOT_HDR) begin
      look_in.info.desc.erase = info.desc.erase || !ce_stored;
    end else begin
      look_in.info.desc.erase = sym_bad || !ce_valid;
    end
    look_in.info.exponent         = (sym_exp_diff > 5'sd7) ? 4'd7 :
        (sym_exp_diff < -5'sd8) ? 4'h8 : 4'(sym_exp_diff);
    look_in_valid = fft_ch_valid && (slot == SLOT_HDR || slot == SLOT_DATA);
  end

  amr_ch_delay #(
      .WIDTH(LOOK_W),
      .DELAY(LOOKUP_DELAY)
  ) u_look_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (look_in_valid),
      .in_data  (look_in),
      .out_valid(look_valid),
      .out_data (look_bits)
  );

  assign look = tone_beat_t'(look_bits);
  assign look_k = look.k;
  assign look_beat = look.first ? '0 : look_beat_q + BEAT_W'(1);

  always_comb begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      logic signed [TONE_IDX_W-1:0] k;
      k = $signed(look.k[l]);
      lk_rd_valid[l] = look_valid;
      lk_pilot[l] = look.pilot[l];
      lk_index[l]    = look.pilot[l] ? TONE_IDX_W'(look_beat) * TONE_IDX_W'(TONES_PER_BEAT) + TONE_IDX_W'(l) :
          (k[TONE_IDX_W-1] ? TONE_IDX_W'(k + TONE_IDX_W'(ACTIVE_MAX)) :
                             TONE_IDX_W'(k + TONE_IDX_W'(ACTIVE_MAX - 1)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_beat_q  <= '0;
      look_valid_q <= '0;
      ch_eq_valid  <= 1'b0;
    end else begin
      if (look_valid) begin
        look_beat_q <= look_beat;
      end
      look_valid_q <= {look_valid_q[0], look_valid};
      ch_eq_valid  <= look_valid_q[1];
    end
  end

  always_ff @(posedge clk) begin
    look_q               <= {look_q[0], look};
    ch_eq_beat.tones     <= look_q[1];
    ch_eq_beat.h         <= rd_h;
    ch_eq_beat.h_bad     <= rd_bad;
    ch_eq_beat.noise_var <= noise_var;
    ch_eq_beat.smoothed  <= smoothed;
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      ch_eq_beat.distortion[l] <= fig_float(distortion[l]);
    end
  end

endmodule
