// ============================================================================
// amr_reset_release.sv : release registers of a synchronized reset
// ============================================================================

module amr_reset_release #(
    parameter int unsigned COPIES = 1
) (
    input  logic              clk,
    input  logic              rst_n_in,
    output logic [COPIES-1:0] rst_n_out
);

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    // Each copy is kept apart from its equal neighbours, so that every reset
    // tree starts at a register of its own.
    (* keep *) logic release_q;

    always_ff @(posedge clk or negedge rst_n_in) begin
      if (!rst_n_in) begin
        release_q <= 1'b0;
      end else begin
        release_q <= 1'b1;
      end
    end

    // The input also gates the output, so that the copy is low whenever the
    // input is. A simulation that starts the register at one with the input
    // already low has no edge to clear it before the clock.
    assign rst_n_out[copy] = release_q && rst_n_in;
  end

endmodule
