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

endpackage
