// ============================================================================
// amr_fft_core.sv : streaming 2,048-point FFT, eight samples a cycle
// ============================================================================

module amr_fft_core
  import amr_pkg::*;
#(
    parameter int unsigned MUL_W = 16
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 flush,
    input  logic                                 in_valid,
    input  logic                                 in_first,
    input  cplx_t      [LANES-1:0]               in_sample,
    output logic                                 out_valid,
    output logic                                 out_first,
    output logic                                 out_last,
    output cplx_wide_t [LANES-1:0]               out_bin,
    output logic       [LANES-1:0][FFT_LOG2-1:0] out_k,
    output logic                                 out_overflow
);

  // ==========================================================================
  // Widths along the pipeline
  // ==========================================================================

  // Component widths after each step. With 16-bit multiplier operands the
  // rounding shifts leave two bits of headroom above the peak of a
  // full-scale OFDM symbol.
  localparam int unsigned BF1_W = SAMPLE_W + 1;
  localparam int unsigned BF2_W = BF1_W + 1;
  localparam int unsigned ROT1_W = 19;
  localparam int unsigned BF3_W = ROT1_W + 1;
  localparam int unsigned BF4_W = BF3_W + 1;
  localparam int unsigned ROT2_W = 19;
  localparam int unsigned BF5_W = ROT2_W + 1;
  localparam int unsigned BF6_W = BF5_W + 1;
  localparam int unsigned ROT3_W = 19;
  localparam int unsigned BF7_W = ROT3_W + 1;
  localparam int unsigned BF8_W = BF7_W + 1;
  localparam int unsigned ROT4_W = 20;
  localparam int unsigned DFT_W = ROT4_W + 3;

  // A wider multiplier operand (up to 18 bits) keeps its extra bits below
  // the LSB of the 16-bit one. Each rotator then drops that many fewer bits
  // before the multiply and keeps that many fewer guard bits after it, so
  // the saturation points and the widths after each rotator stay the same.
  localparam int unsigned BASE_MUL_W = 16;
  localparam int unsigned FINE_W = MUL_W - BASE_MUL_W;

  localparam int unsigned COUNT_W = 8;
  localparam logic [COUNT_W-1:0] COUNT_LAST = '1;

  // Twiddle tables of the rotators
  localparam int unsigned TABLE_STAGE1 = 0;
  localparam int unsigned TABLE_STAGE2 = 1;
  localparam int unsigned TABLE_STAGE3 = 2;
  localparam int unsigned TABLE_LANE = 3;

  // ==========================================================================
  // Signals
  // ==========================================================================

  logic                             first_s0;
  logic [  LANES-1:0][SAMPLE_W-1:0] re_s0;
  logic [  LANES-1:0][SAMPLE_W-1:0] im_s0;

  logic                             bf1_first;
  logic                             bf1_flag;
  logic [  LANES-1:0][   BF1_W-1:0] bf1_re;
  logic [  LANES-1:0][   BF1_W-1:0] bf1_im;
  logic                             bf2_first;
  logic                             bf2_flag;
  logic [  LANES-1:0][   BF2_W-1:0] bf2_re;
  logic [  LANES-1:0][   BF2_W-1:0] bf2_im;
  logic                             rot1_first;
  logic                             rot1_flag;
  logic [  LANES-1:0][  ROT1_W-1:0] rot1_re;
  logic [  LANES-1:0][  ROT1_W-1:0] rot1_im;
  logic                             bf3_first;
  logic                             bf3_flag;
  logic [  LANES-1:0][   BF3_W-1:0] bf3_re;
  logic [  LANES-1:0][   BF3_W-1:0] bf3_im;
  logic                             bf4_first;
  logic                             bf4_flag;
  logic [  LANES-1:0][   BF4_W-1:0] bf4_re;
  logic [  LANES-1:0][   BF4_W-1:0] bf4_im;
  logic                             rot2_first;
  logic                             rot2_flag;
  logic [  LANES-1:0][  ROT2_W-1:0] rot2_re;
  logic [  LANES-1:0][  ROT2_W-1:0] rot2_im;
  logic                             bf5_first;
  logic                             bf5_flag;
  logic [  LANES-1:0][   BF5_W-1:0] bf5_re;
  logic [  LANES-1:0][   BF5_W-1:0] bf5_im;
  logic                             bf6_first;
  logic                             bf6_flag;
  logic [  LANES-1:0][   BF6_W-1:0] bf6_re;
  logic [  LANES-1:0][   BF6_W-1:0] bf6_im;
  logic                             rot3_first;
  logic                             rot3_flag;
  logic [  LANES-1:0][  ROT3_W-1:0] rot3_re;
  logic [  LANES-1:0][  ROT3_W-1:0] rot3_im;
  logic                             bf7_first;
  logic                             bf7_flag;
  logic [  LANES-1:0][   BF7_W-1:0] bf7_re;
  logic [  LANES-1:0][   BF7_W-1:0] bf7_im;
  logic                             bf8_first;
  logic                             bf8_flag;
  logic [  LANES-1:0][   BF8_W-1:0] bf8_re;
  logic [  LANES-1:0][   BF8_W-1:0] bf8_im;
  logic                             rot4_first;
  logic                             rot4_flag;
  logic [  LANES-1:0][  ROT4_W-1:0] rot4_re;
  logic [  LANES-1:0][  ROT4_W-1:0] rot4_im;
  logic                             dft_first;
  logic                             dft_flag;
  logic [  LANES-1:0][   DFT_W-1:0] dft_re;
  logic [  LANES-1:0][   DFT_W-1:0] dft_im;

  logic                             active_q;
  logic [COUNT_W-1:0]               count_q;
  logic [COUNT_W-1:0]               count;
  logic [COUNT_W-1:0]               bin_low;
  logic                             overflow_q;
  logic                             overflow;

  // ==========================================================================
  // Input register
  // ==========================================================================

  // Samples outside a window are zeroed so that gap cycles never raise the
  // saturation flag.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_s0 <= 1'b0;
    end else if (flush) begin
      first_s0 <= 1'b0;
    end else begin
      first_s0 <= in_valid && in_first;
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      re_s0[l] <= in_valid ? in_sample[l].re : '0;
      im_s0[l] <= in_valid ? in_sample[l].im : '0;
    end
  end

  // ==========================================================================
  // Per-lane 256-point transform
  // ==========================================================================

  amr_fft_butterfly #(
      .DEPTH (128),
      .IN_W  (SAMPLE_W),
      .ROTATE(1'b0)
  ) u_bf1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_first (first_s0),
      .in_flag  (1'b0),
      .in_re    (re_s0),
      .in_im    (im_s0),
      .out_first(bf1_first),
      .out_flag (bf1_flag),
      .out_re   (bf1_re),
      .out_im   (bf1_im)
  );

  amr_fft_butterfly #(
      .DEPTH (64),
      .IN_W  (BF1_W),
      .ROTATE(1'b1)
  ) u_bf2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_first (bf1_first),
      .in_flag  (bf1_flag),
      .in_re    (bf1_re),
      .in_im    (bf1_im),
      .out_first(bf2_first),
      .out_flag (bf2_flag),
      .out_re   (bf2_re),
      .out_im   (bf2_im)
  );

  amr_fft_rotate #(
      .IN_W (BF2_W),
      .SHIFT(2 - FINE_W),
      .GUARD(2 - FINE_W),
      .TABLE(TABLE_STAGE1),
      .MUL_W(MUL_W),
      .OUT_W(ROT1_W)
  ) u_rot1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_first (bf2_first),
      .in_flag  (bf2_flag),
      .in_re    (bf2_re),
      .in_im    (bf2_im),
      .out_first(rot1_first),
      .out_flag (rot1_flag),
      .out_re   (rot1_re),
      .out_im   (rot1_im)
  );

  amr_fft_butterfly #(
      .DEPTH (32),
      .IN_W  (ROT1_W),
      .ROTATE(1'b0)
  ) u_bf3 (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_first (rot1_first),
      .in_flag  (rot1_flag),
      .in_re    (rot1_re),
      .in_im    (rot1_im),
      .out_first(bf3_first),
      .out_flag (bf3_flag),
      .out_re   (bf3_re),
      .out_im   (bf3_im)
  );

  amr_fft_butterfly #(
      .DEPTH (16),
      .IN_W  (BF3_W),
      .ROTATE(1'b1)
  ) u_bf4 (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_first (bf3_first),
      .in_flag  (bf3_flag),
      .in_re    (bf3_re),
      .in_im    (bf3_im),
      .out_first(bf4_first),
      .out_flag (bf4_flag),
      .out_re   (bf4_re),
      .out_im   (bf4_im)
  );

  amr_fft_rotate #(
      .IN_W (BF4_W),
      .SHIFT(4 - FINE_W),
      .GUARD(2 - FINE_W),
      .TABLE(TABLE_STAGE2),
      .MUL_W(MUL_W),
      .OUT_W(ROT2_W)
  ) u_rot2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_first (bf4_first),
      .in_flag  (bf4_flag),
      .in_re    (bf4_re),
      .in_im    (bf4_im),
      .out_first(rot2_first),
      .out_flag (rot2_flag),
      .out_re   (rot2_re),
      .out_im   (rot2_im)
  );

  amr_fft_butterfly #(
      .DEPTH (8),
      .IN_W  (ROT2_W),
      .ROTATE(1'b0)
  ) u_bf5 (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_first (rot2_first),
      .in_flag  (rot2_flag),
      .in_re    (rot2_re),
      .in_im    (rot2_im),
      .out_first(bf5_first),
      .out_flag (bf5_flag),
      .out_re   (bf5_re),
      .out_im   (bf5_im)
  );

  amr_fft_butterfly #(
      .DEPTH (4),
      .IN_W  (BF5_W),
      .ROTATE(1'b1)
  ) u_bf6 (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_first (bf5_first),
      .in_flag  (bf5_flag),
      .in_re    (bf5_re),
      .in_im    (bf5_im),
      .out_first(bf6_first),
      .out_flag (bf6_flag),
      .out_re   (bf6_re),
      .out_im   (bf6_im)
  );

  amr_fft_rotate #(
      .IN_W (BF6_W),
      .SHIFT(3 - FINE_W),
      .GUARD(2 - FINE_W),
      .TABLE(TABLE_STAGE3),
      .MUL_W(MUL_W),
      .OUT_W(ROT3_W)
  ) u_rot3 (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_first (bf6_first),
      .in_flag  (bf6_flag),
      .in_re    (bf6_re),
      .in_im    (bf6_im),
      .out_first(rot3_first),
      .out_flag (rot3_flag),
      .out_re   (rot3_re),
      .out_im   (rot3_im)
  );

  amr_fft_butterfly #(
      .DEPTH (2),
      .IN_W  (ROT3_W),
      .ROTATE(1'b0)
  ) u_bf7 (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_first (rot3_first),
      .in_flag  (rot3_flag),
      .in_re    (rot3_re),
      .in_im    (rot3_im),
      .out_first(bf7_first),
      .out_flag (bf7_flag),
      .out_re   (bf7_re),
      .out_im   (bf7_im)
  );

  amr_fft_butterfly #(
      .DEPTH (1),
      .IN_W  (BF7_W),
      .ROTATE(1'b1)
  ) u_bf8 (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_first (bf7_first),
      .in_flag  (bf7_flag),
      .in_re    (bf7_re),
      .in_im    (bf7_im),
      .out_first(bf8_first),
      .out_flag (bf8_flag),
      .out_re   (bf8_re),
      .out_im   (bf8_im)
  );

  // ==========================================================================
  // Lane twiddle and transform across the lanes
  // ==========================================================================

  amr_fft_rotate #(
      .IN_W (BF8_W),
      .SHIFT(3 - FINE_W),
      .GUARD(3 - FINE_W),
      .TABLE(TABLE_LANE),
      .MUL_W(MUL_W),
      .OUT_W(ROT4_W)
  ) u_rot4 (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_first (bf8_first),
      .in_flag  (bf8_flag),
      .in_re    (bf8_re),
      .in_im    (bf8_im),
      .out_first(rot4_first),
      .out_flag (rot4_flag),
      .out_re   (rot4_re),
      .out_im   (rot4_im)
  );

  amr_fft_dft8 #(
      .IN_W (ROT4_W),
      .MUL_W(MUL_W)
  ) u_dft8 (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_first (rot4_first),
      .in_flag  (rot4_flag),
      .in_re    (rot4_re),
      .in_im    (rot4_im),
      .out_first(dft_first),
      .out_flag (dft_flag),
      .out_re   (dft_re),
      .out_im   (dft_im)
  );

  // ==========================================================================
  // Output framing
  // ==========================================================================

  assign count = dft_first ? '0 : count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q   <= 1'b0;
      count_q    <= '0;
      overflow_q <= 1'b0;
    end else if (flush) begin
      active_q   <= 1'b0;
      count_q    <= '0;
      overflow_q <= 1'b0;
    end else begin
      if (dft_first) begin
        active_q <= 1'b1;
      end else if (count == COUNT_LAST) begin
        active_q <= 1'b0;
      end
      if (out_valid) begin
        count_q    <= count + COUNT_W'(1);
        overflow_q <= overflow;
      end
    end
  end

  assign out_valid = dft_first || active_q;
  assign out_first = dft_first;
  assign out_last = out_valid && (count == COUNT_LAST);
  assign overflow = (!dft_first && overflow_q) || dft_flag;
  assign out_overflow = out_last && overflow;

  // Natural bin index
  always_comb begin
    for (int i = 0; i < COUNT_W; i++) begin
      bin_low[i] = count[COUNT_W-1-i];
    end
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      out_k[l]      = {LANE_W'(l), bin_low};
      out_bin[l].re = CORE_W'($signed(dft_re[l]));
      out_bin[l].im = CORE_W'($signed(dft_im[l]));
    end
  end

endmodule
