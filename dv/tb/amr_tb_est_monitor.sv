// ============================================================================
// amr_tb_est_monitor.sv : estimator starts and results for the DC sweeps
// ============================================================================

module amr_tb_est_monitor
  import amr_pkg::*;
  import amr_tb_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       ctrl_est_start,
    input logic signed [COARSE_W-1:0] ctrl_est_coarse,
    input logic                       est_ctrl_valid,
    input est_result_t                est_ctrl_result
);

  // Posedges since time 0, as the testbench clock counts them
  longint cycle = 0;

  always @(posedge clk) begin
    cycle++;
    if (rst_n === 1'b1 && est_ctrl_valid === 1'b1)
      amr_tb_est_probe::add(cycle, est_ctrl_result.noise_ratio);
    if (rst_n === 1'b1 && ctrl_est_start === 1'b1)
      amr_tb_est_probe::add_start(cycle, int'(ctrl_est_coarse));
  end

endmodule

bind amr_iq_estimator amr_tb_est_monitor u_amr_tb_est_monitor (.*);
