// ============================================================================
// amr_corr_nco.sv : phase-continuous eight-lane NCO
// ============================================================================

module amr_corr_nco
  import amr_pkg::*;
#(
    parameter int unsigned TRIG_W = 17
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_valid,
    input  logic        [ NCO_W-1:0] in_step,
    output logic signed [TRIG_W-1:0] out_cos [LANES],
    output logic signed [TRIG_W-1:0] out_sin [LANES]
);

  // The table is addressed by the top PHASE_W bits of each lane phase. The
  // accumulator starts half a table step up, so the truncation rounds.
  localparam int unsigned PHASE_W = 12;
  localparam int unsigned OCTANT_W = PHASE_W - 3;
  localparam int unsigned INDEX_W = OCTANT_W + 1;
  localparam int unsigned QUADRANT_W = 2;
  localparam int unsigned MAG_W = 16;
  localparam logic [NCO_W-1:0] ACCUM_START = NCO_W'(1) << (NCO_W - PHASE_W - 1);

  logic [  NCO_W-1:0] multiple_q[LANES];
  logic [  NCO_W-1:0] step_q;
  logic               valid_q;
  logic [  NCO_W-1:0] accum_q;
  logic [PHASE_W-1:0] phase_q   [LANES];

  // ==========================================================================
  // Lane multiples of the step
  // ==========================================================================

  always_ff @(posedge clk) begin
    multiple_q[0] <= '0;
    multiple_q[1] <= in_step;
    multiple_q[2] <= in_step << 1;
    multiple_q[3] <= (in_step << 1) + in_step;
    multiple_q[4] <= in_step << 2;
    multiple_q[5] <= (in_step << 2) + in_step;
    multiple_q[6] <= (in_step << 2) + (in_step << 1);
    multiple_q[7] <= (in_step << 3) - in_step;
    step_q        <= in_step;
  end

  // ==========================================================================
  // Accumulator
  // ==========================================================================

  // accum_q is the phase of lane 0 of the beat whose multiples are held, and
  // it advances by eight steps of that beat, so a new step starts from the
  // phase the old one reached.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      accum_q <= ACCUM_START;
    end else begin
      valid_q <= in_valid;
      if (valid_q) begin
        accum_q <= accum_q + (step_q << LANE_W);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      phase_q[l] <= PHASE_W'((accum_q + multiple_q[l]) >> (NCO_W - PHASE_W));
    end
  end

  // ==========================================================================
  // Octant folding and table
  // ==========================================================================

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic        [QUADRANT_W-1:0] quadrant;
    logic                         upper_octant;
    logic        [   INDEX_W-1:0] index;
    logic        [     MAG_W-1:0] cos_mag;
    logic        [     MAG_W-1:0] sin_mag;
    logic signed [    TRIG_W-1:0] cos_fold;
    logic signed [    TRIG_W-1:0] sin_fold;

    assign quadrant = phase_q[l][PHASE_W-1-:QUADRANT_W];
    assign upper_octant = phase_q[l][OCTANT_W];
    assign index = upper_octant ? INDEX_W'(1 << OCTANT_W) - INDEX_W'(phase_q[l][OCTANT_W-1:0]) :
        INDEX_W'(phase_q[l][OCTANT_W-1:0]);

    amr_corr_sincos_table u_table (
        .index  (index),
        .cos_mag(cos_mag),
        .sin_mag(sin_mag)
    );

    assign cos_fold = $signed(TRIG_W'(upper_octant ? sin_mag : cos_mag));
    assign sin_fold = $signed(TRIG_W'(upper_octant ? cos_mag : sin_mag));

    always_ff @(posedge clk) begin
      case (quadrant)
        2'd0: begin
          out_cos[l] <= cos_fold;
          out_sin[l] <= sin_fold;
        end
        2'd1: begin
          out_cos[l] <= -sin_fold;
          out_sin[l] <= cos_fold;
        end
        2'd2: begin
          out_cos[l] <= -cos_fold;
          out_sin[l] <= -sin_fold;
        end
        default: begin
          out_cos[l] <= sin_fold;
          out_sin[l] <= -cos_fold;
        end
      endcase
    end
  end

endmodule
