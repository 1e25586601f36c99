// ============================================================================
// amr_cordic_pkg.sv : CORDIC angle and gain constants
// ============================================================================

package amr_cordic_pkg;

  localparam real PI = 3.14159265358979323846;

  // arctan(2^-i) in turns, scaled by 2^angle_w
  function automatic logic [31:0] cordic_atan_step(input int unsigned i,
                                                   input int unsigned angle_w);
    real turns;
    turns = $atan(2.0 ** (-1.0 * real'(i))) / (2.0 * PI);
    return 32'(unsigned'($rtoi(turns * (2.0 ** angle_w) + 0.5)));
  endfunction

  // Inverse of the CORDIC gain over the given steps, scaled by 2^gain_w
  function automatic logic [31:0] cordic_inv_gain(input int unsigned steps,
                                                  input int unsigned gain_w);
    real gain;
    gain = 1.0;
    for (int unsigned i = 0; i < steps; i++) begin
      gain = gain * $sqrt(1.0 + 2.0 ** (-2.0 * real'(i)));
    end
    return 32'(unsigned'($rtoi((2.0 ** gain_w) / gain + 0.5)));
  endfunction

  // Canonical signed digits of a constant, as a mask of the digits of one
  // sign: the +1 digits when negative is low, the -1 digits when it is high
  function automatic logic [32:0] csd_digits(input logic [31:0] value, input logic negative);
    logic [33:0] rest;
    logic [32:0] plus;
    logic [32:0] minus;
    rest  = 34'(value);
    plus  = '0;
    minus = '0;
    for (int unsigned i = 0; i < 33; i++) begin
      if (rest[0]) begin
        if (rest[1]) begin
          minus[i] = 1'b1;
          rest     = rest + 34'd1;
        end else begin
          plus[i] = 1'b1;
          rest    = rest - 34'd1;
        end
      end
      rest = rest >> 1;
    end
    return negative ? minus : plus;
  endfunction

endpackage
