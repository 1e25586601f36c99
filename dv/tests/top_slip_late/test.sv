// ============================================================================
// test.sv : slip in the last data symbol, next superframe intact
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario      sc = new(env.seed);
      amr_model_superframe sf                 [3];

      sc.n_data = 6;
      sc.draw_impairments(35);
      foreach (sf[i]) sf[i] = sc.add_sf(MOD_QAM64);

      // The model marks the symbols within ten slots of the slip as free, which
      // would cover the next superframe, so its guard is cut to two slots
      sc.channel.slip_at   = sf[0].data_symbol(5).start + 1200;
      sc.rx_cfg.slip_guard = 2;
      sc.build();

      env.start(sc);
      env.power_on_reset();
      env.configure();
      env.play();
      env.drain();
    endtask
  endclass
endpackage
