// ============================================================================
// amr_math_pkg.sv : shared normalization and scaling functions
// ============================================================================

// The functions work on the widest operand any caller has. Callers extend
// their operands and cut the result to their own widths with casts.
package amr_math_pkg;

  // ==========================================================================
  // Leading one
  // ==========================================================================

  localparam int unsigned LEAD_POS_W = 7;

  // Position of the highest set bit, zero for none
  function automatic logic [LEAD_POS_W-1:0] lead_one(input logic [63:0] value);
    logic [LEAD_POS_W-1:0] position;
    position = '0;
    for (int unsigned i = 0; i < 64; i++) begin
      if (value[i]) position = LEAD_POS_W'(i);
    end
    return position;
  endfunction

  // ==========================================================================
  // Saturating placement
  // ==========================================================================

  // value x 2^shift into width bits, saturated, for width up to 63
  function automatic logic [63:0] place(input logic [31:0] value, input int shift, input int width);
    logic [95:0] wide;
    if (shift <= -32) return '0;
    if (shift < 0) return 64'(value >> (-shift));
    if (value == '0) return '0;
    if (shift >= width) return ~(64'('1) << width);
    wide = 96'(value) << shift;
    if ((wide >> width) != '0) return ~(64'('1) << width);
    return 64'(wide);
  endfunction

  // ==========================================================================
  // Vectoring input scale
  // ==========================================================================

  localparam int unsigned SCALE_SHIFT_W = 6;

  // Right shift that brings the highest set bit of |re| and |im| down to
  // bit top
  function automatic logic [SCALE_SHIFT_W-1:0] scale_shift(
      input logic signed [31:0] re, input logic signed [31:0] im, input int unsigned top);
    logic        [31:0] magnitude;
    int unsigned        msb;
    magnitude = (re[31] ? -re : re) | (im[31] ? -im : im);
    msb       = 0;
    for (int unsigned i = 0; i < 32; i++) begin
      if (magnitude[i]) msb = i;
    end
    return (msb > top) ? SCALE_SHIFT_W'(msb - top) : '0;
  endfunction

endpackage
