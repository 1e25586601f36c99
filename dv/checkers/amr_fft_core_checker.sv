// ============================================================================
// amr_fft_core_checker.sv : FFT core window framing assertions
// ============================================================================

module amr_fft_core_checker
  import amr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_first,
    input logic out_valid,
    input logic out_first,
    input logic out_last,
    input logic out_overflow
);

  // Read by the testbench so that a failed assertion also fails the test
  int unsigned failures = 0;

  localparam int unsigned LAST_BEAT = WIN_CYCLES - 1;

  // ==========================================================================
  // Input windows
  // ==========================================================================

  input_window_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && in_first |=> in_valid [* LAST_BEAT])
  else begin
    failures++;
    $error("input window shorter than %0d beats", WIN_CYCLES);
  end

  input_window_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && in_first |=> !(in_valid && in_first) [* LAST_BEAT])
  else begin
    failures++;
    $error("input windows closer than %0d cycles", WIN_CYCLES);
  end

  // ==========================================================================
  // Output windows
  // ==========================================================================

  output_first_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_first |-> out_valid)
  else begin
    failures++;
    $error("out_first without out_valid");
  end

  output_window_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_first |-> (out_valid && !out_last) [* LAST_BEAT] ##1 (out_valid && out_last))
  else begin
    failures++;
    $error("output window not %0d beats", WIN_CYCLES);
  end

  output_window_end :
  assert property (@(posedge clk) disable iff (!rst_n) out_last |=> !out_valid || out_first)
  else begin
    failures++;
    $error("output valid after out_last without a new window");
  end

  output_overflow_last :
  assert property (@(posedge clk) disable iff (!rst_n) out_overflow |-> out_last)
  else begin
    failures++;
    $error("out_overflow away from out_last");
  end

endmodule

bind amr_fft_core amr_fft_core_checker u_amr_fft_core_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in_valid),
    .in_first    (in_first),
    .out_valid   (out_valid),
    .out_first   (out_first),
    .out_last    (out_last),
    .out_overflow(out_overflow)
);
