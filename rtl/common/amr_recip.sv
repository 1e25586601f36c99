// ============================================================================
// amr_recip.sv : pipelined reciprocal, table seed and Newton step
// ============================================================================

module amr_recip #(
    parameter int unsigned IN_W  = 32,
    parameter int unsigned OUT_W = 18
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  logic [ IN_W-1:0] in_x,
    output logic             out_valid,
    output logic [OUT_W-1:0] out_mant,
    output logic [      5:0] out_shift
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  // An 8-bit seed index (error below 2^-9) is enough for OUT_W up to 18,
  // because one Newton step squares the seed error.
  localparam int unsigned SEED_IDX = 8;
  localparam int unsigned SEED_W = 12;
  localparam int unsigned SEEDS = 1 << SEED_IDX;
  localparam int unsigned FRAC = OUT_W + 5;
  localparam int unsigned PROD_FRAC = FRAC + SEED_W;
  localparam int unsigned ROUND_SH = PROD_FRAC - (OUT_W - 1);
  localparam int unsigned POS_W = unsigned'($clog2(IN_W));
  localparam int unsigned LATENCY = 7;

  // Reciprocal of each interval midpoint 1 + (k + 0.5) / SEEDS, in Q0.SEED_W
  function automatic logic [SEEDS*SEED_W-1:0] seed_table();
    logic [SEEDS*SEED_W-1:0] table_bits;
    longint unsigned divisor;
    for (int unsigned k = 0; k < SEEDS; k++) begin
      divisor = 2 * SEEDS + 2 * k + 1;
      table_bits[k*SEED_W+:SEED_W] =
          SEED_W'(((64'd1 << (SEED_W + SEED_IDX + 1)) + divisor / 2) / divisor);
    end
    return table_bits;
  endfunction

  localparam logic [SEEDS*SEED_W-1:0] SEED_TABLE = seed_table();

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
  // Stage 1: leading one
  // ==========================================================================

  logic [POS_W-1:0] lead_pos;
  logic [ IN_W-1:0] x_s1;
  logic [POS_W-1:0] shift_s1;
  logic             zero_s1;

  always_comb begin
    lead_pos = '0;
    for (int unsigned i = 0; i < IN_W; i++) begin
      if (in_x[i]) begin
        lead_pos = POS_W'(i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      x_s1     <= in_x;
      shift_s1 <= lead_pos;
      zero_s1  <= in_x == '0;
    end
  end

  // ==========================================================================
  // Stage 2: normalize to [1, 2)
  // ==========================================================================

  logic [ IN_W-1:0] x_norm;
  logic [   FRAC:0] mant_s2;
  logic [POS_W-1:0] shift_s2;
  logic             zero_s2;

  assign x_norm = x_s1 << (POS_W'(IN_W - 1) - shift_s1);

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      mant_s2  <= (FRAC + 1)'({x_norm, {(FRAC + 1) {1'b0}}} >> IN_W);
      shift_s2 <= shift_s1;
      zero_s2  <= zero_s1;
    end
  end

  // ==========================================================================
  // Stage 3: seed
  // ==========================================================================

  logic [SEED_IDX-1:0] seed_index;
  logic [  SEED_W-1:0] seed_s3;
  logic [      FRAC:0] mant_s3;
  logic [   POS_W-1:0] shift_s3;
  logic                zero_s3;

  assign seed_index = mant_s2[FRAC-1-:SEED_IDX];

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      seed_s3  <= SEED_TABLE[seed_index*SEED_W+:SEED_W];
      mant_s3  <= mant_s2;
      shift_s3 <= shift_s2;
      zero_s3  <= zero_s2;
    end
  end

  // ==========================================================================
  // Stage 4 to 6: y1 = y0 (2 - m y0)
  // ==========================================================================

  logic [PROD_FRAC:0] mant_seed;
  logic [     FRAC:0] error_s4;
  logic [ SEED_W-1:0] seed_s4;
  logic [  POS_W-1:0] shift_s4;
  logic               zero_s4;
  logic [     FRAC:0] corr_s5;
  logic [ SEED_W-1:0] seed_s5;
  logic [  POS_W-1:0] shift_s5;
  logic               zero_s5;
  logic [PROD_FRAC:0] recip_s6;
  logic [  POS_W-1:0] shift_s6;
  logic               zero_s6;

  assign mant_seed = (PROD_FRAC + 1)'(mant_s3) * (PROD_FRAC + 1)'(seed_s3);

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      error_s4 <= (FRAC + 1)'(mant_seed >> SEED_W);
      seed_s4  <= seed_s3;
      shift_s4 <= shift_s3;
      zero_s4  <= zero_s3;
    end
  end

  // 2 - m y0 is taken as the negation of m y0 in FRAC + 1 bits. This is
  // exact because the product lies within 2^-8 of one.
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      corr_s5  <= -error_s4;
      seed_s5  <= seed_s4;
      shift_s5 <= shift_s4;
      zero_s5  <= zero_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      recip_s6 <= (PROD_FRAC + 1)'(corr_s5) * (PROD_FRAC + 1)'(seed_s5);
      shift_s6 <= shift_s5;
      zero_s6  <= zero_s5;
    end
  end

  // ==========================================================================
  // Stage 7: rounding
  // ==========================================================================

  logic [OUT_W-1:0] recip_round;

  assign recip_round = OUT_W'((recip_s6 + ((PROD_FRAC + 1)'(1'b1) << (ROUND_SH - 1))) >> ROUND_SH);

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      out_mant  <= zero_s6 ? '1 : recip_round;
      out_shift <= zero_s6 ? '0 : 6'(shift_s6);
    end
  end

endmodule
