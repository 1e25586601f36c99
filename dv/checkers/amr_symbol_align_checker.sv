// ============================================================================
// amr_symbol_align_checker.sv : window framing assertions for amr_symbol_align
// ============================================================================

module amr_symbol_align_checker
  import amr_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      align_fft_valid,
    input win_beat_t align_fft_beat
);

  localparam int unsigned COUNT_W = $clog2(WIN_CYCLES);

  // Beats of the open window seen so far
  logic                     open_q;
  logic       [COUNT_W-1:0] count_q;
  slot_desc_t               desc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q  <= 1'b0;
      count_q <= '0;
      desc_q  <= '0;
    end else if (align_fft_valid) begin
      open_q  <= !align_fft_beat.last;
      count_q <= align_fft_beat.last ? '0 : count_q + 1'b1;
      if (align_fft_beat.first) begin
        desc_q <= align_fft_beat.desc;
      end
    end
  end

  a_first_when_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    align_fft_valid |-> align_fft_beat.first == !open_q)
  else $error("amr_symbol_align: first beat does not follow a closed window");

  a_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    align_fft_valid |-> align_fft_beat.last == (count_q == COUNT_W'(WIN_CYCLES - 1)))
  else $error("amr_symbol_align: window is not %0d beats", WIN_CYCLES);

  a_flag_on_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    align_fft_valid && align_fft_beat.flagged |-> align_fft_beat.last)
  else $error("amr_symbol_align: flagged outside the last beat");

  a_desc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    align_fft_valid && open_q |-> align_fft_beat.desc == desc_q)
  else $error("amr_symbol_align: descriptor changed inside a window");

  a_window_type :
  assert property (@(posedge clk) disable iff (!rst_n)
    align_fft_valid && align_fft_beat.first |->
      align_fft_beat.desc.slot_type inside {SLOT_PAIR, SLOT_PAIR2, SLOT_CE, SLOT_HDR, SLOT_DATA})
  else $error("amr_symbol_align: window for a slot type that has none");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {align_fft_valid, align_fft_beat.first, align_fft_beat.last, align_fft_beat.flagged}
  ))
  else $error("amr_symbol_align: control output unknown");

endmodule

bind amr_symbol_align amr_symbol_align_checker u_checker (.*);
