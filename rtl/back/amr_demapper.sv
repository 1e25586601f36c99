// ============================================================================
// amr_demapper.sv : max-log soft demapper and beat packing
// ============================================================================

module amr_demapper
  import amr_pkg::*;
  import amr_ch_guard_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  cfg_dmp_t     [    SF_CFGS-1:0] sf_cfg,
    input  logic                           eq_dmp_valid,
    input  eq_beat_t                       eq_dmp_beat,
    input  logic                           ctrl_dmp_verdict_valid,
    input  hdr_verdict_t                   ctrl_dmp_verdict,
    input  logic                           ctrl_dmp_set_valid,
    input  logic         [            1:0] ctrl_dmp_set_id,
    input  logic signed  [      EPS_W-1:0] ctrl_dmp_eps_hat,
    output logic                           dmp_ctrl_hdr_valid,
    output hdr_llr_t                       dmp_ctrl_hdr,
    output logic                           dmp_obuf_valid,
    output llr_beat_t                      dmp_obuf_beat,
    output logic         [SYM_BEATS_W-1:0] dmp_obuf_sym_beats,
    output logic                           dmp_regs_erased
);

  localparam int unsigned BITS_MAX = 10;
  localparam int unsigned LLR_LATENCY = 10;
  localparam int unsigned INDEX_W = 11;
  localparam int unsigned DATA_DELAY = 8;
  localparam int unsigned SNR_MANT_W = SNR_W - WEIGHT_EXP_W;

  typedef struct packed {
    logic                      valid;
    logic                      header;
    logic                      keep;
    logic                      drop;
    logic                      first;
    logic                      last;
    logic [TONES_PER_BEAT-1:0] erase;
    logic [INDEX_W-1:0]        index;
    axis_user_t                info;
  } side_t;

  // ==========================================================================
  // Header verdict
  // ==========================================================================

  logic         verdict_valid_q;
  hdr_verdict_t verdict_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_valid_q <= 1'b0;
      verdict_q       <= '0;
    end else if (ctrl_dmp_verdict_valid) begin
      verdict_valid_q <= 1'b1;
      verdict_q       <= ctrl_dmp_verdict;
    end
  end

  // ==========================================================================
  // DC guard
  // ==========================================================================

  // The set that derotated a symbol is found by its number, as in the
  // channel estimator. The half-width is taken with the header from its own
  // superframe's copy and holds for that superframe's data symbols.
  centre_t                      centre_table_q[SET_IDS];
  logic    [    DC_GUARD_W-1:0] half_width_q;
  centre_t                      in_centre;
  logic                         in_header;
  logic                         in_data;
  logic    [TONES_PER_BEAT-1:0] in_guard;
  logic    [TONES_PER_BEAT-1:0] in_beside;

  assign in_header = eq_dmp_beat.desc.slot_type == SLOT_HDR;
  assign in_data   = eq_dmp_beat.desc.slot_type == SLOT_DATA;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < SET_IDS; i++) begin
        centre_table_q[i] <= '0;
      end
    end else if (ctrl_dmp_set_valid) begin
      centre_table_q[ctrl_dmp_set_id] <= guard_centre(ctrl_dmp_eps_hat);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_width_q <= '0;
    end else if (eq_dmp_valid && in_header && eq_dmp_beat.first) begin
      half_width_q <= sf_cfg[eq_dmp_beat.desc.sf_seq[SF_CFG_W-1:0]].dc_guard;
    end
  end

  assign in_centre = centre_table_q[eq_dmp_beat.desc.coef_id];

  for (genvar tone = 0; tone < TONES_PER_BEAT; tone++) begin : g_guard
    bound_t distance;
    bound_t distance_abs;
    assign distance = bound_t'($signed(eq_dmp_beat.k[tone])) - bound_t'(in_centre);
    assign distance_abs = distance[BOUND_W-1] ? -distance : distance;
    assign in_guard[tone] = distance_abs <= bound_t'(half_width_q);
    assign in_beside[tone] = distance_abs == bound_t'(half_width_q) + bound_t'(1);
  end

  // ==========================================================================
  // Data delay
  // ==========================================================================

  // The verdict comes up to 8 cycles after the last header soft bit leaves,
  // which is later than the first data tone arrives. Data beats wait here
  // and header beats pass straight on.
  logic     [DATA_DELAY-1:0]                     data_valid_q;
  eq_beat_t [DATA_DELAY-1:0]                     data_beat_q;
  logic     [DATA_DELAY-1:0][TONES_PER_BEAT-1:0] data_guard_q;
  logic     [DATA_DELAY-1:0][TONES_PER_BEAT-1:0] data_beside_q;
  logic                                          beat_valid;
  eq_beat_t                                      beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid_q <= '0;
    end else begin
      data_valid_q <= {data_valid_q[DATA_DELAY-2:0], eq_dmp_valid && in_data};
    end
  end

  always_ff @(posedge clk) begin
    data_beat_q   <= {data_beat_q[DATA_DELAY-2:0], eq_dmp_beat};
    data_guard_q  <= {data_guard_q[DATA_DELAY-2:0], in_guard};
    data_beside_q <= {data_beside_q[DATA_DELAY-2:0], in_beside};
  end

  assign beat_valid = (eq_dmp_valid && in_header) || data_valid_q[DATA_DELAY-1];
  assign beat = data_valid_q[DATA_DELAY-1] ? data_beat_q[DATA_DELAY-1] : eq_dmp_beat;

  // ==========================================================================
  // Symbol decisions
  // ==========================================================================

  logic                                  header;
  logic                                  data_ok;
  logic                                  keep_q;
  mod_e                                  mod_q;
  logic  [       INDEX_W-1:0]            index_q;
  logic                                  keep;
  mod_e                                  modulation;
  logic  [       INDEX_W-1:0]            index;
  logic                                  sym_erased;
  logic  [TONES_PER_BEAT-1:0]            near_dc;
  logic  [TONES_PER_BEAT-1:0]            beside_dc;
  logic  [TONES_PER_BEAT-1:0][SNR_W-1:0] snr;
  side_t                                 side_in;

  assign header = !data_valid_q[DATA_DELAY-1];

  // Data tones at the DC residual leave erased, and the tones beside them
  // take their soft bits at half the weight.
  for (genvar tone = 0; tone < TONES_PER_BEAT; tone++) begin : g_near_dc
    logic [SNR_W-SNR_MANT_W-1:0] exponent;
    assign near_dc[tone] = !header && data_guard_q[DATA_DELAY-1][tone];
    assign beside_dc[tone] = !header && data_beside_q[DATA_DELAY-1][tone];
    assign exponent = beat.snr[tone][SNR_W-1:SNR_MANT_W];
    assign snr[tone][SNR_MANT_W-1:0] = beat.snr[tone][SNR_MANT_W-1:0];
    assign snr[tone][SNR_W-1:SNR_MANT_W] = (beside_dc[tone] && exponent != '0) ?
        exponent - 1'b1 : exponent;
  end

  // Data symbols go out only under a passing verdict for their superframe.
  assign data_ok = verdict_valid_q && verdict_q.ok && (verdict_q.sf_seq == beat.desc.sf_seq) &&
      (verdict_q.modulation <= MOD_QAM1024);

  always_comb begin
    keep       = beat.first ? data_ok : keep_q;
    modulation = beat.first ? verdict_q.modulation : mod_q;
    if (header) begin
      modulation = MOD_BPSK;
    end
    index                     = beat.first ? '0 : index_q + INDEX_W'(TONES_PER_BEAT);
    sym_erased                = beat.sym_erase || beat.desc.erase;

    side_in                   = '0;
    side_in.valid             = beat_valid;
    side_in.header            = header;
    side_in.keep              = !header && keep;
    side_in.drop              = !header && beat.first && !data_ok;
    side_in.first             = beat.first;
    side_in.last              = beat.last;
    side_in.erase             = beat.erase | near_dc | {TONES_PER_BEAT{sym_erased}};
    side_in.index             = index;
    side_in.info.sf_seq       = beat.desc.sf_seq;
    side_in.info.data_index   = beat.desc.data_index;
    side_in.info.modulation   = modulation;
    side_in.info.sym_erased   = sym_erased;
    side_in.info.est_rejected = beat.desc.est_rejected;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_q  <= 1'b0;
      mod_q   <= MOD_BPSK;
      index_q <= '0;
    end else if (beat_valid) begin
      keep_q  <= keep;
      mod_q   <= modulation;
      index_q <= index;
    end
  end

  // Pilots never reach the demapper, and the header length is checked by
  // the frame controller.
  logic unused_inputs;
  assign unused_inputs = ^{beat.pilot, beat.k, verdict_q.n_data};

  // ==========================================================================
  // Soft bits, one lane per tone
  // ==========================================================================

  logic [TONES_PER_BEAT-1:0][BITS_MAX-1:0][LLR_W-1:0] llr;

  for (genvar tone = 0; tone < TONES_PER_BEAT; tone++) begin : g_tone
    amr_dmp_llr #(
        .BITS_MAX(BITS_MAX)
    ) u_llr (
        .clk          (clk),
        .in_valid     (side_in.valid),
        .in_y         (beat.tone[tone]),
        .in_snr       (snr[tone]),
        .in_modulation(modulation),
        .in_gain      (beat.inverse_gain[tone]),
        .in_scale     (sf_cfg[beat.desc.sf_seq[SF_CFG_W-1:0]].llr_scale),
        .out_llr      (llr[tone])
    );
  end

  // ==========================================================================
  // Side information delay
  // ==========================================================================

  side_t [LLR_LATENCY-1:0] side_q;
  side_t                   side_out;
  logic  [LLR_LATENCY-1:0] side_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_valid_q <= '0;
    end else begin
      side_valid_q <= {side_valid_q[LLR_LATENCY-2:0], side_in.valid};
    end
  end

  always_ff @(posedge clk) begin
    side_q <= {side_q[LLR_LATENCY-2:0], side_in};
  end

  always_comb begin
    side_out       = side_q[LLR_LATENCY-1];
    side_out.valid = side_valid_q[LLR_LATENCY-1];
  end

  // ==========================================================================
  // Header soft bits to the frame controller
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmp_ctrl_hdr_valid <= 1'b0;
      dmp_regs_erased    <= 1'b0;
    end else begin
      dmp_ctrl_hdr_valid <= side_out.valid && side_out.header;
      dmp_regs_erased    <= side_out.valid && side_out.keep && side_out.first && side_out.info.sym_erased;
    end
  end

  always_ff @(posedge clk) begin
    if (side_out.valid && side_out.header) begin
      for (int unsigned tone = 0; tone < TONES_PER_BEAT; tone++) begin
        dmp_ctrl_hdr.llr[tone] <= side_out.erase[tone] ? '0 : llr[tone][0];
      end
      dmp_ctrl_hdr.erase  <= side_out.erase;
      dmp_ctrl_hdr.index  <= side_out.index;
      dmp_ctrl_hdr.first  <= side_out.first;
      dmp_ctrl_hdr.last   <= side_out.last;
      dmp_ctrl_hdr.sf_seq <= side_out.info.sf_seq;
    end
  end

  // ==========================================================================
  // Data soft bits to the output buffer
  // ==========================================================================

  amr_dmp_pack #(
      .BITS_MAX(BITS_MAX)
  ) u_pack (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (side_out.valid && side_out.keep),
      .in_first     (side_out.first),
      .in_last      (side_out.last),
      .in_modulation(side_out.info.modulation),
      .in_llr       (llr),
      .in_erase     (side_out.erase),
      .in_info      (side_out.info),
      .drop_valid   (side_out.valid && side_out.drop),
      .out_valid    (dmp_obuf_valid),
      .out_beat     (dmp_obuf_beat),
      .out_sym_beats(dmp_obuf_sym_beats)
  );

endmodule
