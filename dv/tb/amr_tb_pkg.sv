// ============================================================================
// amr_tb_pkg.sv : top-level testbench classes
// ============================================================================

package amr_tb_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;

  `include "amr_tb_regs.svh"
  `include "amr_tb_scenario.svh"
  `include "amr_tb_agents.svh"
  `include "amr_tb_scoreboard.svh"
  `include "amr_tb_evm.svh"
  `include "amr_tb_env.svh"
  `include "amr_tb_gain.svh"
  `include "amr_tb_dc.svh"
  `include "amr_tb_fade.svh"

endpackage
