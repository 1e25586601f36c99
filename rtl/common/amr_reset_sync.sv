// ============================================================================
// amr_reset_sync.sv : asynchronous assert, synchronous release
// ============================================================================

module amr_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n_in,
    input  logic run_in,
    output logic rst_n_out
);

  // The first stage takes run_in, tied high where rst_n_in alone is
  // synchronized. A request of clk on run_in holds the output low.
  logic [STAGES-1:0] sync_q;

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], run_in};
    end
  end

  assign rst_n_out = sync_q[STAGES-1];

endmodule
