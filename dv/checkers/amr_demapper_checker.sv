// ============================================================================
// amr_demapper_checker.sv : demapper stream assertions
// ============================================================================

module amr_demapper_checker
  import amr_pkg::*;
  import amr_ch_guard_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           eq_dmp_valid,
    input eq_beat_t                       eq_dmp_beat,
    input logic                           dmp_obuf_valid,
    input llr_beat_t                      dmp_obuf_beat,
    input logic      [   SYM_BEATS_W-1:0] dmp_obuf_sym_beats,
    input logic                           header_direct,
    input logic                           data_delayed,
    input logic                           pack_emit,
    input logic                           pack_drop,
    input logic                           set_valid,
    input logic                           header_first,
    input centre_t   [       SET_IDS-1:0] centres,
    input logic      [    DC_GUARD_W-1:0] half_width,
    input logic                           data_beat_valid,
    input eq_beat_t                       data_beat,
    input logic      [TONES_PER_BEAT-1:0] lane_erase
);

  // ==========================================================================
  // Input rules
  // ==========================================================================

  // Pilots are consumed by the equalizer
  a_no_pilots :
  assert property (@(posedge clk) disable iff (!rst_n) eq_dmp_valid |-> eq_dmp_beat.pilot == '0);

  // A header beat never meets a delayed data beat
  a_no_header_collision :
  assert property (@(posedge clk) disable iff (!rst_n) !(header_direct && data_delayed));

  // The packer never owes a flush beat when a drop marker leaves
  a_no_pack_collision :
  assert property (@(posedge clk) disable iff (!rst_n) !(pack_emit && pack_drop));

  // ==========================================================================
  // DC guard
  // ==========================================================================

  // The centres change only when a set is armed and the half-width only at
  // a header, so every tone of a data symbol sees one guard
  a_centres_at_arm :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(centres) |-> $past(set_valid));

  a_width_at_header :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      half_width
  ) |-> $past(
      header_first
  ));

  for (genvar l = 0; l < TONES_PER_BEAT; l++) begin : g_guard
    bound_t distance;
    assign distance = bound_t'($signed(data_beat.k[l])) - bound_t'(centres[data_beat.desc.coef_id]);

    a_guard_erased :
    assert property (@(posedge clk) disable iff (!rst_n)
        data_beat_valid && (distance <= bound_t'(half_width)) && (-distance <= bound_t'(half_width))
        |-> lane_erase[l]);
  end

  // ==========================================================================
  // Output rules
  // ==========================================================================

  a_erased_symbol :
  assert property (@(posedge clk) disable iff (!rst_n)
      dmp_obuf_valid && dmp_obuf_beat.user.sym_erased && dmp_obuf_sym_beats != 0 |->
      dmp_obuf_beat.user.erase == '1 && dmp_obuf_beat.data == '0);

  a_known_beat :
  assert property (@(posedge clk) disable iff (!rst_n) dmp_obuf_valid |-> !$isunknown(
      dmp_obuf_beat
  ));

  for (genvar j = 0; j < LLRS_PER_BEAT; j++) begin : g_llr
    a_erased_value :
    assert property (@(posedge clk) disable iff (!rst_n)
        dmp_obuf_valid && dmp_obuf_beat.user.erase[j] |-> dmp_obuf_beat.data[j*LLR_W+:LLR_W] == '0);
    a_no_minus_32 :
    assert property (@(posedge clk) disable iff (!rst_n)
        dmp_obuf_valid |-> dmp_obuf_beat.data[j*LLR_W+:LLR_W] != 6'b100000);
  end

endmodule

bind amr_demapper amr_demapper_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .eq_dmp_valid(eq_dmp_valid),
    .eq_dmp_beat(eq_dmp_beat),
    .dmp_obuf_valid(dmp_obuf_valid),
    .dmp_obuf_beat(dmp_obuf_beat),
    .dmp_obuf_sym_beats(dmp_obuf_sym_beats),
    .header_direct(eq_dmp_valid && in_header),
    .data_delayed(data_valid_q[DATA_DELAY-1]),
    .pack_emit(u_pack.flush_q),
    .pack_drop(u_pack.drop_valid),
    .set_valid(ctrl_dmp_set_valid),
    .header_first(eq_dmp_valid && in_header && eq_dmp_beat.first),
    .centres({centre_table_q[3], centre_table_q[2], centre_table_q[1], centre_table_q[0]}),
    .half_width(half_width_q),
    .data_beat_valid(data_valid_q[DATA_DELAY-1]),
    .data_beat(data_beat_q[DATA_DELAY-1]),
    .lane_erase(side_in.erase)
);
