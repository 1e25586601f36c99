// ============================================================================
// amr_out_buffer_formal.sv : output-buffer ordering, proof wrapper
// ============================================================================

module amr_out_buffer_formal
  import amr_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       in_valid,
    input logic [1:0] in_len,
    input logic       m_axis_tready
);

  localparam int unsigned TAG_W = 4;
  localparam int unsigned LEN_W = 2;

  // ==========================================================================
  // Source: whole symbols of one to three beats, tagged in order
  // ==========================================================================

  logic                        started_q = 1'b0;
  logic      [      TAG_W-1:0] send_tag_q;
  logic      [      LEN_W-1:0] send_left_q;
  logic      [      LEN_W-1:0] send_len_q;
  logic      [      LEN_W-1:0] send_index_q;
  logic                        beat_valid;
  llr_beat_t                   beat;
  logic      [SYM_BEATS_W-1:0] beat_count;
  logic                        beat_first;
  logic      [      LEN_W-1:0] first_len;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
    // A symbol has one to three beats
    assume (in_len != 2'd0);
  end

  assign beat_first = in_valid && send_left_q == '0;
  assign first_len  = in_len;

  always_comb begin
    beat                 = '0;
    beat_valid           = in_valid;
    beat.user.first      = beat_first;
    beat.user.data_index = DATA_IDX_W'(beat_first ? send_tag_q : send_tag_q - TAG_W'(1));
    beat.data[LEN_W-1:0] = beat_first ? '0 : send_index_q;
    beat.last            = beat_first ? first_len == 2'd1 : send_left_q == 2'd1;
    beat_count           = SYM_BEATS_W'(beat_first ? first_len : send_len_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_tag_q   <= '0;
      send_left_q  <= '0;
      send_len_q   <= '0;
      send_index_q <= '0;
    end else if (in_valid) begin
      if (beat_first) begin
        send_tag_q   <= send_tag_q + TAG_W'(1);
        send_len_q   <= first_len;
        send_left_q  <= first_len - 2'd1;
        send_index_q <= 2'd1;
      end else begin
        send_left_q  <= send_left_q - 2'd1;
        send_index_q <= send_index_q + 2'd1;
      end
    end
  end

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                   m_axis_tvalid;
  logic [AXIS_DATA_W-1:0] m_axis_tdata;
  logic [AXIS_USER_W-1:0] m_axis_tuser;
  logic                   m_axis_tlast;
  logic                   delivered;
  logic                   dropped;

  amr_out_buffer u_out_buffer (
      .clk                (clk),
      .rst_n              (rst_n),
      .soft_rst           (1'b0),
      .dmp_obuf_valid     (beat_valid),
      .dmp_obuf_beat      (beat),
      .dmp_obuf_sym_beats (beat_count),
      .m_axis_tvalid      (m_axis_tvalid),
      .m_axis_tready      (m_axis_tready),
      .m_axis_tdata       (m_axis_tdata),
      .m_axis_tuser       (m_axis_tuser),
      .m_axis_tlast       (m_axis_tlast),
      .obuf_regs_delivered(delivered),
      .obuf_regs_dropped  (dropped)
  );

  // ==========================================================================
  // Sink: order, framing and lengths
  // ==========================================================================

  axis_user_t                   out_user;
  logic                         out_hs;
  logic       [      TAG_W-1:0] out_tag;
  logic       [      LEN_W-1:0] length_of   [1 << TAG_W];
  logic                         in_pkt_q;
  logic       [      TAG_W-1:0] last_tag_q;
  logic       [      LEN_W-1:0] out_index_q;
  logic                         hold_q;
  logic       [AXIS_USER_W-1:0] hold_user_q;
  logic                         hold_last_q;
  logic       [      LEN_W-1:0] hold_data_q;

  assign out_user = axis_user_t'(m_axis_tuser);
  assign out_hs   = m_axis_tvalid && m_axis_tready;
  assign out_tag  = TAG_W'(out_user.data_index);

  always_ff @(posedge clk) begin
    if (in_valid && beat_first) length_of[send_tag_q] <= first_len;
  end

  // Tags of the symbols the buffer accepted, oldest first
  logic             accept;
  logic [TAG_W-1:0] accepted_q       [16];
  logic [      4:0] accepted_count_q;
  logic             pop_accepted;

  assign accept       = u_out_buffer.in_accept;
  assign pop_accepted = out_hs && out_user.first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_count_q <= '0;
    end else begin
      for (int unsigned i = 0; i < 16; i++) begin
        logic [4:0] slot_index;
        slot_index = 5'(i) + (pop_accepted ? 5'd1 : 5'd0);
        if (slot_index < 5'd16) accepted_q[i] <= accepted_q[slot_index[3:0]];
      end
      if (accept) begin
        accepted_q[4'(accepted_count_q-(pop_accepted?5'd1 : 5'd0))] <= send_tag_q;
      end
      accepted_count_q <= accepted_count_q + (accept ? 5'd1 : 5'd0) - (pop_accepted ? 5'd1 : 5'd0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_pkt_q    <= 1'b0;
      last_tag_q  <= '0;
      out_index_q <= '0;
      hold_q      <= 1'b0;
    end else begin
      hold_q      <= m_axis_tvalid && !m_axis_tready;
      hold_user_q <= m_axis_tuser;
      hold_last_q <= m_axis_tlast;
      hold_data_q <= m_axis_tdata[LEN_W-1:0];
      if (out_hs) begin
        in_pkt_q    <= !m_axis_tlast;
        out_index_q <= m_axis_tlast ? '0 : out_index_q + 2'd1;
        if (out_user.first) begin
          last_tag_q <= out_tag;
        end
      end
    end
  end

  always_comb begin
    if (rst_n && started_q) begin
      // A packet starts with its first beat and holds one symbol's beats in
      // order, closed by TLAST on its own last beat
      if (out_hs) begin
        assert (out_user.first == !in_pkt_q);
        // Exactly the accepted symbols leave, oldest first
        assert (!out_user.first || (accepted_count_q != '0 && out_tag == accepted_q[0]));
        assert (!in_pkt_q || out_tag == last_tag_q);
        assert (m_axis_tdata[LEN_W-1:0] == out_index_q);
        assert (m_axis_tlast == (out_index_q + 2'd1 == length_of[out_tag]));
      end
      // Four slots, eight queued beats and the output register
      assert (accepted_count_q <= 5'd13);
      // TVALID and the beat stay until the handshake
      if (hold_q) begin
        assert (m_axis_tvalid);
        assert (m_axis_tuser == hold_user_q && m_axis_tlast == hold_last_q);
        assert (m_axis_tdata[LEN_W-1:0] == hold_data_q);
      end
    end
  end

endmodule
