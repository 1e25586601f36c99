// ============================================================================
// amr_regs_counters.sv : saturating 32-bit event counters
// ============================================================================

module amr_regs_counters #(
    parameter int unsigned COUNT  = 19,
    parameter int unsigned STEP_W = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic [COUNT-1:0][STEP_W-1:0] evt_count_step,
    input  logic [COUNT-1:0]             apb_count_clear,
    output logic [COUNT-1:0][      31:0] count_apb_value
);

  // A clear in the cycle of an event leaves the event's own step, so no
  // event is lost.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_apb_value <= '0;
    end else begin
      for (int unsigned i = 0; i < COUNT; i++) begin
        logic [32:0] sum;
        sum = {1'b0, apb_count_clear[i] ? 32'd0 : count_apb_value[i]} + {29'd0, evt_count_step[i]};
        if (apb_count_clear[i] || evt_count_step[i] != '0) begin
          count_apb_value[i] <= sum[32] ? 32'hFFFF_FFFF : sum[31:0];
        end
      end
    end
  end

endmodule
