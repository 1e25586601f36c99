// ============================================================================
// test.sv : syncs over equal paths found in TRACK, HOLDOVER and SEARCH
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  `include "amr_tb_sync_count.svh"
  `include "amr_tb_equal_paths.svh"

  class amr_test;
    // Eight superframes over a drawn channel of two paths of equal level,
    // with HOLDOVER_MAX 1. After superframe 2 one superframe of noise is
    // carried in HOLDOVER, so the sync of superframe 3 is found there.
    // After superframe 4 two superframes and four slots of noise lose the
    // lock, so the sync of superframe 5 is found in SEARCH.
    static task run(amr_tb_env env);
      amr_tb_scenario sc = new(env.seed);
      longint         period;

      amr_tb_equal_paths::setup(sc);
      amr_tb_equal_paths::channel(sc, 0);
      period = longint'(5 + sc.n_data) * N_SLOT;
      amr_tb_equal_paths::add(sc, ST_SEARCH);
      amr_tb_equal_paths::add(sc, ST_TRACK);
      amr_tb_equal_paths::add(sc, ST_TRACK);
      sc.add_gap(period);
      amr_tb_equal_paths::add(sc, ST_HOLDOVER);
      amr_tb_equal_paths::add(sc, ST_TRACK);
      sc.add_gap(2 * period + 4 * N_SLOT);
      amr_tb_equal_paths::add(sc, ST_SEARCH);
      amr_tb_equal_paths::add(sc, ST_TRACK);
      amr_tb_equal_paths::add(sc, ST_TRACK);
      sc.build();

      // The model must carry one superframe in each gap and lose the lock
      // in the second
      if (sc.rx.held.size() != 2 || sc.rx.holdover_losses != 1)
        $fatal(1, "model carries %0d superframes in holdover and loses lock %0d times",
               sc.rx.held.size(), sc.rx.holdover_losses);

      env.sc = sc;
      amr_tb_equal_paths::play(env, 1);
      amr_tb_equal_paths::check(env);
    endtask
  endclass
endpackage
