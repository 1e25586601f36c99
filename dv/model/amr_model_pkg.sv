// ============================================================================
// amr_model_pkg.sv : double-precision reference model of the receiver
// ============================================================================

package amr_model_pkg;

  `include "amr_model_math.svh"
  `include "amr_model_seq.svh"
  `include "amr_model_tx.svh"
  `include "amr_model_channel.svh"
  `include "amr_model_coarse.svh"
  `include "amr_model_rx.svh"

endpackage
