// ============================================================================
// amr_reset_release.sv : release registers of a synchronized reset
// ============================================================================

module amr_reset_release #(
    parameter int unsigned COPIES = 1
) (
    input  logic              clk,
    input  logic              rst_n_in,
    input  logic              release_in,
    output logic [COPIES-1:0] rst_n_out
);

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    // Each copy is kept apart from its equal neighbours, so that every reset
    // tree starts at a register of its own.
    (* keep *) logic release_q;

    // Cleared by the unsynchronized reset, like the synchronizer stages, so
    // that the copy falls with it and no register of clk drives its clear.
    // release_in is low until the synchronizer has released.
    always_ff @(posedge clk or negedge rst_n_in) begin
      if (!rst_n_in) begin
        release_q <= 1'b0;
      end else begin
        release_q <= release_in;
      end
    end

    assign rst_n_out[copy] = release_q;
  end

endmodule
