// ============================================================================
// test.sv : re-timing that drops a pair's windows after a midamble
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  class amr_test;
    localparam logic [11:0] REG_LOG_DATA = 12'h018;
    localparam int LOG_DEPTH = 16;
    localparam int TONE_BEATS_READ = 280;
    localparam int SPACING_BOUND = 538;

    // Windows that the output buffer's guard must drop, from the window
    // starts at the aligner and the rule of the specification: window i + 2
    // goes when s(i + 1) + s(i + 2) < 538 + d(i) over the windows kept, and
    // a T2 goes with its T1
    static function int expected_drops(output string list);
      longint kept_cycle     [$];
      int     kept_lag       [$];
      bit     t1_dropped = 0;
      int     drops = 0;
      list = "";
      foreach (amr_tb_timing_log::windows[i]) begin
        amr_tb_window_mark w = amr_tb_timing_log::windows[i];
        bit                drop = 0;
        if (t1_dropped && w.slot_type == SLOT_PAIR2) drop = 1;
        else if (kept_cycle.size() >= 2 &&
                 w.cycle - kept_cycle[$-1] < SPACING_BOUND + kept_lag[$-1])
          drop = 1;
        t1_dropped = drop && w.slot_type == SLOT_PAIR;
        if (drop) begin
          drops++;
          list = {
            list, $sformatf(" %s of sf_seq %0d at %0d", w.slot_type.name(), w.sf_seq, w.cycle)
          };
        end else begin
          int lag = 0;
          if (kept_cycle.size() > 0)
            lag = kept_lag[$] + TONE_BEATS_READ - int'(w.cycle - kept_cycle[$]);
          kept_lag.push_back(lag > 0 ? lag : 0);
          kept_cycle.push_back(w.cycle);
        end
      end
      return drops;
    endfunction

    static task run(amr_tb_env env);
      int           expected;
      int           logged = 0;
      int           entries = 0;
      logic  [31:0] data;
      string        list;

      // Superframe 1 stops after its first 64 data symbols, where the old
      // grid places a midamble. The next sync is placed so that the new
      // pair starts 516 to 534 cycles after that midamble's slot, so that
      // its T1 window follows the old T2 by 260 to 278 cycles and breaks
      // the spacing rule.
      amr_tb_scenario_checks::retime_after_cut(env, 128, MOD_QAM16, 64, 1824, 1968);

      // Every window that the rule drops is counted, and logged
      expected = expected_drops(list);
      $display("windows dropped by the spacing rule: %0d (%s )", expected, list);
      if (expected == 0) env.sb.fail("no window broke the spacing rule, so nothing was tested");
      amr_tb_scenario_checks::expect_count(env, EVENT_WIN_DROPPED, "WIN_DROPPED", expected,
                                           expected);
      for (int i = 0; i < 4 * LOG_DEPTH; i++) begin
        env.apb.read(REG_LOG_DATA, data);
        if (!data[31]) break;
        entries++;
        if (int'(data[20:16]) == EVENT_WIN_DROPPED) logged++;
      end
      $display("log: %0d entries, %0d of WIN_DROPPED", entries, logged);
      if (logged == 0) env.sb.fail("no WIN_DROPPED entry in the error log");
    endtask
  endclass
endpackage
