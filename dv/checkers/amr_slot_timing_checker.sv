// ============================================================================
// amr_slot_timing_checker.sv : slot starts, windows and equalizer status log
// ============================================================================

module amr_slot_timing_checker
  import amr_pkg::*;
  import amr_tb_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         ctrl_dly_slot_start,
    input logic       [    CYCLE_W-1:0] ctrl_dly_slot_cycle,
    input logic       [     LANE_W-1:0] ctrl_dly_phase,
    input slot_desc_t                   ctrl_dly_desc,
    input logic                         align_fft_valid,
    input win_beat_t                    align_fft_beat,
    input logic                         eq_ctrl_valid,
    input eq_status_t                   eq_ctrl_status,
    input logic                         m_axis_tvalid,
    input logic                         m_axis_tready,
    input logic       [AXIS_DATA_W-1:0] m_axis_tdata,
    input logic       [AXIS_USER_W-1:0] m_axis_tuser,
    input logic                         m_axis_tlast
);

  longint cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Input-side slot starts
  always @(posedge clk) begin
    if (rst_n === 1'b1 && ctrl_dly_slot_start === 1'b1) begin
      amr_tb_slot_mark mark;
      mark.cycle        = cycle;
      mark.stamp        = ctrl_dly_slot_cycle;
      mark.phase        = ctrl_dly_phase;
      mark.sf_seq       = ctrl_dly_desc.sf_seq;
      mark.slot_type    = ctrl_dly_desc.slot_type;
      mark.midamble     = ctrl_dly_desc.midamble;
      mark.data_index   = ctrl_dly_desc.data_index;
      mark.slot_num     = ctrl_dly_desc.slot_num;
      mark.win_offset   = ctrl_dly_desc.win_offset;
      mark.epoch        = ctrl_dly_desc.epoch;
      mark.prefix_short = ctrl_dly_desc.prefix_short;
      mark.lock_first   = ctrl_dly_desc.lock_first;
      mark.erase        = ctrl_dly_desc.erase;
      amr_tb_timing_log::marks.push_back(mark);
    end
  end

  // FFT windows, flagged bit from the last beat
  always @(posedge clk) begin
    if (rst_n === 1'b1 && align_fft_valid === 1'b1) begin
      if (align_fft_beat.first) begin
        amr_tb_window_mark window;
        window.cycle      = cycle;
        window.sf_seq     = align_fft_beat.desc.sf_seq;
        window.slot_type  = align_fft_beat.desc.slot_type;
        window.data_index = align_fft_beat.desc.data_index;
        window.win_offset = align_fft_beat.desc.win_offset;
        window.flagged    = 1'b0;
        amr_tb_timing_log::windows.push_back(window);
      end
      if (align_fft_beat.last && align_fft_beat.flagged && amr_tb_timing_log::windows.size() > 0)
        amr_tb_timing_log::windows[$].flagged = 1'b1;
    end
  end

  // Equalizer status per header and data symbol
  always @(posedge clk) begin
    if (rst_n === 1'b1 && eq_ctrl_valid === 1'b1) begin
      amr_tb_eq_mark status;
      status.cycle      = cycle;
      status.sf_seq     = eq_ctrl_status.desc.sf_seq;
      status.slot_type  = eq_ctrl_status.desc.slot_type;
      status.data_index = eq_ctrl_status.desc.data_index;
      status.evm        = eq_ctrl_status.evm;
      status.evm_erase  = eq_ctrl_status.evm_erase;
      status.slip       = eq_ctrl_status.slip;
      status.slope      = eq_ctrl_status.slope;
      amr_tb_timing_log::eq.push_back(status);
    end
  end

  // Delivered packets, kept only when a test asks for them
  amr_tb_llr_packet open_packet;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) open_packet = null;
    else if (amr_tb_timing_log::keep_packets && m_axis_tvalid === 1'b1 &&
             m_axis_tready === 1'b1) begin
      axis_user_t user;
      user = m_axis_tuser;
      if (user.first || open_packet == null) begin
        open_packet              = new();
        open_packet.cycle        = cycle;
        open_packet.sf_seq       = user.sf_seq;
        open_packet.data_index   = user.data_index;
        open_packet.modulation   = user.modulation;
        open_packet.sym_erased   = user.sym_erased;
        open_packet.est_rejected = user.est_rejected;
        open_packet.truncated    = 1'b0;
      end
      open_packet.truncated |= user.truncated;
      for (int i = 0; i < LLRS_PER_BEAT; i++) begin
        logic signed [LLR_W-1:0] value;
        value = m_axis_tdata[i*LLR_W+:LLR_W];
        open_packet.llr.push_back(user.erase[i] ? amr_tb_llr_packet::ERASED : int'(value));
      end
      if (m_axis_tlast === 1'b1) begin
        amr_tb_timing_log::packets.push_back(open_packet);
        open_packet = null;
      end
    end
  end

endmodule

bind amr_ofdm_rx amr_slot_timing_checker u_amr_slot_timing_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctrl_dly_slot_start(ctrl_dly_slot_start),
    .ctrl_dly_slot_cycle(ctrl_dly_slot_cycle),
    .ctrl_dly_phase     (ctrl_dly_phase),
    .ctrl_dly_desc      (ctrl_dly_desc),
    .align_fft_valid    (align_fft_valid),
    .align_fft_beat     (align_fft_beat),
    .eq_ctrl_valid      (eq_ctrl_valid),
    .eq_ctrl_status     (eq_ctrl_status),
    .m_axis_tvalid      (m_axis_tvalid),
    .m_axis_tready      (m_axis_tready),
    .m_axis_tdata       (m_axis_tdata),
    .m_axis_tuser       (m_axis_tuser),
    .m_axis_tlast       (m_axis_tlast)
);
