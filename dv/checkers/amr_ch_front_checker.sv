// ============================================================================
// amr_ch_front_checker.sv : channel estimator front pipeline rules
// ============================================================================

module amr_ch_front_checker (
    input logic clk,
    input logic rst_n,
    input logic derot_valid,
    input logic derot_expect
);

  // The side shift register matches the rotator latency
  a_rotator_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) derot_valid == derot_expect);

endmodule

bind amr_ch_front amr_ch_front_checker u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .derot_valid (derot_valid[0]),
    .derot_expect(derot_side_valid_q)
);
