// ============================================================================
// tb.sv : amr_symbol_align against a window list model
// ============================================================================

module tb;
  import amr_pkg::*;

  localparam int unsigned EPOCHS = 3;
  localparam int unsigned SLOTS = 77;
  localparam int unsigned WATCHDOG = 100000;
  localparam int unsigned TAIL = 700;

  // ==========================================================================
  // Harness
  // ==========================================================================

  logic       clk;
  logic       rst_n;
  logic       corr_align_valid;
  slot_beat_t corr_align_beat;
  logic       align_fft_valid;
  win_beat_t  align_fft_beat;
  logic       align_ctrl_sym_dropped;

  amr_symbol_align u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .corr_align_valid(corr_align_valid),
      .corr_align_beat (corr_align_beat),
      .align_fft_valid       (align_fft_valid),
      .align_fft_beat        (align_fft_beat),
      .align_ctrl_sym_dropped(align_ctrl_sym_dropped)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // One slot start and the number of valid beats to the next one
  class slot_item;
    rand slot_type_e  kind;
    rand int unsigned gap;
    rand int unsigned oddity;
    rand slot_desc_t  desc;

    constraint c_oddity {
      oddity dist {
        0 := 14,
        1 := 1,
        2 := 1,
        3 := 1,
        4 := 1,
        5 := 2,
        6 := 2
      };
    }
  endclass

  class slot_plan;
    slot_item items[$];

    // Superframes in the normal order, with a retimed start, a one-beat
    // slip either way, an orphan PAIR2 or a start inside a prefix now and
    // then
    function void build();
      slot_type_e order[$];
      items.delete();
      while (items.size() < SLOTS) begin
        order = '{
            SLOT_SYNC,
            SLOT_PAIR,
            SLOT_PAIR2,
            SLOT_CE,
            SLOT_HDR,
            SLOT_DATA,
            SLOT_DATA,
            SLOT_PAIR,
            SLOT_PAIR2,
            SLOT_DATA,
            SLOT_NONE
        };
        foreach (order[i]) begin
          slot_item s = new();
          if (!s.randomize()) $fatal(1, "randomize failed");
          s.kind = order[i];
          s.gap  = SLOT_CYCLES;
          case (s.oddity)
            1: s.gap = 40 + $urandom % 230;
            2: s.gap = SLOT_CYCLES - 1;
            3: s.gap = SLOT_CYCLES + 1;
            4: if (s.kind == SLOT_DATA) s.kind = SLOT_PAIR2;
            5: s.gap = 1 + $urandom % 64;
            default: ;
          endcase
          s.desc.slot_type = s.kind;

          // A lane wrap marks the slot one beat late with a short prefix.
          s.desc.prefix_short = s.oddity == 6 && s.kind inside {SLOT_HDR, SLOT_DATA};
          if (s.desc.prefix_short && items.size() > 0) begin
            items[$].gap = SLOT_CYCLES;
          end
          items.push_back(s);
        end
      end
    endfunction
  endclass

  // ==========================================================================
  // Model
  // ==========================================================================

  typedef struct {
    int unsigned               index;
    bit                        start;
    slot_type_e                kind;
    slot_desc_t                desc;
    bit                        flag;
    cplx_t [LANES-1:0] sample;
  } in_beat_t;

  typedef struct {
    cplx_t [LANES-1:0] sample;
    bit                        first;
    bit                        last;
    bit                        flagged;
    slot_desc_t                desc;
    int unsigned               index;
  } out_beat_t;

  class window_model;
    in_beat_t    beats[$];
    out_beat_t   expected[$];
    int unsigned windows[slot_type_e];
    int unsigned retimed;
    int unsigned dropped;
    int unsigned replaced;
    int unsigned flagged;
    int unsigned short_prefix;
    int unsigned data_lost;

    function bit start_in(int first, int last);
      for (int i = first; i <= last && i < beats.size(); i++) begin
        if (i >= 0 && beats[i].start && beats[i].kind != SLOT_PAIR2) return 1;
      end
      return 0;
    endfunction

    function bit flag_in(int first, int last);
      for (int i = first; i <= last && i < beats.size(); i++) begin
        if (beats[i].flag) return 1;
      end
      return 0;
    endfunction

    function void add_window(int first, slot_desc_t desc, bit retime);
      bit window_flag;
      window_flag = flag_in(first, first + WIN_CYCLES - 1) || retime;
      windows[desc.slot_type]++;
      if (retime) retimed++;
      if (window_flag) flagged++;
      // A window cut by the end of the epoch keeps the beats it had
      for (int i = 0; i < WIN_CYCLES && first + i < beats.size(); i++) begin
        out_beat_t o;
        o.index = first + i;
        o.sample = beats[first+i].sample;
        o.first = i == 0;
        o.last = i == WIN_CYCLES - 1;
        o.flagged = o.last && window_flag;
        o.desc = desc;
        expected.push_back(o);
      end
    endfunction

    // Windows in order of their slot starts. A start inside a window's
    // prefix replaces it, a start inside a window flags it and cancels T2,
    // and a window due while another runs is lost.
    function void build();
      int busy_until;
      expected.delete();
      busy_until = -1;
      foreach (beats[s]) begin
        int first;
        bit retime;
        slot_desc_t second;
        if (!beats[s].start || !(beats[s].kind inside {SLOT_PAIR, SLOT_CE, SLOT_HDR, SLOT_DATA}))
          continue;
        first = s + (beats[s].kind == SLOT_PAIR ? PAIR_CP_CYCLES : CP_CYCLES)
              - int'(beats[s].desc.prefix_short);
        if (beats[s].desc.prefix_short) short_prefix++;
        if (start_in(s + 1, first)) begin
          replaced++;
          if (beats[s].kind == SLOT_DATA) data_lost++;
          continue;
        end
        if (first <= busy_until) begin
          dropped++;
          if (beats[s].kind == SLOT_DATA) data_lost++;
          continue;
        end
        retime = start_in(first + 1, first + WIN_CYCLES - 1);
        add_window(first, beats[s].desc, retime);
        busy_until = first + WIN_CYCLES - 1;
        if (beats[s].kind == SLOT_PAIR && !retime) begin
          second = beats[s].desc;
          second.slot_type = SLOT_PAIR2;
          retime = start_in(first + WIN_CYCLES, first + 2 * WIN_CYCLES - 1);
          add_window(first + WIN_CYCLES, second, retime);
          busy_until = first + 2 * WIN_CYCLES - 1;
        end
      end
    endfunction
  endclass

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  window_model model = new();
  slot_plan    plan = new();
  out_beat_t   observed[$];
  int unsigned errors;
  int unsigned checked;

  int unsigned lost_pulses;

  always @(posedge clk) begin
    if (rst_n && align_ctrl_sym_dropped) lost_pulses++;
    if (rst_n && align_fft_valid) begin
      out_beat_t o;
      o.sample = align_fft_beat.sample;
      o.first = align_fft_beat.first;
      o.last = align_fft_beat.last;
      o.flagged = align_fft_beat.flagged;
      o.desc = align_fft_beat.desc;
      observed.push_back(o);
    end
  end

  // Beats fed before the reset that have had time to leave must match
  function void compare_epoch(int unsigned fed, bit full);
    int unsigned due;
    model.data_lost = 0;
    model.build();
    if (full && lost_pulses != model.data_lost) begin
      $error("%0d lost DATA windows reported, %0d expected", lost_pulses, model.data_lost);
      errors++;
    end
    due = 0;
    foreach (model.expected[i]) begin
      if (model.expected[i].index + 2 < fed) due++;
    end
    if (observed.size() < due || observed.size() > model.expected.size()) begin
      $error("%0d window beats out, %0d due and %0d expected", observed.size(), due,
             model.expected.size());
      errors++;
    end
    foreach (observed[i]) begin
      out_beat_t o;
      out_beat_t e;
      if (i >= model.expected.size()) break;
      o = observed[i];
      e = model.expected[i];
      checked++;
      if (o.sample !== e.sample || o.first !== e.first || o.last !== e.last ||
          o.flagged !== e.flagged || (o.first && o.desc !== e.desc)) begin
        if (errors < 20)
          $error(
              "window beat %0d (input %0d): first %b last %b flagged %b type %s, expected %b %b %b %s",
              i,
              e.index,
              o.first,
              o.last,
              o.flagged,
              o.desc.slot_type.name(),
              e.first,
              e.last,
              e.flagged,
              e.desc.slot_type.name()
          );
        errors++;
      end
    end
  endfunction

  // ==========================================================================
  // Driver
  // ==========================================================================

  task automatic drive(bit valid, bit start, slot_desc_t desc);
    slot_beat_t beat;
    in_beat_t   b;
    beat = '0;
    for (int unsigned l = 0; l < LANES; l++) begin
      beat.beat.sample[l].re = SAMPLE_W'($urandom);
      beat.beat.sample[l].im = SAMPLE_W'($urandom);
      beat.beat.sat[l] = ($urandom % 5000) == 0;
      beat.beat.unc[l] = ($urandom % 5000) == 0;
    end
    beat.slot_start = start;
    beat.desc = desc;
    corr_align_valid <= valid;
    corr_align_beat  <= beat;
    @(posedge clk);
    if (valid) begin
      b.index  = model.beats.size();
      b.start  = start;
      b.kind   = desc.slot_type;
      b.desc   = desc;
      b.flag   = (|beat.beat.sat) || (|beat.beat.unc);
      b.sample = beat.beat.sample;
      model.beats.push_back(b);
    end
  endtask

  task automatic run_epoch(bit cut_short);
    int unsigned stop;
    plan.build();
    model.beats.delete();
    observed.delete();
    lost_pulses = 0;
    stop = cut_short ? 3000 + $urandom % 4000 : '1;
    foreach (plan.items[s]) begin
      for (int unsigned c = 0; c < plan.items[s].gap; c++) begin
        // Gaps in the valid stream pause the count, and never split a start
        while (c != 0 && ($urandom % 400) == 0) drive(1'b0, 1'b0, '0);
        drive(1'b1, c == 0, plan.items[s].desc);
        if (model.beats.size() >= stop) return;
      end
    end
    repeat (TAIL) drive(1'b1, 1'b0, '0);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    errors = 0;
    checked = 0;
    rst_n = 1'b0;
    corr_align_valid = 1'b0;
    corr_align_beat = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Full epochs, and one cut by a reset in mid-traffic
    for (int unsigned e = 0; e < EPOCHS; e++) begin
      bit cut;
      cut = e == 1;
      run_epoch(cut);
      corr_align_valid <= 1'b0;
      @(posedge clk);
      compare_epoch(model.beats.size(), !cut);
      rst_n <= 1'b0;
      repeat (1 + $urandom % 3) @(posedge clk);
      rst_n <= 1'b1;
    end

    $display("checked %0d window beats", checked);
    foreach (model.windows[k]) $display("%s windows %0d", k.name(), model.windows[k]);
    $display("retimed %0d, dropped %0d, replaced %0d, flagged %0d, short prefixes %0d",
             model.retimed, model.dropped, model.replaced, model.flagged, model.short_prefix);
    if (errors == 0 && checked > 20000 && model.retimed > 0 && model.dropped > 0 &&
        model.replaced > 0 && model.short_prefix > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
