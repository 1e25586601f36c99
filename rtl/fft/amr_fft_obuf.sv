// ============================================================================
// amr_fft_obuf.sv : active-tone reorder buffer with block floating point
// ============================================================================

module amr_fft_obuf
  import amr_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 core_valid,
    input  logic                                 core_first,
    input  logic                                 core_last,
    input  cplx_wide_t [LANES-1:0]               core_bin,
    input  logic       [LANES-1:0][FFT_LOG2-1:0] core_k,
    input  logic                                 core_overflow,
    input  slot_desc_t                           info_desc,
    input  logic                                 info_flagged,
    output logic                                 info_pop,
    output logic                                 out_valid,
    output tone_beat_t                           out_beat,
    output logic                                 out_overflow,
    output logic                                 out_data_dropped,
    output logic                                 out_win_dropped,
    output slot_desc_t                           out_drop_desc
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned BUFFERS = 2;
  localparam int unsigned BANKS = 8;
  localparam int unsigned BANK_W = 3;
  localparam int unsigned BANK_DEPTH = 141;
  localparam int unsigned ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned WORD_W = 2 * CORE_W;
  localparam int unsigned PILOT_W = $clog2(PILOT_TONES);
  localparam int unsigned BEAT_W = $clog2(TONE_BEATS);
  localparam int unsigned EXP_MAX = 9;
  localparam int unsigned BIN_LOW_W = FFT_LOG2 - LANE_W;
  localparam int unsigned PILOT_SPACING = 20;
  localparam int unsigned PILOT_K_LOWEST = 550;

  // Natural index 1,488 (k = -560) is the first stored word above bin 1,023.
  localparam int unsigned UPPER_ADDR_OFFSET = 115;

  typedef logic [WORD_W-1:0] word_t;

  // ==========================================================================
  // Tone helpers
  // ==========================================================================

  function automatic logic [BANK_W-1:0] bank_of(input logic [FFT_LOG2-1:0] k);
    logic [BANK_W-1:0] block;
    block = BANK_W'(k >> (FFT_LOG2 - BANK_W));
    return BANK_W'(k) + block;
  endfunction

  function automatic logic [ADDR_W-1:0] addr_of(input logic [FFT_LOG2-1:0] k);
    logic [ADDR_W-1:0] row;
    row = k[FFT_LOG2-1:3];
    return k[FFT_LOG2-1] ? ADDR_W'(row - ADDR_W'(UPPER_ADDR_OFFSET)) : row;
  endfunction

  function automatic logic active_of(input logic [FFT_LOG2-1:0] k);
    return (k != '0) && ((k <= FFT_LOG2'(ACTIVE_MAX)) || (k >= FFT_LOG2'(FFT_N - ACTIVE_MAX)));
  endfunction

  // Pilot k from its index
  function automatic logic [FFT_LOG2-1:0] pilot_k(input int unsigned p);
    return FFT_LOG2'(PILOT_SPACING * p + FFT_N - PILOT_K_LOWEST);
  endfunction

  // Indices past the last pilot never occur, and are folded onto entry 0 so
  // that the read stays inside the array.
  function automatic logic [PILOT_W-1:0] pilot_entry(input logic [PILOT_W-1:0] index);
    return (index < PILOT_W'(PILOT_TONES)) ? index : '0;
  endfunction

  // Exponent needed by one value
  function automatic logic [EXP_W-1:0] need_of(input logic [CORE_W-1:0] value);
    logic signed [CORE_W+1:0] wide;
    logic signed [CORE_W+1:0] high;
    logic signed [CORE_W+1:0] low;
    logic signed [CORE_W+1:0] half;
    logic        [ EXP_W-1:0] need;
    wide = (CORE_W + 2)'($signed(value));
    need = EXP_W'(EXP_MAX);
    for (int e = EXP_MAX; e >= 0; e--) begin
      half = (e == 0) ? '0 : (CORE_W + 2)'(1) << (e - 1);
      high = ((CORE_W + 2)'(1) << (TONE_W - 1 + e)) - half - (CORE_W + 2)'(1);
      low  = -((CORE_W + 2)'(1) << (TONE_W - 1 + e)) - half;
      if (wide <= high && wide >= low) begin
        need = EXP_W'(e);
      end
    end
    return need;
  endfunction

  // ==========================================================================
  // Signals
  // ==========================================================================

  // Write side
  logic                                                w1_valid_q;
  logic                                                w1_first_q;
  logic                                                w1_last_q;
  logic                                                w1_overflow_q;
  logic       [     BIN_LOW_W-1:0]                     w1_bin_low_q;
  logic       [         LANES-1:0]                     w1_store_q;
  logic       [         LANES-1:0][        ADDR_W-1:0] w1_addr_q;
  word_t      [         LANES-1:0]                     w1_word_q;
  logic       [         LANES-1:0][         EXP_W-1:0] w1_need_q;
  logic       [         EXP_W-1:0]                     w1_need_max;
  logic       [         EXP_W-1:0]                     exp_run_q;
  logic       [         EXP_W-1:0]                     exp_next;
  logic                                                write_buf_q;

  logic                                                drop_first;
  logic                                                partner_drop;
  logic                                                dropping_q;
  logic                                                pair_dropped_q;
  logic                                                write_keep;
  logic                                                write_last;
  logic                                                drop_pulse_q;
  logic                                                win_drop_pulse_q;
  slot_desc_t                                          drop_desc_q;

  logic       [       BUFFERS-1:0]                     full_q;
  logic       [       BUFFERS-1:0][         EXP_W-1:0] exp_q;
  logic       [       BUFFERS-1:0]                     overflow_q;
  slot_desc_t [       BUFFERS-1:0]                     desc_q;
  logic       [       BUFFERS-1:0]                     flagged_q;
  word_t      [       BUFFERS-1:0][TONES_PER_BEAT-1:0] pilot_read;

  logic       [         BANKS-1:0]                     bank_we;
  logic       [         BANKS-1:0][        ADDR_W-1:0] bank_waddr;
  word_t      [         BANKS-1:0]                     bank_wdata;

  // Read side
  logic                                                busy_q;
  logic                                                read_buf_q;
  sym_info_t                                           info_q;
  logic                                                start;
  logic                                                next_buf;
  logic                                                issue;
  logic                                                issue_last;
  logic                                                issue_first;
  logic                                                last_beat;
  logic                                                finish_q;
  sym_info_t                                           start_info;

  logic       [TONES_PER_BEAT-1:0][    TONE_IDX_W-1:0] tone_k;
  logic       [TONES_PER_BEAT-1:0]                     tone_pilot;
  logic       [TONES_PER_BEAT-1:0][       PILOT_W-1:0] tone_pilot_index;

  logic                                                r1_valid_q;
  logic                                                r1_first_q;
  logic                                                r1_last_q;
  logic                                                r1_buf_q;
  sym_info_t                                           r1_info_q;
  logic       [TONES_PER_BEAT-1:0][    TONE_IDX_W-1:0] r1_k_q;
  logic       [TONES_PER_BEAT-1:0]                     r1_pilot_q;
  logic       [TONES_PER_BEAT-1:0][       PILOT_W-1:0] r1_pilot_index_q;

  logic       [         BANKS-1:0]                     bank_re;
  logic       [         BANKS-1:0][        ADDR_W-1:0] bank_raddr;
  word_t      [       BUFFERS-1:0][         BANKS-1:0] bank_rdata;

  logic                                                r2_valid_q;
  logic                                                r2_first_q;
  logic                                                r2_last_q;
  logic                                                r2_buf_q;
  sym_info_t                                           r2_info_q;
  logic       [TONES_PER_BEAT-1:0][    TONE_IDX_W-1:0] r2_k_q;
  logic       [TONES_PER_BEAT-1:0]                     r2_pilot_q;
  word_t      [TONES_PER_BEAT-1:0]                     r2_pilot_word_q;

  logic                                                r3_valid_q;
  logic                                                r3_first_q;
  logic                                                r3_last_q;
  sym_info_t                                           r3_info_q;
  logic       [TONES_PER_BEAT-1:0][    TONE_IDX_W-1:0] r3_k_q;
  logic       [TONES_PER_BEAT-1:0]                     r3_pilot_q;
  word_t      [TONES_PER_BEAT-1:0]                     r3_word_q;

  logic                                                r4_valid_q;
  logic                                                r4_first_q;
  logic                                                r4_last_q;
  sym_info_t                                           r4_info_q;
  logic       [TONES_PER_BEAT-1:0][    TONE_IDX_W-1:0] r4_k_q;
  logic       [TONES_PER_BEAT-1:0]                     r4_pilot_q;
  logic       [          CORE_W:0]                     round_half;
  logic       [TONES_PER_BEAT-1:0][          CORE_W:0] r4_re_q;
  logic       [TONES_PER_BEAT-1:0][          CORE_W:0] r4_im_q;

  logic                                                out_valid_q;
  logic                                                out_first_q;
  logic                                                out_last_q;
  sym_info_t                                           out_info_q;
  cplx_t      [TONES_PER_BEAT-1:0]                     out_tone_q;
  logic       [TONES_PER_BEAT-1:0][    TONE_IDX_W-1:0] out_k_q;
  logic       [TONES_PER_BEAT-1:0]                     out_pilot_q;
  logic                                                overflow_pulse_q;

  // ==========================================================================
  // Write stage 1: tone attributes and exponent need
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w1_valid_q <= 1'b0;
      w1_first_q <= 1'b0;
      w1_last_q  <= 1'b0;
    end else begin
      w1_valid_q <= core_valid;
      w1_first_q <= core_valid && core_first;
      w1_last_q  <= core_valid && core_last;
    end
  end

  always_ff @(posedge clk) begin
    if (core_valid) begin
      w1_overflow_q <= core_overflow;
      w1_bin_low_q  <= core_k[0][BIN_LOW_W-1:0];
      for (int l = 0; l < LANES; l++) begin
        w1_store_q[l] <= active_of(core_k[l]);
        w1_addr_q[l]  <= addr_of(core_k[l]);
        w1_word_q[l]  <= {core_bin[l].re, core_bin[l].im};
        if (!active_of(core_k[l])) begin
          w1_need_q[l] <= '0;
        end else if (need_of(core_bin[l].re) > need_of(core_bin[l].im)) begin
          w1_need_q[l] <= need_of(core_bin[l].re);
        end else begin
          w1_need_q[l] <= need_of(core_bin[l].im);
        end
      end
    end
  end

  // ==========================================================================
  // Overwrite guard
  // ==========================================================================

  // A result whose buffer still holds an unread symbol is dropped whole, so
  // that a schedule that breaks the window spacing rule never corrupts the
  // symbol being read. The decision is taken on the first beat and held.
  // A T2 result whose T1 was dropped goes too, because a pair is only used
  // whole, and the T2 window always directly follows its T1.
  assign partner_drop = pair_dropped_q && info_desc.slot_type == SLOT_PAIR2;
  assign drop_first   = w1_first_q && (full_q[write_buf_q] || partner_drop);
  assign write_keep   = w1_valid_q && (w1_first_q ? !drop_first : !dropping_q);
  assign write_last   = w1_last_q && write_keep;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropping_q       <= 1'b0;
      pair_dropped_q   <= 1'b0;
      drop_pulse_q     <= 1'b0;
      win_drop_pulse_q <= 1'b0;
    end else begin
      drop_pulse_q     <= drop_first && info_desc.slot_type == SLOT_DATA;
      win_drop_pulse_q <= drop_first;
      if (w1_first_q) begin
        dropping_q     <= drop_first;
        pair_dropped_q <= drop_first && info_desc.slot_type == SLOT_PAIR;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (drop_first) begin
      drop_desc_q <= info_desc;
    end
  end

  // The entry of a window is queued at its last input beat, 32 cycles before
  // its first result, so the head of the queue always belongs to the result
  // that starts.
  assign info_pop = w1_first_q;

  always_ff @(posedge clk) begin
    if (w1_first_q && !drop_first) begin
      desc_q[write_buf_q]    <= info_desc;
      flagged_q[write_buf_q] <= info_flagged;
    end
  end

  // ==========================================================================
  // Write stage 2: banks, pilots and block exponent
  // ==========================================================================

  // Lane to bank rotation
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic [BANK_W-1:0] lane;
      lane          = BANK_W'(b) - w1_bin_low_q[BANK_W-1:0];
      bank_we[b]    = write_keep && w1_store_q[lane];
      bank_waddr[b] = w1_addr_q[lane];
      bank_wdata[b] = w1_word_q[lane];
    end
  end

  always_comb begin
    w1_need_max = '0;
    for (int l = 0; l < LANES; l++) begin
      if (w1_need_q[l] > w1_need_max) begin
        w1_need_max = w1_need_q[l];
      end
    end
  end

  assign exp_next = (!w1_first_q && exp_run_q > w1_need_max) ? exp_run_q : w1_need_max;

  // Each buffer keeps its own pilot array to stay below the macro threshold.
  for (genvar i = 0; i < BUFFERS; i++) begin : g_pilots
    word_t pilot_q[PILOT_TONES];

    always_ff @(posedge clk) begin
      for (int p = 0; p < PILOT_TONES; p++) begin
        if (write_keep && write_buf_q == 1'(i) && w1_bin_low_q == pilot_k(p) [BIN_LOW_W-1:0]) begin
          pilot_q[p] <= w1_word_q[pilot_k(p) [FFT_LOG2-1-:LANE_W]];
        end
      end
    end

    always_comb begin
      for (int t = 0; t < TONES_PER_BEAT; t++) begin
        pilot_read[i][t] = pilot_q[pilot_entry(r1_pilot_index_q[t])];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_run_q        <= '0;
      write_buf_q      <= 1'b0;
      exp_q            <= '0;
      overflow_q       <= '0;
      overflow_pulse_q <= 1'b0;
    end else begin
      overflow_pulse_q <= write_last && w1_overflow_q;
      if (w1_valid_q) begin
        exp_run_q <= exp_next;
      end
      if (write_last) begin
        exp_q[write_buf_q]      <= exp_next;
        overflow_q[write_buf_q] <= w1_overflow_q;
        write_buf_q             <= !write_buf_q;
      end
    end
  end

  // ==========================================================================
  // Buffer state
  // ==========================================================================

  // Full from last write to last read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q <= '0;
    end else begin
      for (int i = 0; i < BUFFERS; i++) begin
        if (write_last && write_buf_q == 1'(i)) begin
          full_q[i] <= 1'b1;
        end else if (finish_q && r1_buf_q == 1'(i)) begin
          full_q[i] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Memories
  // ==========================================================================

  // The guard keeps a buffer from being written while it is read.
  for (genvar i = 0; i < BUFFERS; i++) begin : g_buffer
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic              write;
      logic              read;
      logic [ADDR_W-1:0] addr;

      assign write = bank_we[b] && (write_buf_q == 1'(i));
      assign read  = bank_re[b] && (r1_buf_q == 1'(i));
      assign addr  = write ? bank_waddr[b] : bank_raddr[b];

      amr_ram_sp #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(WORD_W)
      ) u_ram (
          .clk  (clk),
          .en   (write || read),
          .we   (write),
          .addr (addr),
          .wdata(bank_wdata[b]),
          .rdata(bank_rdata[i][b])
      );
    end
  end

  // ==========================================================================
  // Read issue
  // ==========================================================================

  assign start_info.desc     = desc_q[next_buf];
  assign start_info.exponent = exp_q[next_buf];
  assign start_info.overflow = overflow_q[next_buf];
  assign start_info.flagged  = flagged_q[next_buf];

  // The beat counter and pointers describe the beat issued in this cycle,
  // and a symbol that starts now issues its first beat in the next one.
  assign issue_last          = busy_q && last_beat;
  assign next_buf            = read_buf_q ^ issue_last;
  assign start               = (!busy_q || issue_last) && full_q[next_buf];
  assign issue               = busy_q;

  amr_fft_order #(
      .BEAT_W (BEAT_W),
      .PILOT_W(PILOT_W)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .start_pilots_first(start_info.desc.slot_type == SLOT_HDR
                          || start_info.desc.slot_type == SLOT_DATA),
      .step(busy_q && !last_beat),
      .last_beat(last_beat),
      .first_beat(issue_first),
      .tone_k(tone_k),
      .tone_pilot(tone_pilot),
      .tone_pilot_index(tone_pilot_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q     <= 1'b0;
      read_buf_q <= 1'b0;
      info_q     <= '0;
    end else if (start) begin
      busy_q     <= 1'b1;
      read_buf_q <= next_buf;
      info_q     <= start_info;
    end else if (issue_last) begin
      busy_q     <= 1'b0;
      read_buf_q <= !read_buf_q;
    end
  end

  // ==========================================================================
  // Read stage 1: bank addresses
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_q <= 1'b0;
      r1_first_q <= 1'b0;
      r1_last_q  <= 1'b0;
      finish_q   <= 1'b0;
      r1_buf_q   <= 1'b0;
    end else begin
      r1_valid_q <= issue;
      r1_first_q <= issue && issue_first;
      r1_last_q  <= issue_last;
      finish_q   <= issue_last;
      if (issue) begin
        r1_buf_q <= read_buf_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      r1_info_q        <= info_q;
      r1_k_q           <= tone_k;
      r1_pilot_q       <= tone_pilot;
      r1_pilot_index_q <= tone_pilot_index;
    end
  end

  // One tone per bank
  always_comb begin
    bank_re    = '0;
    bank_raddr = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int i = 0; i < TONES_PER_BEAT; i++) begin
        if (r1_valid_q && !r1_pilot_q[i] && bank_of(r1_k_q[i]) == BANK_W'(b)) begin
          bank_re[b]    = 1'b1;
          bank_raddr[b] = bank_raddr[b] | addr_of(r1_k_q[i]);
        end
      end
    end
  end

  // ==========================================================================
  // Read stage 2: pilot registers
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r2_valid_q <= 1'b0;
      r2_first_q <= 1'b0;
      r2_last_q  <= 1'b0;
    end else begin
      r2_valid_q <= r1_valid_q;
      r2_first_q <= r1_first_q;
      r2_last_q  <= r1_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (r1_valid_q) begin
      r2_buf_q   <= r1_buf_q;
      r2_info_q  <= r1_info_q;
      r2_k_q     <= r1_k_q;
      r2_pilot_q <= r1_pilot_q;
      for (int i = 0; i < TONES_PER_BEAT; i++) begin
        r2_pilot_word_q[i] <= pilot_read[r1_buf_q][i];
      end
    end
  end

  // ==========================================================================
  // Read stage 3: bank select
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r3_valid_q <= 1'b0;
      r3_first_q <= 1'b0;
      r3_last_q  <= 1'b0;
    end else begin
      r3_valid_q <= r2_valid_q;
      r3_first_q <= r2_first_q;
      r3_last_q  <= r2_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (r2_valid_q) begin
      r3_info_q  <= r2_info_q;
      r3_k_q     <= r2_k_q;
      r3_pilot_q <= r2_pilot_q;
      for (int i = 0; i < TONES_PER_BEAT; i++) begin
        r3_word_q[i] <= r2_pilot_q[i] ? r2_pilot_word_q[i] :
            bank_rdata[r2_buf_q][bank_of(r2_k_q[i])];
      end
    end
  end

  // ==========================================================================
  // Read stages 4 and 5: mantissa, rounded half up
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r4_valid_q <= 1'b0;
      r4_first_q <= 1'b0;
      r4_last_q  <= 1'b0;
    end else begin
      r4_valid_q <= r3_valid_q;
      r4_first_q <= r3_first_q;
      r4_last_q  <= r3_last_q;
    end
  end

  assign round_half = (r3_info_q.exponent == '0) ? '0 : (CORE_W + 1)'(1) << (r3_info_q.exponent - EXP_W'(1));

  always_ff @(posedge clk) begin
    if (r3_valid_q) begin
      r4_info_q  <= r3_info_q;
      r4_k_q     <= r3_k_q;
      r4_pilot_q <= r3_pilot_q;
      for (int i = 0; i < TONES_PER_BEAT; i++) begin
        r4_re_q[i] <= (CORE_W + 1)'($signed(r3_word_q[i][WORD_W-1-:CORE_W])) + round_half;
        r4_im_q[i] <= (CORE_W + 1)'($signed(r3_word_q[i][CORE_W-1:0])) + round_half;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_first_q <= 1'b0;
      out_last_q  <= 1'b0;
    end else begin
      out_valid_q <= r4_valid_q;
      out_first_q <= r4_first_q;
      out_last_q  <= r4_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (r4_valid_q) begin
      out_info_q  <= r4_info_q;
      out_k_q     <= r4_k_q;
      out_pilot_q <= r4_pilot_q;
      for (int i = 0; i < TONES_PER_BEAT; i++) begin
        out_tone_q[i].re <= TONE_W'($signed(r4_re_q[i]) >>> r4_info_q.exponent);
        out_tone_q[i].im <= TONE_W'($signed(r4_im_q[i]) >>> r4_info_q.exponent);
      end
    end
  end

  assign out_valid        = out_valid_q;
  assign out_beat.tone    = out_tone_q;
  assign out_beat.k       = out_k_q;
  assign out_beat.pilot   = out_pilot_q;
  assign out_beat.first   = out_first_q;
  assign out_beat.last    = out_last_q;
  assign out_beat.info    = out_info_q;
  assign out_overflow     = overflow_pulse_q;
  assign out_data_dropped = drop_pulse_q;
  assign out_win_dropped  = win_drop_pulse_q;
  assign out_drop_desc    = drop_desc_q;

endmodule
