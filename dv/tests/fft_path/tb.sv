// ============================================================================
// tb.sv : data-path FFT testbench, slot schedule to tone stream
// ============================================================================

interface amr_fft_if
  import amr_pkg::*;
(
    input logic clk
);
  logic       rst_n;
  logic       align_fft_valid;
  win_beat_t  align_fft_beat;
  logic       fft_ch_valid;
  tone_beat_t fft_ch_beat;
  logic       fft_regs_overflow;
  logic       fft_ctrl_sym_dropped;
  logic       fft_ctrl_win_dropped;
  slot_desc_t fft_ctrl_drop_desc;
endinterface

module tb;

  import amr_pkg::*;
  import amr_fft_tb_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  // First input beat to first tone beat, and the extra delay allowed after
  // a pair whose windows come 256 cycles apart
  localparam int LATENCY = 550;
  localparam int PAIR_LAG = 24;
  localparam int WATCHDOG = 400_000;
  localparam int DATA_PER_SF = 70;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  amr_fft_if bus (.clk(clk));

  amr_fft u_dut (
      .clk                 (clk),
      .rst_n               (bus.rst_n),
      .align_fft_valid     (bus.align_fft_valid),
      .align_fft_beat      (bus.align_fft_beat),
      .fft_ch_valid        (bus.fft_ch_valid),
      .fft_ch_beat         (bus.fft_ch_beat),
      .fft_regs_overflow   (bus.fft_regs_overflow),
      .fft_ctrl_sym_dropped(bus.fft_ctrl_sym_dropped),
      .fft_ctrl_win_dropped(bus.fft_ctrl_win_dropped),
      .fft_ctrl_drop_desc  (bus.fft_ctrl_drop_desc)
  );

  // ==========================================================================
  // Expected symbols
  // ==========================================================================

  class symbol;
    window      win;
    slot_desc_t desc;
    bit         flagged;
    int         order_k     [ACTIVE_TONES];
    bit         order_pilot [ACTIVE_TONES];
    int         exp_low;
    int         exp_high;
    longint     start_cycle;

    // Smallest exponent that holds value in 16 bits after rounding half up
    static function int need(input real value);
      for (int e = 0; e <= 9; e++) begin
        real half;
        half = (e == 0) ? 0.0 : 2.0 ** (e - 1);
        if ($floor(
                (value + half) / (2.0 ** e)
            ) <= 32767.0 && $floor(
                (value + half) / (2.0 ** e)
            ) >= -32768.0) begin
          return e;
        end
      end
      return 10;
    endfunction

    function new(input window win, input slot_desc_t desc, input bit flagged);
      int a;
      this.win     = win;
      this.desc    = desc;
      this.flagged = flagged;
      a            = 0;
      if (desc.slot_type == SLOT_HDR || desc.slot_type == SLOT_DATA) begin
        for (int k = -int'(ACTIVE_MAX); k <= int'(ACTIVE_MAX); k++) begin
          if (is_pilot(k & (N - 1))) begin
            order_k[a] = k;
            order_pilot[a++] = 1'b1;
          end
        end
        for (int k = -int'(ACTIVE_MAX); k <= int'(ACTIVE_MAX); k++) begin
          if (is_active(k & (N - 1)) && !is_pilot(k & (N - 1))) begin
            order_k[a] = k;
            order_pilot[a++] = 1'b0;
          end
        end
      end else begin
        for (int k = -int'(ACTIVE_MAX); k <= int'(ACTIVE_MAX); k++) begin
          if (is_active(k & (N - 1))) begin
            order_k[a] = k;
            order_pilot[a++] = is_pilot(k & (N - 1));
          end
        end
      end
      exp_low  = 0;
      exp_high = 0;
      for (int k = 0; k < N; k++) begin
        if (is_active(k)) begin
          real values[2];
          values[0] = win.bin_re[k] / CORE_SCALE;
          values[1] = win.bin_im[k] / CORE_SCALE;
          foreach (values[v]) begin
            int low;
            int high;
            low  = need(values[v] + ((values[v] > 0.0) ? -CORE_TOL : CORE_TOL));
            high = need(values[v] + ((values[v] > 0.0) ? CORE_TOL : -CORE_TOL));
            if (low > exp_low) exp_low = low;
            if (high > exp_high) exp_high = high;
          end
        end
      end
    endfunction
  endclass

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  class scoreboard;
    symbol      pending          [$];
    symbol      expected         [$];
    int         delivered;
    int         overflowed;
    int         overflow_symbols;
    int         errors;
    int         max_latency;
    int         min_latency;
    int         dropped;
    int         data_dropped;
    int         skipped;
    int         data_skipped;
    bit         allow_skip;
    bit         free_latency;
    int         skipped_ids      [$];
    slot_desc_t skipped_descs    [$];
    slot_desc_t reported_descs   [$];

    function new();
      min_latency = 1 << 30;
    endfunction

    function void fail(input string text);
      errors++;
      $error("%s", text);
    endfunction

    function void flush();
      pending.delete();
      expected.delete();
    endfunction

    function void skip_one();
      skipped_ids.push_back(expected[0].win.id);
      skipped_descs.push_back(expected[0].desc);
      if (expected[0].desc.slot_type == SLOT_DATA) data_skipped++;
      void'(expected.pop_front());
      skipped++;
    endfunction

    // Windows that never leave while windows are allowed to be dropped
    function void skip_rest();
      while (expected.size() > 0) skip_one();
    endfunction

    function void started(input longint cycle);
      symbol sym;
      if (pending.size() == 0) begin
        fail("input window not announced");
        return;
      end
      sym = pending.pop_front();
      sym.start_cycle = cycle;
      expected.push_back(sym);
    endfunction
  endclass

  // ==========================================================================
  // Driver
  // ==========================================================================

  class driver;
    virtual amr_fft_if vif;
    scoreboard         board;
    int                next_id;
    int                sf_seq;

    function new(input virtual amr_fft_if vif, input scoreboard board);
      this.vif   = vif;
      this.board = board;
    endfunction

    task idle(input int cycles);
      repeat (cycles) begin
        @(posedge vif.clk);
        vif.align_fft_valid <= 1'b0;
        vif.align_fft_beat <= {
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom
        };
      end
    endtask

    task window_of(input slot_type_e slot_type, input int data_index);
      window      win;
      slot_desc_t desc;
      symbol      sym;
      bit         flagged;
      int         pick;
      pick = $urandom_range(19);
      win = new(
          (pick == 0) ? WIN_CONST_FULL : (pick < 4) ? WIN_RANDOM :
                (slot_type == SLOT_PAIR || slot_type == SLOT_PAIR2) ? WIN_TRAIN : WIN_OFDM_FULL,
          next_id++
      );
      desc = {$urandom, $urandom};
      desc.sf_seq = SF_SEQ_W'(sf_seq);
      desc.slot_type = slot_type;
      desc.data_index = DATA_IDX_W'(data_index);
      flagged = ($urandom_range(7) == 0);
      sym = new(win, desc, flagged);
      board.pending.push_back(sym);
      for (int t = 0; t < WIN; t++) begin
        @(posedge vif.clk);
        vif.align_fft_valid <= 1'b1;
        vif.align_fft_beat <= {
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom
        };
        vif.align_fft_beat.first <= (t == 0);
        vif.align_fft_beat.last <= (t == WIN - 1);
        vif.align_fft_beat.flagged <= (t == WIN - 1) ? flagged : 1'($urandom);
        if (t == 0) vif.align_fft_beat.desc <= desc;
        for (int l = 0; l < LANES; l++) begin
          vif.align_fft_beat.sample[l].re <= SAMPLE_W'(win.sample_re[LANES*t+l]);
          vif.align_fft_beat.sample[l].im <= SAMPLE_W'(win.sample_im[LANES*t+l]);
        end
      end
    endtask

    // One slot as the aligner sends it: the prefix, then the window, then
    // nothing until the slot ends
    task single_slot(input slot_type_e slot_type, input int data_index);
      idle(CP_CYCLES);
      window_of(slot_type, data_index);
    endtask

    task pair_slots();
      idle(PAIR_CP_CYCLES);
      window_of(SLOT_PAIR, 0);
      window_of(SLOT_PAIR2, 0);
    endtask

    // A preamble whose CE window starts the given number of cycles after
    // the first beat of T2, then the header and a few data symbols
    task close_ce(input int spacing);
      idle(SLOT_CYCLES);
      pair_slots();
      idle(spacing - WIN);
      window_of(SLOT_CE, 0);
      single_slot(SLOT_HDR, 0);
      for (int d = 0; d < 4; d++) single_slot(SLOT_DATA, d);
      sf_seq++;
    endtask

    // Two DATA windows back to back, then a pair whose T1 starts the given
    // number of cycles after the second, then a CE and a header
    task close_t1(input int spacing);
      idle(SLOT_CYCLES);
      window_of(SLOT_DATA, 0);
      window_of(SLOT_DATA, 1);
      idle(spacing - WIN);
      window_of(SLOT_PAIR, 0);
      window_of(SLOT_PAIR2, 0);
      single_slot(SLOT_CE, 0);
      single_slot(SLOT_HDR, 0);
      sf_seq++;
    endtask

    // Two DATA slots, then a pair whose T1 starts the given number of
    // cycles after the second
    task close_t2(input int spacing);
      idle(SLOT_CYCLES);
      single_slot(SLOT_DATA, 0);
      single_slot(SLOT_DATA, 1);
      idle(spacing - WIN);
      window_of(SLOT_PAIR, 0);
      window_of(SLOT_PAIR2, 0);
      single_slot(SLOT_CE, 0);
      sf_seq++;
    endtask

    // A pair and CE symbol, then a header window the given number of cycles
    // after the first beat of the CE window
    task close_hdr(input int spacing);
      idle(SLOT_CYCLES);
      pair_slots();
      single_slot(SLOT_CE, 0);
      idle(spacing - WIN);
      window_of(SLOT_HDR, 0);
      for (int d = 0; d < 3; d++) single_slot(SLOT_DATA, d);
      sf_seq++;
    endtask

    // Windows back to back, far closer than any schedule allows
    task burst(input int windows);
      idle(SLOT_CYCLES);
      for (int d = 0; d < windows; d++) window_of(SLOT_DATA, d);
      sf_seq++;
    endtask

    task superframe(input int n_data);
      idle(SLOT_CYCLES);
      pair_slots();
      single_slot(SLOT_CE, 0);
      single_slot(SLOT_HDR, 0);
      for (int d = 0; d < n_data; d++) begin
        if (d > 0 && d % 32 == 0) pair_slots();
        single_slot(SLOT_DATA, d);
      end
      sf_seq++;
    endtask
  endclass

  // ==========================================================================
  // Monitor
  // ==========================================================================

  class monitor;
    virtual amr_fft_if vif;
    scoreboard         board;
    symbol             current;
    int                beat;

    function new(input virtual amr_fft_if vif, input scoreboard board);
      this.vif   = vif;
      this.board = board;
    endfunction

    function void abandon();
      current = null;
    endfunction

    function void check_tone(input int a, input int i);
      cplx_t tone;
      real   scale;
      real   err_re;
      real   err_im;
      int    k;
      k = current.order_k[a];
      if (int'(vif.fft_ch_beat.k[i]) != (k & (N - 1))) begin
        board.fail($sformatf(
                   "symbol %0d tone %0d k %0d, expected %0d",
                   current.win.id,
                   a,
                   vif.fft_ch_beat.k[i],
                   k & (N - 1)
                   ));
        return;
      end
      if (vif.fft_ch_beat.pilot[i] != current.order_pilot[a]) begin
        board.fail($sformatf("symbol %0d tone k %0d pilot bit wrong", current.win.id, k));
      end
      if (!current.win.check_values) return;
      tone   = vif.fft_ch_beat.tone[i];
      scale  = 2.0 ** vif.fft_ch_beat.info.exponent;
      err_re = real'($signed(tone.re)) * scale - current.win.bin_re[k&(N-1)] / CORE_SCALE;
      err_im = real'($signed(tone.im)) * scale - current.win.bin_im[k&(N-1)] / CORE_SCALE;
      if ($sqrt(
              err_re ** 2
          ) > CORE_TOL + scale / 2 || $sqrt(
              err_im ** 2
          ) > CORE_TOL + scale / 2) begin
        board.fail($sformatf(
                   "symbol %0d k %0d mantissa (%0d, %0d) exponent %0d, expected (%0.1f, %0.1f)",
                   current.win.id,
                   k,
                   $signed(
                       tone.re
                   ),
                   $signed(
                       tone.im
                   ),
                   vif.fft_ch_beat.info.exponent,
                   current.win.bin_re[k&(N-1)] / CORE_SCALE / scale,
                   current.win.bin_im[k&(N-1)] / CORE_SCALE / scale
                   ));
      end
    endfunction

    function void sample (input longint cycle);
      sym_info_t info;
      if (vif.align_fft_valid && vif.align_fft_beat.first) board.started(cycle);
      if (vif.fft_regs_overflow) board.overflowed++;
      if (vif.fft_ctrl_sym_dropped) board.data_dropped++;
      if (vif.fft_ctrl_win_dropped) board.reported_descs.push_back(vif.fft_ctrl_drop_desc);
      if (vif.fft_ctrl_sym_dropped &&
          !(vif.fft_ctrl_win_dropped && vif.fft_ctrl_drop_desc.slot_type == SLOT_DATA)) begin
        board.fail("DATA drop without its window drop");
      end
      if (vif.fft_ch_valid && vif.fft_ch_beat.first && vif.fft_ch_beat.info.overflow) begin
        board.overflow_symbols++;
      end
      if (!vif.fft_ch_valid) begin
        if (current != null && beat != 0) board.fail("tone stream paused inside a symbol");
        return;
      end
      if (vif.fft_ch_beat.first) begin
        int latency;
        if (current != null) board.fail("first beat inside a symbol");
        if (board.expected.size() == 0) begin
          board.fail("symbol delivered with none expected");
          return;
        end
        info = vif.fft_ch_beat.info;

        // A dropped window is recognized by the next symbol's descriptor.
        while (board.allow_skip && board.expected.size() > 1 &&
               board.expected[0].desc != info.desc) begin
          board.skip_one();
        end
        current = board.expected.pop_front();
        beat    = 0;
        latency = int'(cycle - current.start_cycle);
        if (!board.free_latency) begin
          if (latency > board.max_latency) board.max_latency = latency;
          if (latency < board.min_latency) board.min_latency = latency;
          if (latency < LATENCY || latency > LATENCY + PAIR_LAG) begin
            board.fail($sformatf("symbol %0d latency %0d", current.win.id, latency));
          end
        end
        if (info.desc != current.desc)
          board.fail($sformatf("symbol %0d descriptor wrong", current.win.id));
        if (info.flagged != current.flagged)
          board.fail($sformatf("symbol %0d flagged wrong", current.win.id));
        if (info.overflow != current.win.expect_overflow) begin
          board.fail($sformatf("symbol %0d overflow %0b", current.win.id, info.overflow));
        end
        if (current.win.check_values && (int'(info.exponent) < current.exp_low ||
                                         int'(info.exponent) > current.exp_high)) begin
          board.fail($sformatf(
                     "symbol %0d exponent %0d, expected %0d to %0d",
                     current.win.id,
                     info.exponent,
                     current.exp_low,
                     current.exp_high
                     ));
        end
      end else if (current == null) begin
        board.fail("tone beat outside a symbol");
        return;
      end
      for (int i = 0; i < TONES_PER_BEAT; i++) check_tone(TONES_PER_BEAT * beat + i, i);
      if (vif.fft_ch_beat.last != (beat == TONE_BEATS - 1)) begin
        board.fail($sformatf("symbol %0d last at beat %0d", current.win.id, beat));
      end
      beat++;
      if (vif.fft_ch_beat.last) begin
        board.delivered++;
        current = null;
        beat    = 0;
      end
    endfunction
  endclass

  // ==========================================================================
  // Sequence
  // ==========================================================================

  scoreboard board;
  driver     drv;
  monitor    mon;
  longint    cycle;
  int        sent_overflow;

  // Sampled mid-cycle, clear of the edge where the driver and the design
  // update
  always @(negedge clk) begin
    cycle++;
    if (mon.vif.rst_n) mon.sample(cycle);
    if (cycle > WATCHDOG) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // Runs one schedule that may break the spacing rule and checks that the
  // windows that did not leave are exactly the ones dropped, and that the
  // DATA windows among them are exactly the ones counted at the port
  task automatic close_windows(input string name, input int expect_dropped, input int ce_spacing,
                               input int burst_windows, input int t1_spacing = 0,
                               input int t2_spacing = 0, input int hdr_spacing = 0);
    int dropped_before = board.dropped;
    int skipped_before = board.skipped;
    int data_dropped_before = board.data_dropped;
    int data_skipped_before = board.data_skipped;
    int delivered_before = board.delivered;
    int first_id = drv.next_id;
    board.allow_skip = 1'b1;
    board.free_latency = (burst_windows > 0);
    u_dut.u_obuf.u_amr_fft_obuf_checker.allow_drop = 1'b1;
    board.skipped_descs.delete();
    board.reported_descs.delete();
    if (burst_windows > 0) drv.burst(burst_windows);
    else if (t1_spacing > 0) drv.close_t1(t1_spacing);
    else if (t2_spacing > 0) drv.close_t2(t2_spacing);
    else if (hdr_spacing > 0) drv.close_hdr(hdr_spacing);
    else drv.close_ce(ce_spacing);
    drv.idle(LATENCY + 2 * SLOT_CYCLES);
    board.skip_rest();
    board.dropped = u_dut.u_obuf.u_amr_fft_obuf_checker.drops;
    if (board.data_dropped - data_dropped_before != board.data_skipped - data_skipped_before) begin
      board.fail($sformatf(
                 "%s: %0d DATA windows missing but %0d counted",
                 name,
                 board.data_skipped - data_skipped_before,
                 board.data_dropped - data_dropped_before
                 ));
    end
    $display("%s: %0d windows, %0d delivered, %0d dropped", name, drv.next_id - first_id,
             board.delivered - delivered_before, board.dropped - dropped_before);
    if (board.dropped - dropped_before != board.skipped - skipped_before) begin
      board.fail($sformatf(
                 "%s: %0d windows missing but %0d counted as dropped",
                 name,
                 board.skipped - skipped_before,
                 board.dropped - dropped_before
                 ));
    end
    if (expect_dropped >= 0 && board.dropped - dropped_before != expect_dropped) begin
      board.fail($sformatf(
                 "%s: %0d windows dropped, expected %0d",
                 name,
                 board.dropped - dropped_before,
                 expect_dropped
                 ));
    end
    if (expect_dropped < 0 && board.dropped == dropped_before) begin
      board.fail($sformatf("%s: no window dropped", name));
    end
    // Every window that did not leave is reported at the port with its
    // descriptor, in order
    if (board.reported_descs.size() != board.skipped_descs.size()) begin
      board.fail($sformatf(
                 "%s: %0d windows missing but %0d reported",
                 name,
                 board.skipped_descs.size(),
                 board.reported_descs.size()
                 ));
    end else begin
      foreach (board.skipped_descs[i]) begin
        if (board.reported_descs[i] != board.skipped_descs[i]) begin
          board.fail($sformatf("%s: drop %0d reported with another descriptor", name, i));
        end
      end
    end
    foreach (board.skipped_descs[i]) begin
      if (board.skipped_descs[i].slot_type == SLOT_PAIR &&
          (i + 1 >= board.skipped_descs.size() || board.skipped_descs[i+1].slot_type != SLOT_PAIR2))
        board.fail($sformatf("%s: T1 dropped and its T2 kept", name));
    end
    if (ce_spacing > 0 && expect_dropped == 1 && board.skipped_ids.size() > 0 &&
        board.skipped_ids[$] != first_id + 2) begin
      board.fail($sformatf(
                 "%s: window %0d dropped instead of the CE window", name, board.skipped_ids[$]));
    end
    board.allow_skip = 1'b0;
    board.free_latency = 1'b0;
    u_dut.u_obuf.u_amr_fft_obuf_checker.allow_drop = 1'b0;
  endtask

  initial begin
    int before_reset;
    board = new();
    drv   = new(bus, board);
    mon   = new(bus, board);
    drv.vif.rst_n <= 1'b0;
    drv.vif.align_fft_valid <= 1'b0;
    drv.vif.align_fft_beat <= '0;
    drv.idle(5);
    drv.vif.rst_n <= 1'b1;
    drv.idle(3);

    // Two superframes back to back
    drv.superframe(DATA_PER_SF);
    drv.superframe(DATA_PER_SF);

    // Reset in mid-superframe, then traffic again
    fork
      drv.superframe(DATA_PER_SF);
      repeat (SLOT_CYCLES * 9 + 100) @(posedge clk);
    join_any
    disable fork;
    before_reset = board.delivered;
    drv.vif.rst_n <= 1'b0;
    drv.vif.align_fft_valid <= 1'b0;
    drv.idle(4);
    board.flush();
    mon.abandon();
    // Reset ends in the cycle of the first beat
    fork
      drv.window_of(SLOT_DATA, 0);
      begin
        @(posedge clk);
        drv.vif.rst_n <= 1'b1;
      end
    join
    drv.idle(CP_CYCLES);
    drv.superframe(8);
    drv.idle(LATENCY + 2 * SLOT_CYCLES);

    // Window spacing at the bound, one cycle inside it, and far inside it.
    // The spacing rule allows the CE window 282 cycles after T2, not 281.
    close_windows("CE 282 cycles after T2", 0, 282, 0);
    close_windows("CE 281 cycles after T2", 1, 281, 0);
    close_windows("windows back to back", -1, 0, 10);

    // A dropped T1 takes its T2 with it, a T2 can go alone (at 282 the T1
    // is kept and its lag drops the T2), and a header window closer than
    // 274 cycles to the CE window after a pair goes
    close_windows("T1 270 cycles after two DATA windows back to back", 2, 0, 0, 270);
    close_windows("T1 282 cycles after two DATA windows back to back", 1, 0, 0, 282);
    close_windows("T1 260 cycles after a DATA slot", 1, 0, 0, 0, 260);
    close_windows("header 273 cycles after the CE window", 1, 0, 0, 0, 0, 273);
    close_windows("header 274 cycles after the CE window", 0, 0, 0, 0, 0, 274);

    // Traffic at the normal spacing afterwards
    drv.superframe(8);
    drv.idle(LATENCY + 2 * SLOT_CYCLES);

    if (board.expected.size() != 0 || board.pending.size() != 0) begin
      board.fail($sformatf("%0d symbols never left", board.expected.size()));
    end
    $display(
        "symbols delivered %0d (%0d before the reset), latency %0d to %0d, overflows %0d, dropped %0d",
        board.delivered, before_reset, board.min_latency, board.max_latency, board.overflowed,
        board.dropped);
    if (board.delivered < 150) board.fail("too few symbols delivered");
    if (u_dut.u_amr_fft_checker.failures + u_dut.u_obuf.u_amr_fft_obuf_checker.failures +
        u_dut.u_core.u_amr_fft_core_checker.failures != 0) begin
      board.fail("checker assertions failed");
    end
    if (board.overflowed < board.overflow_symbols || board.overflow_symbols == 0) begin
      board.fail("overflow events do not match the overflowed symbols");
    end
    if (board.errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
