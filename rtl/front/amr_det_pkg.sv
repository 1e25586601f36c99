// ============================================================================
// amr_det_pkg.sv : frame detector widths and internal types
// ============================================================================

package amr_det_pkg;

  import amr_pkg::*;

  // ==========================================================================
  // Widths and constants
  // ==========================================================================

  localparam int unsigned XC_W = 12;
  localparam int unsigned METRIC_W = 16;
  localparam int unsigned METRIC_SHIFT = 8;
  localparam int unsigned PSUM_W = METRIC_W + 2;
  localparam int unsigned PERIOD_BEATS = SYNC_SEG_LEN / LANES;
  localparam int unsigned HALF_BEATS = PERIOD_BEATS / 2;
  localparam int unsigned PEAK_SIDE = 20;
  localparam int unsigned PEAK_NEAR = 15;
  localparam int unsigned FILL_LATE = 2;
  localparam int unsigned ACC_W = 32;

  // ==========================================================================
  // Types
  // ==========================================================================

  typedef struct packed {
    logic signed [XC_W-1:0] re;
    logic signed [XC_W-1:0] im;
  } xc_t;

  typedef struct packed {
    logic [CYCLE_W-1:0]  index;
    logic [LANE_W-1:0]   lane;
    logic [CYCLE_W-1:0]  end_stamp;
    logic [LANE_W-1:0]   end_lane;
    xc_t                 head;
    xc_t                 tail;
    logic [METRIC_W-1:0] metric;
  } det_peak_t;

endpackage
