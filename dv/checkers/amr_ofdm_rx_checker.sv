// ============================================================================
// amr_ofdm_rx_checker.sv : port rules and invariants of the receiver
// ============================================================================

module amr_ofdm_rx_checker
  import amr_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic [      LANES-1:0][ADC_W-1:0] adc_rx_i,
    input logic [      LANES-1:0][ADC_W-1:0] adc_rx_q,
    input logic [      LANES-1:0]            adc_rx_ovr,
    input logic                              rx_radio_gain_req,
    input logic                              rx_radio_gain_down,
    input logic                              radio_rx_gain_ack,
    input logic                              s_apb_psel,
    input logic                              s_apb_penable,
    input logic                              s_apb_pwrite,
    input logic [           11:0]            s_apb_paddr,
    input logic [           31:0]            s_apb_pwdata,
    input logic [            3:0]            s_apb_pstrb,
    input logic [            2:0]            s_apb_pprot,
    input logic [           31:0]            s_apb_prdata,
    input logic                              s_apb_pready,
    input logic                              s_apb_pslverr,
    input logic                              irq,
    input logic                              m_axis_tvalid,
    input logic                              m_axis_tready,
    input logic [AXIS_DATA_W-1:0]            m_axis_tdata,
    input logic [AXIS_USER_W-1:0]            m_axis_tuser,
    input logic                              m_axis_tlast
