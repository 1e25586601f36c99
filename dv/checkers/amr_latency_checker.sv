// ============================================================================
// amr_latency_checker.sv : fixed-latency valid pipeline assertions
// ============================================================================

// Each block's testbench binds this checker, not this file, because a bind
// whose target is not compiled is an error in some tools.
module amr_latency_checker #(
    parameter int unsigned LATENCY = 2
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic out_valid
);

  // Inputs accepted since the last reset, delayed by the latency
  logic [LATENCY-1:0] accepted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q <= '0;
    end else begin
      accepted_q <= {accepted_q[LATENCY-2:0], in_valid};
    end
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == accepted_q[LATENCY-1])
  else $error("%m: out_valid is not in_valid delayed by %0d cycles", LATENCY);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_valid, out_valid}))
  else $error("%m: valid unknown");

endmodule
