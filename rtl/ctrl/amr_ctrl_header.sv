// ============================================================================
// amr_ctrl_header.sv : header combining, CRC-16 and field check
// ============================================================================

module amr_ctrl_header
  import amr_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        sched_hdr_copy_valid,
    input  logic         [SF_SEQ_W-1:0] sched_hdr_copy_sf_seq,
    input  logic         [N_DATA_W-1:0] sched_hdr_copy_n_data,
    input  logic         [         5:0] sched_hdr_copy_mod_mask,
    input  logic                        dmp_hdr_valid,
    input  hdr_llr_t                    dmp_hdr_beat,
    output logic                        hdr_dmp_verdict_valid,
    output hdr_verdict_t                hdr_dmp_verdict
);

  localparam int unsigned SUM_W = 10;
  localparam int unsigned CONTRIB_W = LLR_W + 1;
  localparam int unsigned COPY_DEPTH = 4;
  localparam int unsigned COPY_IDX_W = 2;
  localparam int unsigned HDR_TONES_USED = HDR_BITS * HDR_REPEATS;
  localparam logic [15:0] CRC_POLY = 16'h1021;
  localparam logic [15:0] CRC_INIT = 16'hFFFF;

  typedef struct packed {
    logic [9:0]       n_data_minus_1;
    logic [MOD_W-1:0] modulation;
    logic [7:0]       far_sf_seq;
    logic [26:0]      reserved;
    logic [15:0]      crc;
  } hdr_word_t;

  function automatic logic [15:0] crc16_48(input logic [HDR_INFO_BITS-1:0] data);
    logic [15:0] crc;
    logic        feedback;
    crc = CRC_INIT;
    for (int i = HDR_INFO_BITS - 1; i >= 0; i--) begin
      feedback = crc[15] ^ data[i];
      crc      = {crc[14:0], 1'b0} ^ (feedback ? CRC_POLY : 16'h0000);
    end
    return crc;
  endfunction

  // ==========================================================================
  // Superframe configuration copies
  // ==========================================================================

  logic [COPY_DEPTH-1:0][N_DATA_W-1:0] copy_n_data_q;
  logic [COPY_DEPTH-1:0][         5:0] copy_mod_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_n_data_q   <= '0;
      copy_mod_mask_q <= '0;
    end else if (sched_hdr_copy_valid) begin
      copy_n_data_q[sched_hdr_copy_sf_seq[COPY_IDX_W-1:0]]   <= sched_hdr_copy_n_data;
      copy_mod_mask_q[sched_hdr_copy_sf_seq[COPY_IDX_W-1:0]] <= sched_hdr_copy_mod_mask;
    end
  end

  // ==========================================================================
  // Stage 1: descramble
  // ==========================================================================

  logic                        beat_valid_s1;
  logic                        beat_first_s1;
  logic                        beat_last_s1;
  logic        [ SF_SEQ_W-1:0] beat_sf_seq_s1;
  logic signed [CONTRIB_W-1:0] contrib_s1     [TONES_PER_BEAT];
  logic        [          5:0] bit_pos_s1     [TONES_PER_BEAT];

  logic signed [CONTRIB_W-1:0] contrib_c      [TONES_PER_BEAT];
  logic        [          5:0] bit_pos_c      [TONES_PER_BEAT];

  always_comb begin
    for (int unsigned lane = 0; lane < TONES_PER_BEAT; lane++) begin
      logic        [         10:0] tone;
      logic signed [CONTRIB_W-1:0] llr;
      tone            = dmp_hdr_beat.index + 11'(lane);
      llr             = CONTRIB_W'(signed'(dmp_hdr_beat.llr[lane]));
      bit_pos_c[lane] = tone[5:0];
      contrib_c[lane] = '0;
      if (tone < 11'(HDR_TONES_USED) && !dmp_hdr_beat.erase[lane]) begin
        contrib_c[lane] = amr_seq_pkg::HDR_SCR[{1'b0, tone[9:0]}] ? -llr : llr;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s1 <= 1'b0;
      beat_first_s1 <= 1'b0;
      beat_last_s1  <= 1'b0;
    end else begin
      beat_valid_s1 <= dmp_hdr_valid;
      beat_first_s1 <= dmp_hdr_valid & dmp_hdr_beat.first;
      beat_last_s1  <= dmp_hdr_valid & dmp_hdr_beat.last;
    end
  end

  always_ff @(posedge clk) begin
    if (dmp_hdr_valid) begin
      beat_sf_seq_s1 <= dmp_hdr_beat.sf_seq;
      for (int unsigned lane = 0; lane < TONES_PER_BEAT; lane++) begin
        contrib_s1[lane] <= contrib_c[lane];
        bit_pos_s1[lane] <= bit_pos_c[lane];
      end
    end
  end

  // ==========================================================================
  // Stage 2: combine the sixteen copies
  // ==========================================================================

  logic signed [   SUM_W-1:0] bit_sum_q      [HDR_BITS];
  logic                       sums_done_s2;
  logic        [SF_SEQ_W-1:0] sums_sf_seq_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned b = 0; b < HDR_BITS; b++) begin
        bit_sum_q[b] <= '0;
      end
      sums_done_s2 <= 1'b0;
    end else begin
      sums_done_s2 <= beat_last_s1;
      if (beat_valid_s1) begin
        for (int unsigned b = 0; b < HDR_BITS; b++) begin
          logic signed [SUM_W-1:0] addend;
          logic signed [SUM_W-1:0] base;
          addend = '0;
          for (int unsigned lane = 0; lane < TONES_PER_BEAT; lane++) begin
            if (bit_pos_s1[lane] == 6'(b)) begin
              addend = SUM_W'(contrib_s1[lane]);
            end
          end
          base = beat_first_s1 ? 10'sd0 : bit_sum_q[b];
          bit_sum_q[b] <= base + addend;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_last_s1) begin
      sums_sf_seq_s2 <= beat_sf_seq_s1;
    end
  end

  // ==========================================================================
  // Stage 3: decide, stage 4: CRC and copy lookup
  // ==========================================================================

  logic                     word_valid_s3;
  logic      [HDR_BITS-1:0] word_s3;
  logic      [SF_SEQ_W-1:0] word_sf_seq_s3;
  logic                     word_valid_s4;
  hdr_word_t                word_s4;
  logic      [SF_SEQ_W-1:0] word_sf_seq_s4;
  logic      [        15:0] crc_s4;
  logic      [N_DATA_W-1:0] copy_n_data_s4;
  logic      [         5:0] copy_mod_mask_s4;
  logic      [HDR_BITS-1:0] word_c;

  // A positive sum decides bit 0, and a zero sum decides bit 1.
  always_comb begin
    for (int unsigned b = 0; b < HDR_BITS; b++) begin
      word_c[HDR_BITS-1-b] = !(bit_sum_q[b] > 10'sd0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_s3 <= 1'b0;
      word_valid_s4 <= 1'b0;
    end else begin
      word_valid_s3 <= sums_done_s2;
      word_valid_s4 <= word_valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (sums_done_s2) begin
      word_s3        <= word_c;
      word_sf_seq_s3 <= sums_sf_seq_s2;
    end
    if (word_valid_s3) begin
      word_s4          <= word_s3;
      word_sf_seq_s4   <= word_sf_seq_s3;
      crc_s4           <= crc16_48(word_s3[HDR_BITS-1:HDR_BITS-HDR_INFO_BITS]);
      copy_n_data_s4   <= copy_n_data_q[word_sf_seq_s3[COPY_IDX_W-1:0]];
      copy_mod_mask_s4 <= copy_mod_mask_q[word_sf_seq_s3[COPY_IDX_W-1:0]];
    end
  end

  // ==========================================================================
  // Stage 5: verdict
  // ==========================================================================

  logic [N_DATA_W-1:0] field_n_data_c;
  logic [   MOD_W-1:0] field_mod_c;
  logic [         7:0] mod_allowed_c;
  logic                crc_ok_c;
  logic                n_data_ok_c;
  logic                mod_ok_c;

  always_comb begin
    field_n_data_c = N_DATA_W'(word_s4.n_data_minus_1) + N_DATA_W'(1'b1);
    field_mod_c    = word_s4.modulation;
    crc_ok_c       = crc_s4 == word_s4.crc;
    n_data_ok_c    = field_n_data_c == copy_n_data_s4;
    mod_allowed_c  = {2'b00, copy_mod_mask_s4};
    mod_ok_c       = mod_allowed_c[field_mod_c];
  end

  logic unused_bits;
  assign unused_bits = ^{sched_hdr_copy_sf_seq[SF_SEQ_W-1:COPY_IDX_W], word_s4.far_sf_seq,
                        word_s4.reserved};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_dmp_verdict_valid <= 1'b0;
      hdr_dmp_verdict       <= '0;
    end else begin
      hdr_dmp_verdict_valid <= word_valid_s4;
      if (word_valid_s4) begin
        hdr_dmp_verdict.ok         <= crc_ok_c & n_data_ok_c & mod_ok_c;
        hdr_dmp_verdict.modulation <= mod_e'(field_mod_c);
        hdr_dmp_verdict.sf_seq     <= word_sf_seq_s4;
        hdr_dmp_verdict.n_data     <= field_n_data_c;
      end
    end
  end

endmodule