`ifndef AMR_TB_NETLIST
    ,
    input logic                              ctrl_corr_arm,
    input logic                              est_ctrl_valid
`endif
);

  axis_user_t user;
  assign user = axis_user_t'(m_axis_tuser);

  // ==========================================================================
  // Reset
  // ==========================================================================

  // No transfer is accepted or offered while the block is in reset
  a_reset_no_tvalid :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid);

  a_reset_no_pready :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready);

  a_known_controls :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_axis_tvalid, s_apb_pready, irq, rx_radio_gain_req}
  ));

  // ==========================================================================
  // AXI4-Stream
  // ==========================================================================

  a_axis_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> !$isunknown(
      {m_axis_tdata, m_axis_tuser, m_axis_tlast}
  ));

  a_axis_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ) && $stable(
      m_axis_tlast
  ));

  a_axis_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> user.reserved == '0);

  a_axis_modulation :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> user.modulation <= MOD_QAM1024);

  // ==========================================================================
  // Packets
  // ==========================================================================

  logic       [SYM_BEATS_W-1:0] beat_q;
  logic                         in_packet_q;
  logic                         seen_q;
  logic       [   SF_SEQ_W-1:0] sf_seq_q;
  logic       [ DATA_IDX_W-1:0] data_index_q;
  axis_user_t                   head_q;
  logic                         beat;
  logic       [SYM_BEATS_W-1:0] sym_beats;

  assign beat = m_axis_tvalid && m_axis_tready;

  always_comb begin
    case (user.modulation)
      MOD_BPSK:   sym_beats = SYM_BEATS_W'(23);
      MOD_QPSK:   sym_beats = SYM_BEATS_W'(45);
      MOD_QAM16:  sym_beats = SYM_BEATS_W'(89);
      MOD_QAM64:  sym_beats = SYM_BEATS_W'(133);
      MOD_QAM256: sym_beats = SYM_BEATS_W'(178);
      default:    sym_beats = SYM_BEATS_W'(222);
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
      in_packet_q <= 1'b0;
      seen_q <= 1'b0;
      sf_seq_q <= '0;
      data_index_q <= '0;
      head_q <= '0;
    end else if (beat) begin
      if (m_axis_tlast) begin
        beat_q <= '0;
        in_packet_q <= 1'b0;
      end else begin
        beat_q <= beat_q + 1'b1;
        in_packet_q <= 1'b1;
      end
      if (!in_packet_q) begin
        head_q <= user;
        seen_q <= 1'b1;
        sf_seq_q <= user.sf_seq;
        data_index_q <= user.data_index;
      end
    end
  end

  a_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> user.first == !in_packet_q);

  a_packet_length :
  assert property (@(posedge clk) disable iff (!rst_n)
                   beat |-> m_axis_tlast == (beat_q == sym_beats - 1'b1));

  // Symbol fields hold over a packet, the truncated bit only rises
  a_fields_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axis_tvalid && in_packet_q |-> user.sf_seq == head_q.sf_seq &&
                   user.data_index == head_q.data_index && user.modulation == head_q.modulation &&
                   user.sym_erased == head_q.sym_erased && user.est_rejected == head_q.est_rejected);

  a_truncated_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
                   beat && user.truncated && !m_axis_tlast |=> !m_axis_tvalid || user.truncated);

  // A data symbol leaves once and in order within its superframe
  a_symbol_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axis_tvalid && !in_packet_q && seen_q && user.sf_seq == sf_seq_q |->
                   user.data_index > data_index_q);

  // ==========================================================================
  // Soft bits
  // ==========================================================================

  logic [LLRS_PER_BEAT-1:0] llr_min;
  logic [LLRS_PER_BEAT-1:0] llr_nonzero;

  always_comb begin
    for (int i = 0; i < LLRS_PER_BEAT; i++) begin
      llr_min[i] = m_axis_tdata[LLR_W*i+:LLR_W] == {1'b1, {(LLR_W - 1) {1'b0}}};
      llr_nonzero[i] = m_axis_tdata[LLR_W*i+:LLR_W] != '0;
    end
  end

  a_llr_range :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> llr_min == '0);

  a_erased_zero :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> (user.erase & llr_nonzero) == '0);

  // Flagged input never leaves without its erasure bits
  a_symbol_erased :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axis_tvalid && (user.sym_erased || user.truncated) |-> &user.erase);

  // ==========================================================================
  // APB4 and gain handshake
  // ==========================================================================

  // Wait states are allowed only while the reset synchronizer still holds
  // the register block after rst_n rises
  logic [3:0] since_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset_q <= '0;
    end else if (since_reset_q != '1) begin
      since_reset_q <= since_reset_q + 1'b1;
    end
  end

  a_apb_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_apb_psel && s_apb_penable && !s_apb_pready && since_reset_q > 4'd8 |=> s_apb_pready);

  a_apb_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr |-> s_apb_psel && s_apb_penable && s_apb_pready);

  a_apb_read_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_apb_psel && s_apb_penable && s_apb_pready && !s_apb_pwrite |-> !$isunknown(
      s_apb_prdata
  ));

  a_gain_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rx_radio_gain_req && !radio_rx_gain_ack |=> rx_radio_gain_req && $stable(
      rx_radio_gain_down
  ));

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_stall_mid_packet :
  cover property (@(posedge clk) disable iff (!rst_n) in_packet_q && m_axis_tvalid && !m_axis_tready [* 16]);

  c_truncated :
  cover property (@(posedge clk) disable iff (!rst_n) beat && m_axis_tlast && user.truncated);

  c_erased_symbol :
  cover property (@(posedge clk) disable iff (!rst_n) beat && user.first && user.sym_erased);

  c_rejected_estimate :
  cover property (@(posedge clk) disable iff (!rst_n) beat && user.first && user.est_rejected);

  c_gain_step :
  cover property (@(posedge clk) disable iff (!rst_n) rx_radio_gain_req && radio_rx_gain_ack);

  // The channel estimator takes the noise ratio of an armed set from the
  // estimator's held result, which is still the taken one when the arm
  // follows a cycle later. Both are internal nets, which a netlist lacks.
`ifndef AMR_TB_NETLIST
  a_ratio_held_at_arm :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_corr_arm |-> !est_ctrl_valid);
`endif

endmodule

bind amr_ofdm_rx amr_ofdm_rx_checker u_amr_ofdm_rx_checker (.*);
