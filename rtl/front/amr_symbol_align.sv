// ============================================================================
// amr_symbol_align.sv : prefix removal and FFT windows
// ============================================================================

module amr_symbol_align
  import amr_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       corr_align_valid,
    input  slot_beat_t corr_align_beat,
    output logic       align_fft_valid,
    output win_beat_t  align_fft_beat,
    output logic       align_ctrl_sym_dropped
);

  localparam int unsigned PREFIX_W = $clog2(PAIR_CP_CYCLES);
  localparam int unsigned COUNT_W = $clog2(WIN_CYCLES);

  // ==========================================================================
  // Slot starts
  // ==========================================================================

  slot_type_e in_type;
  logic       in_start;
  logic       in_opens;
  logic       in_flag;
  logic       in_short;

  assign in_type = corr_align_beat.desc.slot_type;

  // PAIR2 starts fall inside T1 and never touch the windowing.
  assign in_start = corr_align_valid && corr_align_beat.slot_start && in_type != SLOT_PAIR2;
  assign in_opens = in_type == SLOT_PAIR || in_type == SLOT_CE || in_type == SLOT_HDR ||
      in_type == SLOT_DATA;
  assign in_flag = (|corr_align_beat.beat.sat) || (|corr_align_beat.beat.unc);
  assign in_short = corr_align_beat.desc.prefix_short;

  // ==========================================================================
  // Prefix count
  // ==========================================================================

  logic                      prefix_active_q;
  logic       [PREFIX_W-1:0] prefix_count_q;
  logic                      prefix_pair_q;
  logic                      prefix_short_q;
  slot_desc_t                prefix_desc_q;
  logic                      prefix_last;
  logic                      prefix_done;

  // A short prefix, marked one beat late, ends one count early.
  assign prefix_last = prefix_count_q == PREFIX_W'(prefix_short_q);
  assign prefix_done = corr_align_valid && prefix_active_q && prefix_last && !in_start;

  // A new slot start replaces a slot still in its prefix.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefix_active_q <= 1'b0;
      prefix_count_q  <= '0;
      prefix_pair_q   <= 1'b0;
      prefix_short_q  <= 1'b0;
      prefix_desc_q   <= '0;
    end else if (corr_align_valid) begin
      if (in_start) begin
        prefix_active_q <= in_opens;
        prefix_count_q  <= in_type == SLOT_PAIR ? PREFIX_W'(PAIR_CP_CYCLES - 1) :
                                                  PREFIX_W'(CP_CYCLES - 1);
        prefix_pair_q <= in_type == SLOT_PAIR;
        prefix_short_q <= in_short;
        prefix_desc_q <= corr_align_beat.desc;
      end else if (prefix_active_q) begin
        if (prefix_last) begin
          prefix_active_q <= 1'b0;
        end else begin
          prefix_count_q <= prefix_count_q - PREFIX_W'(1'b1);
        end
      end
    end
  end

  // ==========================================================================
  // Window
  // ==========================================================================

  logic                     win_active_q;
  logic       [COUNT_W-1:0] win_count_q;
  logic                     win_second_q;
  logic                     win_flag_q;
  slot_desc_t               win_desc_q;

  logic                     emit;
  logic       [COUNT_W-1:0] cur_count;
  logic                     cur_second;
  logic                     cur_flag;
  slot_desc_t               cur_desc;
  slot_desc_t               second_desc;
  logic                     retime;
  logic                     beat_flag;
  logic                     first_beat;
  logic                     last_beat;

  // A prefix that ends while a window is still running loses its window,
  // because the transform takes one window at a time and never a short one.
  assign emit       = corr_align_valid && (win_active_q || prefix_done);
  assign cur_count  = win_active_q ? win_count_q : '0;
  assign cur_second = win_active_q ? win_second_q : prefix_pair_q;
  assign cur_flag   = win_active_q ? win_flag_q : 1'b0;
  assign cur_desc   = win_active_q ? win_desc_q : prefix_desc_q;

  // A slot start inside an open window means the timing moved under it, so
  // the window runs to its end and is flagged, and a pending T2 is dropped.
  assign retime     = in_start && win_active_q;
  assign beat_flag  = in_flag || retime;
  assign first_beat = cur_count == '0;
  assign last_beat  = cur_count == COUNT_W'(WIN_CYCLES - 1);

  always_comb begin
    second_desc           = cur_desc;
    second_desc.slot_type = SLOT_PAIR2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_active_q <= 1'b0;
      win_count_q  <= '0;
      win_second_q <= 1'b0;
      win_flag_q   <= 1'b0;
      win_desc_q   <= '0;
    end else if (emit) begin
      if (!last_beat) begin
        win_active_q <= 1'b1;
        win_count_q  <= cur_count + COUNT_W'(1'b1);
        win_second_q <= cur_second && !retime;
        win_flag_q   <= cur_flag || beat_flag;
        win_desc_q   <= cur_desc;
      end else if (cur_second && !retime) begin
        win_active_q <= 1'b1;
        win_count_q  <= '0;
        win_second_q <= 1'b0;
        win_flag_q   <= 1'b0;
        win_desc_q   <= second_desc;
      end else begin
        win_active_q <= 1'b0;
        win_second_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Lost data symbols
  // ==========================================================================

  // A DATA slot gives no window when a later slot start replaces it in its
  // prefix, or when its prefix ends inside an earlier window.
  logic lost_replaced;
  logic lost_blocked;

  assign lost_replaced = in_start && prefix_active_q && !prefix_last;
  assign lost_blocked  = corr_align_valid && prefix_active_q && prefix_last
                       && (in_start || win_active_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_ctrl_sym_dropped <= 1'b0;
    end else begin
      align_ctrl_sym_dropped <= (lost_replaced || lost_blocked)
                              && prefix_desc_q.slot_type == SLOT_DATA;
    end
  end

  // ==========================================================================
  // Output
  // ==========================================================================

  cplx_t      [LANES-1:0] out_sample_q;
  logic                   out_first_q;
  logic                   out_last_q;
  logic                   out_flagged_q;
  slot_desc_t             out_desc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_fft_valid <= 1'b0;
      out_first_q     <= 1'b0;
      out_last_q      <= 1'b0;
      out_flagged_q   <= 1'b0;
      out_desc_q      <= '0;
    end else begin
      align_fft_valid <= emit;
      out_first_q     <= emit && first_beat;
      out_last_q      <= emit && last_beat;
      out_flagged_q   <= emit && last_beat && (cur_flag || beat_flag);
      if (emit) begin
        out_desc_q <= cur_desc;
      end
    end
  end

  always_ff @(posedge clk) begin
    out_sample_q <= corr_align_beat.beat.sample;
  end

  always_comb begin
    align_fft_beat         = '0;
    align_fft_beat.sample  = out_sample_q;
    align_fft_beat.first   = out_first_q;
    align_fft_beat.last    = out_last_q;
    align_fft_beat.flagged = out_flagged_q;
    align_fft_beat.desc    = out_desc_q;
  end

endmodule
