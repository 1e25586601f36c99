// ============================================================================
// tb.sv : amr_delay_line against a sample history model
// ============================================================================

module tb;
  import amr_pkg::*;
  import amr_ram_pkg::*;

  localparam int unsigned EPOCHS = 3;
  localparam int unsigned MARKERS = 40;
  localparam int unsigned WATCHDOG = 60000;
  localparam int unsigned STAMPS = 1 << CYCLE_W;

  // Storage layout of the design, needed to aim the bit flips
  localparam int unsigned WORD_DATA_W = 68;
  localparam int unsigned WORD_CODE_W = secded_code_w(WORD_DATA_W);
  localparam int unsigned WORDS = 4;
  localparam int unsigned BANK_DEPTH = DELAY_CYCLES / 2;
  localparam int unsigned ROW_W = WORDS * WORD_CODE_W;
  localparam int unsigned MACRO = sp_select(BANK_DEPTH, ROW_W);
  localparam macro_t M = sp_macro(MACRO);
  localparam int unsigned ROWS = (BANK_DEPTH + M.depth - 1) / M.depth;
  localparam int unsigned COLS = (ROW_W + M.width - 1) / M.width;

  // ==========================================================================
  // Harness
  // ==========================================================================

  logic                       clk;
  logic                       rst_n;
  logic                       cond_dly_valid;
  sample_beat_t               cond_dly_beat;
  logic         [CYCLE_W-1:0] ctrl_dly_cycle;
  logic                       ctrl_dly_slot_start;
  logic         [CYCLE_W-1:0] ctrl_dly_slot_cycle;
  logic         [ LANE_W-1:0] ctrl_dly_phase;
  slot_desc_t                 ctrl_dly_desc;
  logic                       dly_corr_valid;
  slot_beat_t                 dly_corr_beat;
  logic                       dly_regs_corrected;
  logic                       dly_regs_uncorrectable;

  amr_delay_line u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cond_dly_valid        (cond_dly_valid),
      .cond_dly_beat         (cond_dly_beat),
      .ctrl_dly_cycle        (ctrl_dly_cycle),
      .ctrl_dly_slot_start   (ctrl_dly_slot_start),
      .ctrl_dly_slot_cycle   (ctrl_dly_slot_cycle),
      .ctrl_dly_phase        (ctrl_dly_phase),
      .ctrl_dly_desc         (ctrl_dly_desc),
      .dly_corr_valid        (dly_corr_valid),
      .dly_corr_beat         (dly_corr_beat),
      .dly_regs_corrected    (dly_regs_corrected),
      .dly_regs_uncorrectable(dly_regs_uncorrectable)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Fault injection
  // ==========================================================================

  typedef struct {
    int unsigned when;
    int unsigned bank;
    int unsigned row;
    int unsigned bit_index;
  } flip_t;

  flip_t flips[$];

  // Each tile looks for its own requests, since the macro path needs
  // constant indices.
  for (genvar b = 0; b < 2; b++) begin : g_flip_bank
    for (genvar r = 0; r < ROWS; r++) begin : g_flip_row
      for (genvar c = 0; c < COLS; c++) begin : g_flip_col
        always @(negedge clk) begin
          foreach (flips[i]) begin
            if (flips[i].when == ctrl_dly_cycle && flips[i].bank == b && flips[i].row / M.depth == r &&
                flips[i].bit_index / M.width == c) begin
              u_dut.g_bank[b].u_ram.g_macro.g_row[r].g_col[c].u_tile.g_macro.u_macro.flip_bit(
                  flips[i].row % M.depth, flips[i].bit_index % M.width);
            end
          end
        end
      end
    end
  end

  // A request is applied in the cycle after it is made, once the write it
  // aims at has happened, and dropped at the end of that cycle.
  always @(posedge clk) begin
    for (int i = flips.size() - 1; i >= 0; i--) begin
      if (flips[i].when == ctrl_dly_cycle) flips.delete(i);
    end
  end

  // ==========================================================================
  // Stimulus classes
  // ==========================================================================

  class marker_item;
    rand int unsigned       gap;
    rand int                lead;
    rand bit          [2:0] phase;
    rand slot_desc_t        desc;
    int unsigned            stamp;
    int unsigned            issue;

    constraint c_gap {
      gap dist {
        [  2 :   6] := 1,
        [220 : 300] := 6,
        288         := 3
      };
    }
    constraint c_lead {lead inside {[-300 : 1100]};}
  endclass

  class marker_plan;
    marker_item items[$];

    // Stamps rise, issues follow stamp order, each issue is at most 1,100
    // cycles after its stamp, and at most eight markers wait at any time.
    function void build(int unsigned first_stamp, int unsigned now);
      int unsigned stamp;
      int unsigned last_issue;
      items.delete();
      stamp = first_stamp;
      last_issue = now;
      for (int unsigned i = 0; i < MARKERS; i++) begin
        marker_item  m = new();
        int unsigned waiting;
        if (!m.randomize()) $fatal(1, "randomize failed");
        stamp   = stamp + m.gap;
        m.stamp = stamp;
        m.issue = (int'(stamp) + m.lead > int'(last_issue)) ? stamp + m.lead : last_issue + 1;
        if (m.issue > stamp + 1100) m.issue = stamp + 1100;
        waiting = 0;
        foreach (items[j]) begin
          if (items[j].stamp + DELAY_CYCLES > m.issue) waiting++;
        end
        if (waiting >= 8 || m.issue <= last_issue) begin
          stamp   = stamp + 300;
          m.stamp = stamp;
          m.issue = stamp;
        end
        last_issue = m.issue;
        items.push_back(m);
      end
    endfunction
  endclass

  // ==========================================================================
  // Model and scoreboard
  // ==========================================================================

  class line_model;
    sample_beat_t       history     [STAMPS];
    bit                 marked      [STAMPS];
    bit           [2:0] phase_of    [STAMPS];
    slot_desc_t         desc_of     [STAMPS];
    bit                 word_unc    [STAMPS] [WORDS];
    int unsigned        first_valid;
    bit                 started;
    bit           [2:0] phase;

    function void restart();
      started = 0;
      phase   = 0;
      foreach (marked[i]) marked[i] = 0;
      foreach (word_unc[i, w]) word_unc[i][w] = 0;
    endfunction

    function automatic cplx_t lane_sample(int unsigned stamp, int unsigned lane);
      return history[stamp%STAMPS].sample[lane];
    endfunction

    // Expected output in the cycle whose counter value is now
    // Lanes of a word with two flips hold whatever the decoder gives, so only
    // their unc flag is checked.
    function automatic void expect_beat(int unsigned now, output bit valid, output slot_beat_t beat,
                                        output bit [LANES-1:0] dont_care);
      int unsigned stamp;
      beat = '0;
      dont_care = '0;
      stamp = (now + STAMPS - DELAY_CYCLES) % STAMPS;
      valid = started && ((now + STAMPS - first_valid) % STAMPS) >= DELAY_CYCLES &&
          ((now + STAMPS - first_valid) % STAMPS) < STAMPS / 2;
      if (marked[stamp]) begin
        phase = phase_of[stamp];
        beat.slot_start = valid;
        beat.desc = desc_of[stamp];
      end
      for (int unsigned l = 0; l < LANES; l++) begin
        int unsigned src;
        int unsigned lane;
        src                 = (stamp + (phase + l) / LANES) % STAMPS;
        lane                = (phase + l) % LANES;
        beat.beat.sample[l] = history[src].sample[lane];
        beat.beat.sat[l]    = history[src].sat[lane];
        beat.beat.unc[l]    = history[src].unc[lane] | word_unc[src][lane/2];
        dont_care[l]        = word_unc[src][lane/2];
      end
    endfunction
  endclass

  line_model   model = new();
  marker_plan  plan = new();
  int unsigned errors;
  int unsigned checked_beats;
  int unsigned checked_starts;
  int unsigned expect_corrected;
  int unsigned expect_uncorrectable;
  int unsigned seen_corrected;
  int unsigned seen_uncorrectable;
  bit          checking;

  always @(posedge clk) begin
    bit                       want_valid;
    slot_beat_t               want;
    bit           [LANES-1:0] dont_care;
    sample_beat_t             got;
    if (rst_n && checking) begin
      model.expect_beat(ctrl_dly_cycle, want_valid, want, dont_care);
      got = dly_corr_beat.beat;
      for (int unsigned l = 0; l < LANES; l++) begin
        if (dont_care[l]) begin
          got.sample[l] = want.beat.sample[l];
          got.sat[l] = want.beat.sat[l];
        end
      end
      if (dly_corr_valid !== want_valid) begin
        if (errors < 20)
          $error("cycle %0d: valid %b, expected %b", ctrl_dly_cycle, dly_corr_valid, want_valid);
        errors++;
      end else if (want_valid) begin
        checked_beats++;
        if (got !== want.beat) begin
          if (errors < 20)
            $error("cycle %0d: beat %h, expected %h", ctrl_dly_cycle, got, want.beat);
          errors++;
        end
        if (dly_corr_beat.slot_start !== want.slot_start) begin
          if (errors < 20)
            $error(
                "cycle %0d: slot start %b, expected %b",
                ctrl_dly_cycle,
                dly_corr_beat.slot_start,
                want.slot_start
            );
          errors++;
        end else if (want.slot_start) begin
          checked_starts++;
          if (dly_corr_beat.desc !== want.desc) begin
            $error("cycle %0d: descriptor %h, expected %h", ctrl_dly_cycle, dly_corr_beat.desc,
                   want.desc);
            errors++;
          end
        end
      end
      seen_corrected += dly_regs_corrected;
      seen_uncorrectable += dly_regs_uncorrectable;
    end
  end

  // ==========================================================================
  // Drivers
  // ==========================================================================

  always @(posedge clk) begin
    ctrl_dly_cycle <= ctrl_dly_cycle + 1'b1;
  end

  // Input history is recorded against the stamp the beat carries
  always @(posedge clk) begin
    if (rst_n && cond_dly_valid) begin
      model.history[ctrl_dly_cycle] = cond_dly_beat;
      if (!model.started) begin
        model.started = 1;
        model.first_valid = ctrl_dly_cycle;
      end
    end
  end

  task automatic random_beat();
    sample_beat_t beat;
    for (int unsigned l = 0; l < LANES; l++) begin
      beat.sample[l].re = SAMPLE_W'($urandom);
      beat.sample[l].im = SAMPLE_W'($urandom);
      beat.sat[l] = ($urandom % 50) == 0;
      beat.unc[l] = ($urandom % 80) == 0;
    end
    cond_dly_beat <= beat;
  endtask

  // Flip one or two bits of the word holding lanes 2w and 2w + 1 of the beat
  // written at the next edge, which is read back 1,147 cycles later.
  task automatic inject(int unsigned word, int unsigned count, int unsigned stamp);
    int unsigned ptr;
    int unsigned first_bit;
    int unsigned second_bit;
    ptr = u_dut.write_ptr_q;
    first_bit = $urandom % WORD_CODE_W;
    second_bit = (first_bit + 1 + $urandom % (WORD_CODE_W - 1)) % WORD_CODE_W;
    flips.push_back('{(stamp + 2) % STAMPS, ptr % 2, ptr / 2, word * WORD_CODE_W + first_bit});
    if (count == 2) begin
      flips.push_back('{(stamp + 2) % STAMPS, ptr % 2, ptr / 2, word * WORD_CODE_W + second_bit});
      model.word_unc[stamp][word] = 1;
    end
  endtask

  // Stimulus changes on the falling edge, where the counter already holds
  // the stamp that the next rising edge gives the driven beat. A marker is
  // then seen in exactly the cycle it was planned for, in every simulator.
  task automatic run_epoch(int unsigned cycles, bit with_faults);
    int unsigned start_wait;
    int unsigned now;
    int unsigned next_marker;
    int unsigned fault_beats;
    start_wait = $urandom % 12;
    model.restart();
    repeat (start_wait) begin
      random_beat();
      @(negedge clk);
    end
    cond_dly_valid <= 1'b1;
    now = ctrl_dly_cycle;
    plan.build(now + ($urandom % 2 == 0 ? 0 : DELAY_CYCLES + 40), now - 1);
    next_marker = 0;
    fault_beats = 0;
    for (int unsigned t = 0; t < cycles; t++) begin
      int unsigned stamp_now;
      bit          issue_now;
      stamp_now = ctrl_dly_cycle;
      random_beat();

      // One write of the strobe per cycle, because the coverage build
      // applies two nonblocking writes to one signal in one time step in
      // source order.
      issue_now = next_marker < plan.items.size() &&
          ((stamp_now - plan.items[next_marker].issue) % STAMPS) < STAMPS / 2;
      ctrl_dly_slot_start <= issue_now;
      if (issue_now) begin
        marker_item m = plan.items[next_marker];
        ctrl_dly_slot_cycle <= CYCLE_W'(m.stamp);
        ctrl_dly_phase      <= m.phase;
        ctrl_dly_desc       <= m.desc;
        model.marked[m.stamp%STAMPS]   = 1;
        model.phase_of[m.stamp%STAMPS] = m.phase;
        model.desc_of[m.stamp%STAMPS]  = m.desc;
        next_marker++;
      end

      // Faults on written beats that will still be read in this epoch
      // The first valid beat always gets a single flip. It is presented at
      // t = 0 and written at the edge that ends t = 1.
      if (with_faults && (t == 1 || (t > 20 && t + DELAY_CYCLES + 20 < cycles && ($urandom % 40) == 0))) begin
        int unsigned kind;
        int unsigned word;
        int unsigned written;
        kind = t == 1 ? 1 : 1 + $urandom % 2;
        word = $urandom % WORDS;
        written = (stamp_now + STAMPS - 1) % STAMPS;
        if ((written + STAMPS - model.first_valid) % STAMPS < STAMPS / 2) begin
          inject(word, kind, written);
          if (kind == 1) expect_corrected++;
          else expect_uncorrectable++;
          fault_beats++;
        end
      end
      @(negedge clk);
    end
    ctrl_dly_slot_start <= 1'b0;
    $display("epoch: %0d markers issued, %0d faults", next_marker, fault_beats);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    errors = 0;
    checking = 0;
    rst_n = 1'b0;
    cond_dly_valid = 1'b0;
    cond_dly_beat = '0;
    ctrl_dly_cycle = CYCLE_W'(STAMPS - 3000 + $urandom % 1000);
    ctrl_dly_slot_start = 1'b0;
    ctrl_dly_slot_cycle = '0;
    ctrl_dly_phase = '0;
    ctrl_dly_desc = '0;
    repeat (4) @(negedge clk);
    rst_n <= 1'b1;
    checking = 1;

    // Long epoch with faults, then a reset in mid-traffic and two more
    run_epoch(9000, 1);
    for (int unsigned e = 1; e < EPOCHS; e++) begin
      rst_n <= 1'b0;
      cond_dly_valid <= 1'b0;
      repeat (1 + $urandom % 3) @(negedge clk);
      rst_n <= 1'b1;
      run_epoch(6000 + $urandom % 2000, e == EPOCHS - 1);
    end

    $display("checked %0d beats and %0d slot starts", checked_beats, checked_starts);
    $display("corrected %0d of %0d, uncorrectable %0d of %0d", seen_corrected, expect_corrected,
             seen_uncorrectable, expect_uncorrectable);
    if (seen_corrected != expect_corrected || seen_uncorrectable != expect_uncorrectable) begin
      $error("ECC event counts differ");
      errors++;
    end
    if (errors == 0 && checked_starts > 40 && checked_beats > 15000) begin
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
