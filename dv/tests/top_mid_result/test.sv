// ============================================================================
// test.sv : last midamble's estimate taken before the next sync
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario sc = new(env.seed);
      int             coef_id[int][int];
      logic    [31:0] est_done;

      // N_data 65 puts one data slot and the sync between the midamble and
      // the next pair, the shortest gap the schedule allows
      sc.n_data = 65;
      if (!sc.imp.randomize() with {
            irr_decidb inside {[150 : 244]};
            snr_db == 35;
            n_echo <= 1;
            pn_linewidth_hz <= 100;
          })
        $fatal(1, "impairment constraints failed");
      sc.imp.apply(sc.channel);
      void'(sc.add_sf(sc.rng.range(0, 5)));
      void'(sc.add_sf(sc.rng.range(0, 5)));
      sc.build();

      env.start(sc);
      env.power_on_reset();
      env.configure();
      env.play();
      env.drain();

      // Data symbols 0 to 63 use the preamble's set and symbol 64 the
      // midamble's, whose id follows
      foreach (amr_tb_eq_probe::symbols[i]) begin
        slot_desc_t d = amr_tb_eq_probe::symbols[i].desc;
        if (d.slot_type == SLOT_DATA) coef_id[d.sf_seq][d.data_index] = d.coef_id;
      end
      foreach (coef_id[sf]) begin
        if (coef_id[sf].size() != sc.n_data) begin
          env.sb.fail($sformatf("superframe %0d: %0d data symbols equalized", sf,
                                coef_id[sf].size()));
          continue;
        end
        for (int j = 1; j < 64; j++)
        if (coef_id[sf][j] != coef_id[sf][0])
          env.sb.fail($sformatf("superframe %0d: symbol %0d uses set %0d, symbol 0 set %0d", sf,
                                j, coef_id[sf][j], coef_id[sf][0]));
        $display("superframe %0d: data symbols 0 to 63 under set %0d, symbol 64 under set %0d",
                 sf, coef_id[sf][0], coef_id[sf][64]);
        if (coef_id[sf][64] != ((coef_id[sf][63] + 1) & 3))
          env.sb.fail($sformatf("superframe %0d: symbol 64 uses set %0d after set %0d", sf,
                                coef_id[sf][64], coef_id[sf][63]));
      end
      if (coef_id.size() != 2) env.sb.fail($sformatf("%0d superframes equalized", coef_id.size()));
      env.apb.read(count_addr(3), est_done);
      $display("EST_DONE %0d", est_done);
    endtask
  endclass
endpackage
