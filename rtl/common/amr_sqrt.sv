// ============================================================================
// amr_sqrt.sv : pipelined integer square root
// ============================================================================

module amr_sqrt #(
    parameter int unsigned IN_W = 32
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    input  logic [      IN_W-1:0] in_x,
    output logic                  out_valid,
    output logic [(IN_W+1)/2-1:0] out_root
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned ROOT_W = (IN_W + 1) / 2;
  localparam int unsigned X_W = 2 * ROOT_W;
  localparam int unsigned REM_W = ROOT_W + 2;
  localparam int unsigned LATENCY = ROOT_W;

  // ==========================================================================
  // Valid pipeline
  // ==========================================================================

  logic [LATENCY-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], in_valid};
    end
  end

  assign out_valid = valid_q[LATENCY-1];

  // ==========================================================================
  // Digit recurrence
  // ==========================================================================

  // Stage i takes operand bits 2(ROOT_W-1-i) and up, and settles one root
  // bit. The remainder never exceeds twice the partial root.
  logic [   X_W-1:0] x_stage   [ROOT_W+1];
  logic [ REM_W-1:0] rem_stage [ROOT_W+1];
  logic [ROOT_W-1:0] root_stage[ROOT_W+1];
  logic [   X_W-1:0] x_q       [  ROOT_W];
  logic [ REM_W-1:0] rem_q     [  ROOT_W];
  logic [ROOT_W-1:0] root_q    [  ROOT_W];
  logic [ROOT_W-1:0] stage_en;

  assign stage_en = {valid_q[ROOT_W-2:0], in_valid};

  if (X_W > IN_W) begin : g_pad
    assign x_stage[0] = {1'b0, in_x};
  end else begin : g_even
    assign x_stage[0] = in_x;
  end

  assign rem_stage[0]  = '0;
  assign root_stage[0] = '0;

  for (genvar i = 0; i < ROOT_W; i++) begin : g_digit
    logic [REM_W-1:0] rem_shift;
    logic [REM_W-1:0] trial;
    logic [  REM_W:0] diff;

    assign rem_shift = {rem_stage[i][REM_W-3:0], x_stage[i][2*(ROOT_W-1-i)+:2]};
    assign trial = {root_stage[i], 2'b01};
    assign diff = {1'b0, rem_shift} - {1'b0, trial};

    always_ff @(posedge clk) begin
      if (stage_en[i]) begin
        x_q[i]    <= x_stage[i];
        rem_q[i]  <= diff[REM_W] ? rem_shift : diff[REM_W-1:0];
        root_q[i] <= {root_stage[i][ROOT_W-2:0], !diff[REM_W]};
      end
    end

    assign x_stage[i+1]    = x_q[i];
    assign rem_stage[i+1]  = rem_q[i];
    assign root_stage[i+1] = root_q[i];
  end

  assign out_root = root_q[ROOT_W-1];

endmodule
