// ============================================================================
// amr_fft_rotate.sv : rounding and twiddle multiply, four stages
// ============================================================================

module amr_fft_rotate
  import amr_pkg::*;
  import amr_fft_twiddle_pkg::*;
#(
    parameter int unsigned NUM   = LANES,
    parameter int unsigned IN_W  = 18,
    parameter int unsigned SHIFT = 2,
    parameter int unsigned GUARD = 2,
    parameter int unsigned TABLE = 0,
    parameter int unsigned MUL_W = 16,
    parameter int unsigned OUT_W = MUL_W + 1 + GUARD
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      flush,
    input  logic                      in_first,
    input  logic                      in_flag,
    input  logic [NUM-1:0][ IN_W-1:0] in_re,
    input  logic [NUM-1:0][ IN_W-1:0] in_im,
    output logic                      out_first,
    output logic                      out_flag,
    output logic [NUM-1:0][OUT_W-1:0] out_re,
    output logic [NUM-1:0][OUT_W-1:0] out_im
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned TABLE_STAGE1 = 0;
  localparam int unsigned TABLE_STAGE2 = 1;
  localparam int unsigned TABLE_STAGE3 = 2;
  localparam int unsigned TABLE_LANE = 3;

  localparam int unsigned TWIDDLE_W = TW_W / 2;
  localparam int unsigned PROD_W = MUL_W + TWIDDLE_W;
  localparam int unsigned ROUND_W = IN_W + 1;
  localparam int unsigned ROUND_BIAS = (SHIFT > 0) ? (1 << (SHIFT - 1)) - 1 : 0;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned DROP = TW_FRAC - GUARD;
  localparam int unsigned HALF = 1 << (DROP - 1);
  localparam logic signed [ROUND_W-1:0] LIMIT_HIGH = ROUND_W'((1 << (MUL_W - 1)) - 1);
  localparam logic signed [ROUND_W-1:0] LIMIT_LOW = -ROUND_W'(1 << (MUL_W - 1));

  logic [COUNT_W-1:0]                        count_q;
  logic [COUNT_W-1:0]                        count;
  logic [        3:0]                        first_q;
  logic                                      flag_s1;
  logic                                      flag_s2;
  logic                                      flag_s3;
  logic                                      flag_s4;
  logic [    NUM-1:0]                        sat;
  logic [    NUM-1:0][       1:0][MUL_W-1:0] rounded;
  logic [    NUM-1:0][ MUL_W-1:0]            round_re;
  logic [    NUM-1:0][ MUL_W-1:0]            round_im;
  logic [    NUM-1:0][  TW_W-1:0]            twiddle;

  logic [    NUM-1:0][ MUL_W-1:0]            data_re_s1;
  logic [    NUM-1:0][ MUL_W-1:0]            data_im_s1;
  logic [    NUM-1:0][  TW_W-1:0]            twiddle_s1;
  logic [    NUM-1:0][PROD_W-1:0]            prod_rr_s2;
  logic [    NUM-1:0][PROD_W-1:0]            prod_ii_s2;
  logic [    NUM-1:0][PROD_W-1:0]            prod_ri_s2;
  logic [    NUM-1:0][PROD_W-1:0]            prod_ir_s2;
  logic [    NUM-1:0][PROD_W-1:0]            sum_re_s3;
  logic [    NUM-1:0][PROD_W-1:0]            sum_im_s3;
  logic [    NUM-1:0][ OUT_W-1:0]            out_re_s4;
  logic [    NUM-1:0][ OUT_W-1:0]            out_im_s4;

  // ==========================================================================
  // Twiddle index and first marker
  // ==========================================================================

  assign count = in_first ? '0 : count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      first_q <= '0;
    end else if (flush) begin
      count_q <= '0;
      first_q <= '0;
    end else begin
      count_q <= count + COUNT_W'(1);
      first_q <= {first_q[2:0], in_first};
    end
  end

  always_comb begin
    for (int l = 0; l < NUM; l++) begin
      case (TABLE)
        TABLE_STAGE1: twiddle[l] = TW_STAGE1[count];
        TABLE_STAGE2: twiddle[l] = TW_STAGE2[count[5:0]];
        TABLE_STAGE3: twiddle[l] = TW_STAGE3[count[3:0]];
        TABLE_LANE:   twiddle[l] = TW_LANE[l][count];
        default:      twiddle[l] = (l == 0) ? TW_W8_1 : TW_W8_3;
      endcase
    end
  end

  // ==========================================================================
  // Stage 1: round to the multiplier width
  // ==========================================================================

  // Ties go to even. Rounding half up would add a small positive bias to
  // every sample, and the butterflies after it sum that bias into bin 0.
  function automatic logic [ROUND_W-1:0] round_even(input logic [IN_W-1:0] value);
    logic [ROUND_W-1:0] offset;
    logic [ROUND_W-1:0] sum;
    if (SHIFT == 0) return ROUND_W'($signed(value));
    offset = ROUND_W'(ROUND_BIAS) + ROUND_W'(value[SHIFT]);
    sum    = ROUND_W'($signed(value)) + offset;
    return ROUND_W'($signed(sum) >>> SHIFT);
  endfunction

  always_comb begin
    logic signed [ROUND_W-1:0] value;
    for (int l = 0; l < NUM; l++) begin
      sat[l] = 1'b0;
      for (int c = 0; c < 2; c++) begin
        value = (c == 0) ? round_even(in_re[l]) : round_even(in_im[l]);
        if (value > LIMIT_HIGH) begin
          rounded[l][c] = LIMIT_HIGH[MUL_W-1:0];
          sat[l]        = 1'b1;
        end else if (value < LIMIT_LOW) begin
          rounded[l][c] = LIMIT_LOW[MUL_W-1:0];
          sat[l]        = 1'b1;
        end else begin
          rounded[l][c] = value[MUL_W-1:0];
        end
      end
      round_re[l] = rounded[l][0];
      round_im[l] = rounded[l][1];
    end
  end

  always_ff @(posedge clk) begin
    flag_s1    <= in_flag || (|sat);
    data_re_s1 <= round_re;
    data_im_s1 <= round_im;
    twiddle_s1 <= twiddle;
  end

  // ==========================================================================
  // Stage 2: partial products
  // ==========================================================================

  always_ff @(posedge clk) begin
    flag_s2 <= flag_s1;
    for (int l = 0; l < NUM; l++) begin
      prod_rr_s2[l] <= $signed(data_re_s1[l]) * $signed(twiddle_s1[l][TW_W-1-:TWIDDLE_W]);
      prod_ii_s2[l] <= $signed(data_im_s1[l]) * $signed(twiddle_s1[l][TWIDDLE_W-1:0]);
      prod_ri_s2[l] <= $signed(data_re_s1[l]) * $signed(twiddle_s1[l][TWIDDLE_W-1:0]);
      prod_ir_s2[l] <= $signed(data_im_s1[l]) * $signed(twiddle_s1[l][TW_W-1-:TWIDDLE_W]);
    end
  end

  // ==========================================================================
  // Stage 3: sums
  // ==========================================================================

  always_ff @(posedge clk) begin
    flag_s3 <= flag_s2;
    for (int l = 0; l < NUM; l++) begin
      sum_re_s3[l] <= $signed(prod_rr_s2[l]) - $signed(prod_ii_s2[l]);
      sum_im_s3[l] <= $signed(prod_ri_s2[l]) + $signed(prod_ir_s2[l]);
    end
  end

  // ==========================================================================
  // Stage 4: round to the guard bits
  // ==========================================================================

  always_ff @(posedge clk) begin
    flag_s4 <= flag_s3;
    for (int l = 0; l < NUM; l++) begin
      out_re_s4[l] <= OUT_W'(($signed(sum_re_s3[l]) + $signed(PROD_W'(HALF))) >>> DROP);
      out_im_s4[l] <= OUT_W'(($signed(sum_im_s3[l]) + $signed(PROD_W'(HALF))) >>> DROP);
    end
  end

  assign out_first = first_q[3];
  assign out_flag  = flag_s4;
  assign out_re    = out_re_s4;
  assign out_im    = out_im_s4;

endmodule
