// ============================================================================
// test.sv : header at a gain where data just reaches full scale
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  class amr_test;
    static function int largest_code(amr_model_stream st, longint first, longint count);
      int code = 0;
      for (longint n = first; n < first + count; n++) begin
        if (st.adc_i[n] > code) code = st.adc_i[n];
        if (-st.adc_i[n] > code) code = -st.adc_i[n];
        if (st.adc_q[n] > code) code = st.adc_q[n];
        if (-st.adc_q[n] > code) code = -st.adc_q[n];
      end
      return code;
    endfunction

    static task run(amr_tb_env env);
      amr_tb_scenario      sc = new(env.seed);
      amr_model_superframe sf;
      amr_model_symbol     header;
      real                 data_peak = 0.0;
      real                 header_peak;
      real                 other_peak = 0.0;
      int                  data_code = 0;
      int                  windows = 0;

      sf = amr_tb_scenario_checks::noise_free_superframe(sc, 64);

      // Gain that puts the largest data sample at the edge, counting the
      // magnitude after the corrector
      foreach (sf.sym[i]) begin
        real peak = amr_tb_scenario_checks::symbol_peak(sc.channel, sf.sym[i], 1);
        case (sf.sym[i].kind)
          KIND_DATA: if (peak > data_peak) data_peak = peak;
          KIND_HDR: begin
            header = sf.sym[i];
            header_peak = peak;
          end
          default: if (peak > other_peak) other_peak = peak;
        endcase
      end
      amr_tb_scenario_checks::data_peak_at(sc, data_peak);
      sc.build();
      $display("modulation %0d: data back-off %.2f dB per rail", sf.modulation,
               sc.channel.backoff_db);
      $display("header peak %.2f dB below the largest data sample, other known symbols %.2f dB",
               20.0 * $log10(data_peak / header_peak), 20.0 * $log10(data_peak / other_peak));

      // No converter sample of the superframe saturated
      foreach (sf.sym[i]) begin
        longint count = longint'(sf.sym[i].n_slots) * N_SLOT;
        if (sf.sym[i].kind == KIND_DATA) begin
          int code = largest_code(sc.stream, sf.sym[i].start, count);
          if (code > data_code) data_code = code;
        end
        if (sc.stream.sat_in(sf.sym[i].start, count))
          env.sb.fail($sformatf("%s symbol %0d holds a saturated sample", sf.sym[i].kind.name(), i));
      end
      $display("largest data code %0d, largest header code %0d", data_code,
               largest_code(sc.stream, header.start, N_SLOT));

      // Run
      amr_tb_scenario_checks::play_hard_checked(env, sc);

      // The header passes, and no window of the superframe is flagged
      amr_tb_scenario_checks::one_header_passed(env);
      foreach (amr_tb_timing_log::windows[i]) begin
        amr_tb_window_mark w = amr_tb_timing_log::windows[i];
        if (w.sf_seq != 0 || !(w.slot_type inside {SLOT_CE, SLOT_HDR, SLOT_DATA})) continue;
        windows++;
        if (w.flagged)
          env.sb.fail($sformatf("%s window %0d flagged", w.slot_type.name(), w.data_index));
      end
      if (windows != 2 + sc.n_data)
        env.sb.fail($sformatf("%0d CE, header and data windows seen, expected %0d", windows,
                              2 + sc.n_data));
    endtask
  endclass
endpackage
