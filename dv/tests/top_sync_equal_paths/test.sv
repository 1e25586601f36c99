// ============================================================================
// test.sv : back-to-back superframes over two paths of equal level
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  `include "amr_tb_sync_count.svh"
  `include "amr_tb_equal_paths.svh"

  class amr_test;
    // Seed 1 sends four superframes over paths of 0.3148 - 0.9365j and 1.0,
    // 131 samples apart, at an offset of -0.8186 subcarrier, where the
    // detector used to miss the syncs of superframes 1 to 3. Later seeds
    // send eight over a drawn channel of the same kind. Every sync must be
    // found once, the lock held and every superframe delivered whole.
    static task run(amr_tb_env env);
      amr_tb_scenario sc = new(env.seed);
      bit             fixed = $get_initial_random_seed() == 1;

      amr_tb_equal_paths::setup(sc);
      amr_tb_equal_paths::channel(sc, fixed);
      amr_tb_equal_paths::add(sc, ST_SEARCH);
      repeat (fixed ? 3 : 7) amr_tb_equal_paths::add(sc, ST_TRACK);
      sc.build();

      env.sc = sc;
      amr_tb_equal_paths::play(env, 0);
      amr_tb_equal_paths::check(env);
    endtask
  endclass
endpackage
