// ============================================================================
// amr_fft.sv : data-path FFT with active-tone output buffer
// ============================================================================

module amr_fft
  import amr_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       align_fft_valid,
    input  win_beat_t  align_fft_beat,
    output logic       fft_ch_valid,
    output tone_beat_t fft_ch_beat,
    output logic       fft_regs_overflow,
    output logic       fft_ctrl_sym_dropped,
    output logic       fft_ctrl_win_dropped,
    output slot_desc_t fft_ctrl_drop_desc
);

  localparam int unsigned INFO_DEPTH = 2;

  typedef struct packed {
    slot_desc_t desc;
    logic       flagged;
  } info_t;

  logic                                                core_valid;
  logic                                                core_first;
  logic                                                core_last;
  cplx_wide_t [               LANES-1:0]               core_bin;
  logic       [               LANES-1:0][FFT_LOG2-1:0] core_k;
  logic                                                core_overflow;

  slot_desc_t                                          desc_q;
  info_t                                               info_in;
  info_t                                               info_out;
  logic                                                info_push;
  logic                                                info_pop;
  logic                                                info_full;
  logic                                                info_empty;
  logic       [$clog2(INFO_DEPTH+1)-1:0]               info_count;
  logic                                                info_status_unused;

  // ==========================================================================
  // Transform
  // ==========================================================================

  amr_fft_core u_core (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (1'b0),
      .in_valid    (align_fft_valid),
      .in_first    (align_fft_beat.first),
      .in_sample   (align_fft_beat.sample),
      .out_valid   (core_valid),
      .out_first   (core_first),
      .out_last    (core_last),
      .out_bin     (core_bin),
      .out_k       (core_k),
      .out_overflow(core_overflow)
  );

  // ==========================================================================
  // Symbol information
  // ==========================================================================

  // The descriptor comes with the first beat and the flagged bit with the
  // last, so the entry is pushed at the last beat.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_q <= '0;
    end else if (align_fft_valid && align_fft_beat.first) begin
      desc_q <= align_fft_beat.desc;
    end
  end

  assign info_push       = align_fft_valid && align_fft_beat.last;
  assign info_in.desc    = align_fft_beat.first ? align_fft_beat.desc : desc_q;
  assign info_in.flagged = align_fft_beat.flagged;

  amr_fifo #(
      .WIDTH($bits(info_t)),
      .DEPTH(INFO_DEPTH)
  ) u_info_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (info_push),
      .wdata(info_in),
      .full (info_full),
      .pop  (info_pop),
      .rdata(info_out),
      .empty(info_empty),
      .count(info_count)
  );

  // Windows start at least 256 cycles apart, so the queue never holds more
  // than one entry.
  assign info_status_unused = info_full || info_empty || (|info_count);

  // ==========================================================================
  // Output buffer
  // ==========================================================================

  amr_fft_obuf u_obuf (
      .clk             (clk),
      .rst_n           (rst_n),
      .core_valid      (core_valid),
      .core_first      (core_first),
      .core_last       (core_last),
      .core_bin        (core_bin),
      .core_k          (core_k),
      .core_overflow   (core_overflow),
      .info_desc       (info_out.desc),
      .info_flagged    (info_out.flagged),
      .info_pop        (info_pop),
      .out_valid       (fft_ch_valid),
      .out_beat        (fft_ch_beat),
      .out_overflow    (fft_regs_overflow),
      .out_data_dropped(fft_ctrl_sym_dropped),
      .out_win_dropped (fft_ctrl_win_dropped),
      .out_drop_desc   (fft_ctrl_drop_desc)
  );

endmodule
