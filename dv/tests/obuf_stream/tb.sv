// ============================================================================
// tb.sv : output buffer ordering, drops, backpressure and resets
// ============================================================================

`timescale 1ns / 1ps

package obuf_stream_pkg;
  import amr_pkg::*;

  // ==========================================================================
  // Symbol transaction
  // ==========================================================================

  class obuf_symbol;
    rand int unsigned beats_sel;
    rand bit          marker;
    int unsigned      tag;
    int unsigned      beats;
    llr_beat_t        beat      [$];

    constraint c_beats {
      beats_sel dist {
        0 := 4,
        1 := 3,
        2 := 1,
        3 := 1,
        4 := 1,
        5 := 1
      };
    }
    constraint c_marker {
      marker dist {
        1 := 1,
        0 := 12
      };
    }

    function void post_randomize();
      int unsigned lengths[6] = '{23, 45, 89, 133, 178, 222};
      axis_user_t  info;
      beats             = marker ? 0 : lengths[beats_sel];
      info              = '0;
      info.sf_seq       = 8'(tag >> 10);
      info.data_index   = 10'(tag);
      info.modulation   = mod_e'(beats_sel);
      info.sym_erased   = ($urandom_range(0, 9) == 0);
      info.est_rejected = ($urandom_range(0, 9) == 0);
      beat.delete();
      for (int unsigned b = 0; b < (marker ? 1 : beats); b++) begin
        llr_beat_t x;
        x.user       = info;
        x.user.first = (b == 0);
        x.last       = marker || (b == beats - 1);
        for (int unsigned w = 0; w < AXIS_DATA_W / 32; w++) begin
          x.data[w*32+:32] = $urandom();
        end
        x.user.erase = {$urandom(), $urandom()};
        if (info.sym_erased) begin
          x.data       = '0;
          x.user.erase = '1;
        end
        beat.push_back(x);
      end
    endfunction
  endclass

endpackage

module tb;
  import amr_pkg::*;
  import obuf_stream_pkg::*;

  localparam int unsigned WATCHDOG = 400000;

  logic                        clk;
  // Low from the start with no edge, so no reset edge clears the random
  // start state before the first clock edge
  logic                        rst_n = 1'b0;
  logic                        soft_rst;
  logic                        dmp_obuf_valid;
  llr_beat_t                   dmp_obuf_beat;
  logic      [SYM_BEATS_W-1:0] dmp_obuf_sym_beats;
  logic                        m_axis_tvalid;
  logic                        m_axis_tready;
  logic      [AXIS_DATA_W-1:0] m_axis_tdata;
  logic      [AXIS_USER_W-1:0] m_axis_tuser;
  logic                        m_axis_tlast;
  logic                        obuf_regs_delivered;
  logic                        obuf_regs_dropped;

  amr_out_buffer dut (.*);

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  obuf_symbol  sent                 [$];
  int unsigned errors = 0;
  int unsigned next_tag = 1;
  int unsigned markers = 0;
  int unsigned skipped = 0;
  int unsigned truncated = 0;
  int unsigned delivered = 0;
  int unsigned delivered_events = 0;
  int unsigned dropped_events = 0;
  int unsigned ready_percent = 100;
  bit          ready_hold = 1'b0;

  function automatic void fail(string text);
    errors++;
    if (errors < 20) $error("%s", text);
  endfunction

  llr_beat_t packet[$];

  function automatic void check_packet();
    axis_user_t  first_user = packet[0].user;
    int unsigned tag = {first_user.sf_seq, first_user.data_index};
    obuf_symbol  sym;
    bit          cut = 1'b0;
    // Symbols ahead of this one were dropped
    while (sent.size() != 0 && sent[0].tag != tag) begin
      void'(sent.pop_front());
      skipped++;
    end
    if (sent.size() == 0) begin
      fail($sformatf("packet with tag %0d not expected", tag));
      return;
    end
    sym = sent.pop_front();
    if (packet.size() != sym.beats) begin
      fail($sformatf("packet of %0d beats, expected %0d", packet.size(), sym.beats));
    end
    for (int unsigned b = 0; b < packet.size() && b < sym.beats; b++) begin
      axis_user_t user = packet[b].user;
      if (user.truncated) begin
        llr_beat_t x = sym.beat[b];
        cut              = 1'b1;
        x.data           = '0;
        x.user.erase     = '1;
        x.user.first     = 1'b0;
        x.user.truncated = 1'b1;
        if (b == 0) fail("first beat truncated");
        if (packet[b] != x) fail($sformatf("truncated beat %0d of tag %0d wrong", b, tag));
      end else begin
        if (cut) fail("untruncated beat after a truncated one");
        if (packet[b] != sym.beat[b]) fail($sformatf("beat %0d of tag %0d differs", b, tag));
      end
    end
    if (cut) truncated++;
    else delivered++;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_axis_tvalid && m_axis_tready) begin
        llr_beat_t x;
        x.data = m_axis_tdata;
        x.user = m_axis_tuser;
        x.last = m_axis_tlast;
        if (x.user.first && packet.size() != 0)
          fail("packet not closed delivered_before a first beat");
        packet.push_back(x);
        if (x.last) begin
          check_packet();
          packet.delete();
        end
      end
      if (obuf_regs_delivered) delivered_events++;
      if (obuf_regs_dropped) dropped_events++;
    end
  end

  // Random ready with hold windows
  always @(posedge clk) begin
    if (ready_hold) m_axis_tready <= 1'b0;
    else m_axis_tready <= $urandom_range(1, 100) <= ready_percent;
  end

  // ==========================================================================
  // Driver
  // ==========================================================================

  bit                          abort = 1'b0;
  logic                        next_valid = 1'b0;
  llr_beat_t                   next_beat = '0;
  logic      [SYM_BEATS_W-1:0] next_sym_beats = '0;

  // The tasks set the next beat after a rising edge and this process applies
  // it on the falling edge, with valid low where no beat was set. Tasks do
  // not write the inputs with nonblocking assignments, because the coverage
  // build applies two such writes to one signal in one time step in source
  // order, so a low written after a high could win.
  always @(negedge clk) begin
    dmp_obuf_valid     = next_valid;
    dmp_obuf_beat      = next_beat;
    dmp_obuf_sym_beats = next_sym_beats;
    next_valid         = 1'b0;
  end

  task automatic send(obuf_symbol sym, int unsigned gap_percent);
    if (!sym.marker) sent.push_back(sym);
    else markers++;
    for (int unsigned b = 0; b < sym.beat.size(); b++) begin
      while ($urandom_range(1, 100) <= gap_percent) @(posedge clk);
      if (abort) break;
      next_valid     = 1'b1;
      next_beat      = sym.beat[b];
      next_sym_beats = (b == 0) ? SYM_BEATS_W'(sym.beats) : SYM_BEATS_W'($urandom());
      @(posedge clk);
    end
  endtask

  // A fixed choice switches off the weights of its field first. The coverage
  // build's solver settles a dist on one drawn value before it solves, so
  // an equality on the same field fails whenever the draw differs.
  function automatic obuf_symbol make(bit allow_marker = 1'b1, int length_sel = -1);
    obuf_symbol sym = new();
    sym.tag = next_tag++;
    if (!allow_marker) sym.c_marker.constraint_mode(0);
    if (length_sel >= 0) sym.c_beats.constraint_mode(0);
    if (!sym.randomize() with {
          !allow_marker -> marker == 0;
          length_sel >= 0 -> beats_sel == length_sel;
        }) begin
      $fatal(1, "randomize failed");
    end
    return sym;
  endfunction

  task automatic traffic(int unsigned count, int unsigned gap_percent, int unsigned idle_max);
    for (int unsigned n = 0; n < count && !abort; n++) begin
      send(make(), gap_percent);
      repeat ($urandom_range(0, idle_max)) @(posedge clk);
    end
  endtask

  // Symbols of one superframe share a length and start at least 280 cycles
  // apart, as the tone stream allows.
  task automatic traffic_slotted(int unsigned groups);
    for (int unsigned g = 0; g < groups; g++) begin
      obuf_symbol first_sym = make(1'b0);
      for (int unsigned n = 0; n < 3; n++) begin
        obuf_symbol sym = make(1'b0, first_sym.beats_sel);
        fork
          send(sym, 17);
          repeat (280) @(posedge clk);
        join
      end
    end
  endtask

  task automatic drain();
    int unsigned quiet = 0;
    ready_hold    = 1'b0;
    ready_percent = 100;
    while (quiet < 300) begin
      @(posedge clk);
      quiet = m_axis_tvalid ? 0 : quiet + 1;
    end
  endtask

  // All sent symbols resolved and every drop counted
  task automatic account(string phase);
    skipped += sent.size();
    sent.delete();
    if (dropped_events != skipped + truncated + markers) begin
      fail($sformatf(
           "%s: %0d drop events, expected %0d skipped + %0d truncated + %0d markers",
           phase,
           dropped_events,
           skipped,
           truncated,
           markers
           ));
    end
    if (delivered_events != delivered) begin
      fail($sformatf("%s: %0d delivery events for %0d packets", phase, delivered_events, delivered
           ));
    end
    $display("%s: delivered %0d, skipped %0d, truncated %0d, markers %0d", phase, delivered,
             skipped, truncated, markers);
  endtask

  task automatic clear_counts();
    skipped          = 0;
    truncated        = 0;
    markers          = 0;
    delivered        = 0;
    delivered_events = 0;
    dropped_events   = 0;
  endtask

  initial begin
    int unsigned delivered_before;

    soft_rst       = 1'b0;
    dmp_obuf_valid = 1'b0;
    m_axis_tready  = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Demapper rate in, full rate out, nothing may be dropped
    ready_percent = 100;
    traffic_slotted(6);
    drain();
    if (skipped != 0) fail("symbols dropped with the output always ready");
    account("full rate");

    // Random traffic under random backpressure
    ready_percent = 85;
    traffic(30, 25, 40);
    drain();
    account("random");

    // A stall as long as a midamble fills the four slots
    ready_hold = 1'b1;
    delivered_before = delivered;
    for (int n = 0; n < 6; n++) begin
      send(make(1'b0), 0);
      repeat (20) @(posedge clk);
    end
    repeat (1500) @(posedge clk);
    drain();
    if (delivered - delivered_before != 4)
      fail($sformatf("%0d of 6 delivered after a stall", delivered - delivered_before));
    account("stall");

    // Soft reset with a packet partly sent
    ready_percent = 30;
    fork
      traffic(6, 0, 5);
      begin
        while (!(m_axis_tvalid && m_axis_tready && !m_axis_tlast && packet.size() > 3)) begin
          @(posedge clk);
        end
        abort = 1'b1;
        soft_rst <= 1'b1;
        repeat (30) @(posedge clk);
        soft_rst <= 1'b0;
      end
    join
    abort = 1'b0;
    // First-cycle access after the soft reset
    traffic(4, 0, 10);
    drain();
    if (truncated == 0) fail("no packet truncated by the soft reset");
    account("soft reset");

    // Soft reset while a first beat waits for its handshake
    ready_hold = 1'b1;
    send(make(1'b0), 0);
    while (!m_axis_tvalid) @(posedge clk);
    soft_rst <= 1'b1;
    repeat (10) @(posedge clk);
    ready_hold = 1'b0;
    ready_percent = 50;
    repeat (400) @(posedge clk);
    soft_rst <= 1'b0;
    @(posedge clk);
    traffic(2, 5, 10);
    drain();
    account("soft reset at first beat");

    // Full reset in mid-packet, then a first-cycle access
    ready_percent = 60;
    fork
      traffic(4, 0, 5);
      begin
        while (!(m_axis_tvalid && packet.size() > 5)) @(posedge clk);
        abort = 1'b1;
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
      end
    join
    abort = 1'b0;
    packet.delete();
    sent.delete();
    clear_counts();
    ready_percent = 100;
    traffic_slotted(3);
    drain();
    if (skipped != 0 || delivered != 9) fail("traffic after the full reset incomplete");
    account("full reset");

    if (errors == 0) $display("TEST PASSED");
    else $error("obuf_stream: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
