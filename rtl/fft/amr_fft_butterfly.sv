// ============================================================================
// amr_fft_butterfly.sv : radix-2^2 delay-feedback butterfly, all lanes
// ============================================================================

module amr_fft_butterfly
  import amr_pkg::*;
#(
    parameter int unsigned DEPTH  = 128,
    parameter int unsigned IN_W   = 16,
    parameter bit          ROTATE = 1'b0
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       flush,
    input  logic                       in_first,
    input  logic                       in_flag,
    input  logic [LANES-1:0][IN_W-1:0] in_re,
    input  logic [LANES-1:0][IN_W-1:0] in_im,
    output logic                       out_first,
    output logic                       out_flag,
    output logic [LANES-1:0][  IN_W:0] out_re,
    output logic [LANES-1:0][  IN_W:0] out_im
);

  localparam int unsigned OUT_W = IN_W + 1;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned PHASE_BIT = $clog2(DEPTH);
  localparam int unsigned FIFO_W = 1 + 2 * LANES * OUT_W;

  typedef struct packed {
    logic                        flag;
    logic [LANES-1:0][OUT_W-1:0] re;
    logic [LANES-1:0][OUT_W-1:0] im;
  } fifo_word_t;

  logic       [COUNT_W-1:0]            count_q;
  logic       [COUNT_W-1:0]            count;
  logic                                armed_q;
  logic                                second_half;
  logic                                turn;
  fifo_word_t                          fifo_in;
  fifo_word_t                          fifo_out;
  logic       [ FIFO_W-1:0]            fifo_out_bits;
  logic                                sum_flag;
  logic       [  LANES-1:0][OUT_W-1:0] sum_re;
  logic       [  LANES-1:0][OUT_W-1:0] sum_im;
  logic       [  LANES-1:0][OUT_W-1:0] diff_re;
  logic       [  LANES-1:0][OUT_W-1:0] diff_im;
  logic       [  LANES-1:0][OUT_W-1:0] wide_re;
  logic       [  LANES-1:0][OUT_W-1:0] wide_im;
  logic                                out_first_q;
  logic                                out_flag_q;
  logic       [  LANES-1:0][OUT_W-1:0] out_re_q;
  logic       [  LANES-1:0][OUT_W-1:0] out_im_q;

  // ==========================================================================
  // Sample count and first marker
  // ==========================================================================

  assign count = in_first ? '0 : count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (flush) begin
      count_q <= '0;
    end else begin
      count_q <= count + COUNT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q     <= 1'b0;
      out_first_q <= 1'b0;
    end else if (flush) begin
      armed_q     <= 1'b0;
      out_first_q <= 1'b0;
    end else begin
      if (in_first) begin
        armed_q <= 1'b1;
      end else if (count == COUNT_W'(DEPTH)) begin
        armed_q <= 1'b0;
      end
      out_first_q <= armed_q && (count == COUNT_W'(DEPTH));
    end
  end

  assign second_half = count[PHASE_BIT];
  assign turn = ROTATE && second_half && count[PHASE_BIT+1];

  // ==========================================================================
  // Butterfly
  // ==========================================================================

  // Trivial -j twiddle
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      if (turn) begin
        wide_re[l] = OUT_W'($signed(in_im[l]));
        wide_im[l] = -OUT_W'($signed(in_re[l]));
      end else begin
        wide_re[l] = OUT_W'($signed(in_re[l]));
        wide_im[l] = OUT_W'($signed(in_im[l]));
      end
      sum_re[l]  = fifo_out.re[l] + wide_re[l];
      sum_im[l]  = fifo_out.im[l] + wide_im[l];
      diff_re[l] = fifo_out.re[l] - wide_re[l];
      diff_im[l] = fifo_out.im[l] - wide_im[l];
    end
  end

  assign sum_flag = fifo_out.flag || in_flag;

  // ==========================================================================
  // Feedback delay
  // ==========================================================================

  always_comb begin
    if (second_half) begin
      fifo_in.flag = sum_flag;
      fifo_in.re   = diff_re;
      fifo_in.im   = diff_im;
    end else begin
      fifo_in.flag = in_flag;
      fifo_in.re   = wide_re;
      fifo_in.im   = wide_im;
    end
  end

  amr_fft_delay #(
      .DEPTH(DEPTH),
      .WIDTH(FIFO_W)
  ) u_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (fifo_in),
      .out_data(fifo_out_bits)
  );

  assign fifo_out = fifo_out_bits;

  // ==========================================================================
  // Output register
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (second_half) begin
      out_flag_q <= sum_flag;
      out_re_q   <= sum_re;
      out_im_q   <= sum_im;
    end else begin
      out_flag_q <= fifo_out.flag;
      out_re_q   <= fifo_out.re;
      out_im_q   <= fifo_out.im;
    end
  end

  assign out_first = out_first_q;
  assign out_flag  = out_flag_q;
  assign out_re    = out_re_q;
  assign out_im    = out_im_q;

endmodule
