// ============================================================================
// test.sv : header with data at the converter's full scale
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario      sc = new(env.seed);
      amr_model_superframe sf;
      real                 data_peak = 0.0;
      real                 header_peak;

      sf = amr_tb_scenario_checks::noise_free_superframe(sc, 64);

      // Gain that puts the largest data rail at the edge
      foreach (sf.sym[i]) begin
        real peak = amr_tb_scenario_checks::symbol_peak(sc.channel, sf.sym[i], 0);
        if (sf.sym[i].kind == KIND_DATA && peak > data_peak) data_peak = peak;
        if (sf.sym[i].kind == KIND_HDR) header_peak = peak;
      end
      amr_tb_scenario_checks::data_peak_at(sc, data_peak);
      sc.build();
      $display("modulation %0d: data back-off %.2f dB per rail, header peak %.2f dB below",
               sf.modulation, sc.channel.backoff_db, 20.0 * $log10(data_peak / header_peak));

      // No converter sample of the superframe saturated
      foreach (sf.sym[i]) begin
        if (sc.stream.sat_in(sf.sym[i].start, longint'(sf.sym[i].n_slots) * N_SLOT))
          env.sb.fail($sformatf("%s symbol %0d holds a saturated sample", sf.sym[i].kind.name(), i));
      end

      // Run
      amr_tb_scenario_checks::play_hard_checked(env, sc);
      amr_tb_scenario_checks::one_header_passed(env);
    endtask
  endclass
endpackage
