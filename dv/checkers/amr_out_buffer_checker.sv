// ============================================================================
// amr_out_buffer_checker.sv : AXI4-Stream and buffer invariants
// ============================================================================

module amr_out_buffer_checker
  import amr_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        soft_rst,
    input logic                        dmp_obuf_valid,
    input llr_beat_t                   dmp_obuf_beat,
    input logic      [SYM_BEATS_W-1:0] dmp_obuf_sym_beats,
    input logic                        m_axis_tvalid,
    input logic                        m_axis_tready,
    input logic      [AXIS_DATA_W-1:0] m_axis_tdata,
    input logic      [AXIS_USER_W-1:0] m_axis_tuser,
    input logic                        m_axis_tlast,
    input logic                        pkt_open,
    input logic      [            2:0] used
);

  axis_user_t user;
  assign user = m_axis_tuser;

  // ==========================================================================
  // AXI4-Stream rules
  // ==========================================================================

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid);

  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ) && $stable(
      m_axis_tlast
  ));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> !$isunknown(
      {m_axis_tdata, m_axis_tuser, m_axis_tlast}
  ));

  a_valid_known :
  assert property (@(posedge clk) !$isunknown(m_axis_tvalid));

  a_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid);

  // ==========================================================================
  // Packet framing
  // ==========================================================================

  logic open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      open_q <= !m_axis_tlast;
    end
  end

  a_first_opens :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> user.first == !open_q);

  a_truncated_erased :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && user.truncated |-> user.erase == '1 && m_axis_tdata == '0);

  a_erased_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && user.sym_erased |-> user.erase == '1);

  // Nothing new leaves while the soft reset is held
  a_soft_reset_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) soft_rst && !pkt_open |-> !m_axis_tvalid);

  // ==========================================================================
  // Buffer state
  // ==========================================================================

  a_used_bound :
  assert property (@(posedge clk) disable iff (!rst_n) used <= 3'd4);

  a_no_marker_mid_symbol :
  assert property (@(posedge clk) disable iff (!rst_n)
      dmp_obuf_valid && dmp_obuf_beat.user.first && dmp_obuf_sym_beats == '0 |-> dmp_obuf_beat.last);

  c_full_drop :
  cover property (@(posedge clk) disable iff (!rst_n)
      dmp_obuf_valid && dmp_obuf_beat.user.first && used == 3'd4);

  c_truncation :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && user.truncated && m_axis_tlast);

endmodule

bind amr_out_buffer amr_out_buffer_checker u_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .soft_rst          (soft_rst),
    .dmp_obuf_valid    (dmp_obuf_valid),
    .dmp_obuf_beat     (dmp_obuf_beat),
    .dmp_obuf_sym_beats(dmp_obuf_sym_beats),
    .m_axis_tvalid     (m_axis_tvalid),
    .m_axis_tready     (m_axis_tready),
    .m_axis_tdata      (m_axis_tdata),
    .m_axis_tuser      (m_axis_tuser),
    .m_axis_tlast      (m_axis_tlast),
    .pkt_open          (pkt_open_q),
    .used              (used_q)
);
