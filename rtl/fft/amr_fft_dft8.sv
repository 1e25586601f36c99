// ============================================================================
// amr_fft_dft8.sv : eight-point transform across the lanes
// ============================================================================

module amr_fft_dft8
  import amr_pkg::*;
#(
    parameter int unsigned IN_W  = 20,
    parameter int unsigned MUL_W = 16,
    parameter int unsigned OUT_W = IN_W + 3
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        flush,
    input  logic                        in_first,
    input  logic                        in_flag,
    input  logic [LANES-1:0][ IN_W-1:0] in_re,
    input  logic [LANES-1:0][ IN_W-1:0] in_im,
    output logic                        out_first,
    output logic                        out_flag,
    output logic [LANES-1:0][OUT_W-1:0] out_re,
    output logic [LANES-1:0][OUT_W-1:0] out_im
);

  localparam int unsigned HALF = LANES / 2;
  localparam int unsigned L1_W = IN_W + 1;
  localparam int unsigned L2_W = IN_W + 2;
  localparam int unsigned ROTATE_DELAY = 4;

  // W8 rotation settings, at unit scale for any operand width
  localparam int unsigned ROTATE_SHIFT = 4 - (MUL_W - 16);
  localparam int unsigned ROTATE_GUARD = ROTATE_SHIFT;
  localparam int unsigned ROTATE_TABLE_W8 = 4;

  logic                        first_s1;
  logic                        flag_s1;
  logic [ HALF-1:0][ L1_W-1:0] sum_re_s1;
  logic [ HALF-1:0][ L1_W-1:0] sum_im_s1;
  logic [ HALF-1:0][ L1_W-1:0] diff_re_s1;
  logic [ HALF-1:0][ L1_W-1:0] diff_im_s1;

  logic [      1:0][ L1_W-1:0] odd_re;
  logic [      1:0][ L1_W-1:0] odd_im;
  logic                        rot_first;
  logic                        rot_flag;
  logic [      1:0][ L1_W-1:0] rot_re;
  logic [      1:0][ L1_W-1:0] rot_im;

  logic [ HALF-1:0][ L1_W-1:0] sum_re_dly [ROTATE_DELAY];
  logic [ HALF-1:0][ L1_W-1:0] sum_im_dly [ROTATE_DELAY];
  logic [      1:0][ L1_W-1:0] even_re_dly[ROTATE_DELAY];
  logic [      1:0][ L1_W-1:0] even_im_dly[ROTATE_DELAY];
  logic [ HALF-1:0][ L1_W-1:0] upper_re;
  logic [ HALF-1:0][ L1_W-1:0] upper_im;
  logic [ HALF-1:0][ L1_W-1:0] lower_re;
  logic [ HALF-1:0][ L1_W-1:0] lower_im;

  logic                        first_s5;
  logic                        flag_s5;
  logic [ HALF-1:0][ L2_W-1:0] c_re_s5;
  logic [ HALF-1:0][ L2_W-1:0] c_im_s5;
  logic [ HALF-1:0][ L2_W-1:0] e_re_s5;
  logic [ HALF-1:0][ L2_W-1:0] e_im_s5;

  logic                        first_s6;
  logic                        flag_s6;
  logic [LANES-1:0][OUT_W-1:0] bin_re_s6;
  logic [LANES-1:0][OUT_W-1:0] bin_im_s6;

  // ==========================================================================
  // Layer 1: lanes l and l + 4
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_s1 <= 1'b0;
    end else if (flush) begin
      first_s1 <= 1'b0;
    end else begin
      first_s1 <= in_first;
    end
  end

  always_ff @(posedge clk) begin
    flag_s1 <= in_flag;
    for (int l = 0; l < HALF; l++) begin
      sum_re_s1[l]  <= L1_W'($signed(in_re[l])) + L1_W'($signed(in_re[l+HALF]));
      sum_im_s1[l]  <= L1_W'($signed(in_im[l])) + L1_W'($signed(in_im[l+HALF]));
      diff_re_s1[l] <= L1_W'($signed(in_re[l])) - L1_W'($signed(in_re[l+HALF]));
      diff_im_s1[l] <= L1_W'($signed(in_im[l])) - L1_W'($signed(in_im[l+HALF]));
    end
  end

  // ==========================================================================
  // W8 rotation of the odd differences
  // ==========================================================================

  assign odd_re = {diff_re_s1[3], diff_re_s1[1]};
  assign odd_im = {diff_im_s1[3], diff_im_s1[1]};

  amr_fft_rotate #(
      .NUM  (2),
      .IN_W (L1_W),
      .SHIFT(ROTATE_SHIFT),
      .GUARD(ROTATE_GUARD),
      .TABLE(ROTATE_TABLE_W8),
      .MUL_W(MUL_W),
      .OUT_W(L1_W)
  ) u_rotate (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_first (first_s1),
      .in_flag  (flag_s1),
      .in_re    (odd_re),
      .in_im    (odd_im),
      .out_first(rot_first),
      .out_flag (rot_flag),
      .out_re   (rot_re),
      .out_im   (rot_im)
  );

  always_ff @(posedge clk) begin
    sum_re_dly[0]  <= sum_re_s1;
    sum_im_dly[0]  <= sum_im_s1;
    even_re_dly[0] <= {diff_re_s1[2], diff_re_s1[0]};
    even_im_dly[0] <= {diff_im_s1[2], diff_im_s1[0]};
    for (int i = 1; i < ROTATE_DELAY; i++) begin
      sum_re_dly[i]  <= sum_re_dly[i-1];
      sum_im_dly[i]  <= sum_im_dly[i-1];
      even_re_dly[i] <= even_re_dly[i-1];
      even_im_dly[i] <= even_im_dly[i-1];
    end
  end

  assign upper_re = sum_re_dly[ROTATE_DELAY-1];
  assign upper_im = sum_im_dly[ROTATE_DELAY-1];
  assign lower_re = {
    rot_re[1], even_re_dly[ROTATE_DELAY-1][1], rot_re[0], even_re_dly[ROTATE_DELAY-1][0]
  };
  assign lower_im = {
    rot_im[1], even_im_dly[ROTATE_DELAY-1][1], rot_im[0], even_im_dly[ROTATE_DELAY-1][0]
  };

  // ==========================================================================
  // Layer 2: lanes l and l + 2
  // ==========================================================================

  // The -j of W8^2 on lower lane 2 is folded into these adders, and the -j
  // that entry 1 of each half owes is folded into layer 3.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_s5 <= 1'b0;
    end else if (flush) begin
      first_s5 <= 1'b0;
    end else begin
      first_s5 <= rot_first;
    end
  end

  always_ff @(posedge clk) begin
    flag_s5 <= rot_flag;

    // Upper half
    c_re_s5[0] <= L2_W'($signed(upper_re[0])) + L2_W'($signed(upper_re[2]));
    c_im_s5[0] <= L2_W'($signed(upper_im[0])) + L2_W'($signed(upper_im[2]));
    c_re_s5[1] <= L2_W'($signed(upper_re[1])) + L2_W'($signed(upper_re[3]));
    c_im_s5[1] <= L2_W'($signed(upper_im[1])) + L2_W'($signed(upper_im[3]));
    c_re_s5[2] <= L2_W'($signed(upper_re[0])) - L2_W'($signed(upper_re[2]));
    c_im_s5[2] <= L2_W'($signed(upper_im[0])) - L2_W'($signed(upper_im[2]));
    c_re_s5[3] <= L2_W'($signed(upper_re[1])) - L2_W'($signed(upper_re[3]));
    c_im_s5[3] <= L2_W'($signed(upper_im[1])) - L2_W'($signed(upper_im[3]));

    // Lower half, lane 2 times -j
    e_re_s5[0] <= L2_W'($signed(lower_re[0])) + L2_W'($signed(lower_im[2]));
    e_im_s5[0] <= L2_W'($signed(lower_im[0])) - L2_W'($signed(lower_re[2]));
    e_re_s5[1] <= L2_W'($signed(lower_re[1])) + L2_W'($signed(lower_re[3]));
    e_im_s5[1] <= L2_W'($signed(lower_im[1])) + L2_W'($signed(lower_im[3]));
    e_re_s5[2] <= L2_W'($signed(lower_re[0])) - L2_W'($signed(lower_im[2]));
    e_im_s5[2] <= L2_W'($signed(lower_im[0])) + L2_W'($signed(lower_re[2]));
    e_re_s5[3] <= L2_W'($signed(lower_re[1])) - L2_W'($signed(lower_re[3]));
    e_im_s5[3] <= L2_W'($signed(lower_im[1])) - L2_W'($signed(lower_im[3]));
  end

  // ==========================================================================
  // Layer 3: neighbours, bins in natural order
  // ==========================================================================

  function automatic logic [OUT_W-1:0] add(input logic [L2_W-1:0] a, input logic [L2_W-1:0] b);
    return OUT_W'($signed(a)) + OUT_W'($signed(b));
  endfunction

  function automatic logic [OUT_W-1:0] sub(input logic [L2_W-1:0] a, input logic [L2_W-1:0] b);
    return OUT_W'($signed(a)) - OUT_W'($signed(b));
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_s6 <= 1'b0;
    end else if (flush) begin
      first_s6 <= 1'b0;
    end else begin
      first_s6 <= first_s5;
    end
  end

  always_ff @(posedge clk) begin
    flag_s6 <= flag_s5;

    // Even bins from the upper half
    bin_re_s6[0] <= add(c_re_s5[0], c_re_s5[1]);
    bin_im_s6[0] <= add(c_im_s5[0], c_im_s5[1]);
    bin_re_s6[4] <= sub(c_re_s5[0], c_re_s5[1]);
    bin_im_s6[4] <= sub(c_im_s5[0], c_im_s5[1]);
    bin_re_s6[2] <= add(c_re_s5[2], c_im_s5[3]);
    bin_im_s6[2] <= sub(c_im_s5[2], c_re_s5[3]);
    bin_re_s6[6] <= sub(c_re_s5[2], c_im_s5[3]);
    bin_im_s6[6] <= add(c_im_s5[2], c_re_s5[3]);

    // Odd bins from the lower half
    bin_re_s6[1] <= add(e_re_s5[0], e_re_s5[1]);
    bin_im_s6[1] <= add(e_im_s5[0], e_im_s5[1]);
    bin_re_s6[5] <= sub(e_re_s5[0], e_re_s5[1]);
    bin_im_s6[5] <= sub(e_im_s5[0], e_im_s5[1]);
    bin_re_s6[3] <= add(e_re_s5[2], e_im_s5[3]);
    bin_im_s6[3] <= sub(e_im_s5[2], e_re_s5[3]);
    bin_re_s6[7] <= sub(e_re_s5[2], e_im_s5[3]);
    bin_im_s6[7] <= add(e_im_s5[2], e_re_s5[3]);
  end

  assign out_first = first_s6;
  assign out_flag  = flag_s6;
  assign out_re    = bin_re_s6;
  assign out_im    = bin_im_s6;

endmodule
