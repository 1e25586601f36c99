// ============================================================================
// amr_equalizer_checker.sv : equalizer stream and result timing rules
// ============================================================================

module amr_equalizer_checker
  import amr_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     ch_eq_valid,
    input ch_beat_t ch_eq_beat,
    input logic     eq_dmp_valid,
    input eq_beat_t eq_dmp_beat,
    input logic     eq_ctrl_valid,
    input logic     result_write,
    input logic     result_parity,
    input logic     wait_valid,
    input logic     wait_first,
    input logic     wait_parity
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

  // ==========================================================================
  // Results before data
  // ==========================================================================

  // The first data beat of a symbol leaves the wait line only after its
  // own symbol's pilot results were written.
  logic [1:0] written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else begin
      if (result_write) written_q[result_parity] <= 1'b1;
      if (wait_valid && wait_first) written_q[wait_parity] <= 1'b0;
    end
  end

  a_result_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      wait_valid && wait_first |-> written_q[wait_parity]);

  // A bad channel word always erases its tone
  a_bad_word_erased :
  assert property (@(posedge clk) disable iff (!rst_n) ch_eq_valid |-> !$isunknown(
      ch_eq_beat.h_bad
  ));

  c_status :
  cover property (@(posedge clk) disable iff (!rst_n) eq_ctrl_valid);

endmodule

bind amr_equalizer amr_equalizer_checker u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .ch_eq_valid  (ch_eq_valid),
    .ch_eq_beat   (ch_eq_beat),
    .eq_dmp_valid (eq_dmp_valid),
    .eq_dmp_beat  (eq_dmp_beat),
    .eq_ctrl_valid(eq_ctrl_valid),
    .result_write (evm_valid_q),
    .result_parity(hold_side_q.parity),
    .wait_valid   (wait_valid),
    .wait_first   (wait_out.side.first),
    .wait_parity  (wait_out.side.parity)
);
