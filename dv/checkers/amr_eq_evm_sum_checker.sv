// ============================================================================
// amr_eq_evm_sum_checker.sv : pilot error sum spacing and latency
// ============================================================================

module amr_eq_evm_sum_checker #(
    parameter int unsigned LATENCY = 21
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic out_valid
);

  // The power plus count is held, not piped, so a second symbol must not
  // enter before the first one leaves.
  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> !in_valid [* LATENCY - 1])
  else $error("%m: pilot sums closer than %0d cycles", LATENCY);

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##LATENCY out_valid)
  else $error("%m: error sum not ready %0d cycles after its sums", LATENCY);

endmodule

bind amr_eq_evm_sum amr_eq_evm_sum_checker #(
    .LATENCY(LATENCY)
) u_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .out_valid(out_valid)
);
