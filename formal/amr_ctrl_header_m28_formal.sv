// ============================================================================
// amr_ctrl_header_m28_formal.sv : header check against its M28 mutant
// ============================================================================

module amr_ctrl_header_m28_formal
  import amr_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       sched_hdr_copy_valid,
    input logic        [SF_SEQ_W-1:0] sched_hdr_copy_sf_seq,
    input logic        [N_DATA_W-1:0] sched_hdr_copy_n_data,
    input logic        [         5:0] sched_hdr_copy_mod_mask,
    input logic                       dmp_hdr_valid,
    input hdr_llr_t                   dmp_hdr_beat
);

  logic         gold_valid;
  logic         gate_valid;
  hdr_verdict_t gold_verdict;
  hdr_verdict_t gate_verdict;

  amr_ctrl_header gold (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sched_hdr_copy_valid   (sched_hdr_copy_valid),
      .sched_hdr_copy_sf_seq  (sched_hdr_copy_sf_seq),
      .sched_hdr_copy_n_data  (sched_hdr_copy_n_data),
      .sched_hdr_copy_mod_mask(sched_hdr_copy_mod_mask),
      .dmp_hdr_valid          (dmp_hdr_valid),
      .dmp_hdr_beat           (dmp_hdr_beat),
      .hdr_dmp_verdict_valid  (gold_valid),
      .hdr_dmp_verdict        (gold_verdict)
  );

  amr_ctrl_header_mutant gate (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sched_hdr_copy_valid   (sched_hdr_copy_valid),
      .sched_hdr_copy_sf_seq  (sched_hdr_copy_sf_seq),
      .sched_hdr_copy_n_data  (sched_hdr_copy_n_data),
      .sched_hdr_copy_mod_mask(sched_hdr_copy_mod_mask),
      .dmp_hdr_valid          (dmp_hdr_valid),
      .dmp_hdr_beat           (dmp_hdr_beat),
      .hdr_dmp_verdict_valid  (gate_valid),
      .hdr_dmp_verdict        (gate_verdict)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic       init_q = 1'b1;
  logic       first_seen_q;
  logic       first_seen_s2_q;
  logic [1:0] since_reset_q;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_seen_q    <= 1'b0;
      first_seen_s2_q <= 1'b0;
      since_reset_q   <= '0;
    end else begin
      if (dmp_hdr_valid && dmp_hdr_beat.first) first_seen_q <= 1'b1;
      first_seen_s2_q <= first_seen_q;
      if (since_reset_q != 2'd3) since_reset_q <= since_reset_q + 1'b1;
    end
  end

  // The demapper shares the reset, so every header after a reset starts
  // with its first beat. Without this rule a header tail after reset gives
  // the mutant a different verdict.
  always_comb begin
    if (init_q) assume (!rst_n);
`ifndef NO_RULE
    if (!first_seen_q && dmp_hdr_valid) assume (dmp_hdr_beat.first);
`endif
  end

  // ==========================================================================
  // Equal verdicts
  // ==========================================================================

  always_comb begin
    if (!init_q) begin
      assert (gold_valid == gate_valid);
      assert (gold_verdict == gate_verdict);
    end
  end

  // ==========================================================================
  // Induction helpers
  // ==========================================================================

`ifndef NO_RULE
  always_comb begin
    if (!init_q) begin
      assert (gold.beat_first_s1 == gate.beat_first_s1);
      assert (gold.beat_last_s1 == gate.beat_last_s1);
      assert (gold.sums_done_s2 == gate.sums_done_s2);
      assert (gold.word_valid_s3 == gate.word_valid_s3);
      assert (gold.word_valid_s4 == gate.word_valid_s4);
      assert (gold.copy_n_data_q == gate.copy_n_data_q);
      assert (gold.copy_mod_mask_q == gate.copy_mod_mask_q);
      if (rst_n && since_reset_q != 2'd0) assert (gold.beat_valid_s1 == gate.beat_valid_s1);
      if (!rst_n) assert (!gold.beat_valid_s1 && !gold.beat_first_s1 && !gold.beat_last_s1);
      if (gold.beat_valid_s1) assert (first_seen_q);
      if (gold.beat_first_s1 || gold.beat_last_s1) assert (gold.beat_valid_s1);
      if (gold.sums_done_s2 || gold.word_valid_s3 || gold.word_valid_s4) assert (first_seen_s2_q);
      if (first_seen_s2_q) assert (first_seen_q);
      if (first_seen_q && !first_seen_s2_q) assert (gold.beat_valid_s1 && gold.beat_first_s1);
      if (first_seen_q) begin
        assert (gold.beat_sf_seq_s1 == gate.beat_sf_seq_s1);
        for (int lane = 0; lane < TONES_PER_BEAT; lane++) begin
          assert (gold.contrib_s1[lane] == gate.contrib_s1[lane]);
          assert (gold.bit_pos_s1[lane] == gate.bit_pos_s1[lane]);
        end
      end
      if (first_seen_s2_q) begin
        for (int b = 0; b < HDR_BITS; b++) assert (gold.bit_sum_q[b] == gate.bit_sum_q[b]);
      end
      if (gold.sums_done_s2) assert (gold.sums_sf_seq_s2 == gate.sums_sf_seq_s2);
      if (gold.word_valid_s3) begin
        assert (gold.word_s3 == gate.word_s3);
        assert (gold.word_sf_seq_s3 == gate.word_sf_seq_s3);
      end
      if (gold.word_valid_s4) begin
        assert (gold.word_s4 == gate.word_s4);
        assert (gold.word_sf_seq_s4 == gate.word_sf_seq_s4);
        assert (gold.crc_s4 == gate.crc_s4);
        assert (gold.copy_n_data_s4 == gate.copy_n_data_s4);
        assert (gold.copy_mod_mask_s4 == gate.copy_mod_mask_s4);
      end
    end
  end
`endif

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always_comb begin
    if (!init_q) begin
      cover (gold_valid && gold_verdict.ok);
      cover (rst_n && since_reset_q == 2'd0 && gate.beat_valid_s1 && !gold.beat_valid_s1);
    end
  end

endmodule
