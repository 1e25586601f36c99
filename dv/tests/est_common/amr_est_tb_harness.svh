// ============================================================================
// amr_est_tb_harness.svh : clock, interface, estimator and watchdog
// ============================================================================

logic clk = 1'b0;
always #1 clk = ~clk;

amr_est_if bus (.clk(clk));

amr_iq_estimator u_dut (
    .clk                (clk),
    .rst_n              (bus.rst_n),
    .cfg                (bus.cfg),
    .cond_est_valid     (bus.valid),
    .cond_est_beat      (bus.beat),
    .ctrl_est_start     (bus.start),
    .ctrl_est_lower_half(bus.lower_half),
    .ctrl_est_coarse    (bus.coarse),
    .ctrl_est_acquire   (bus.acquire),
    .eq_est_timing      (bus.timing),
    .est_ctrl_valid     (bus.result_valid),
    .est_ctrl_result    (bus.result)
);

initial begin
  repeat (WATCHDOG) @(posedge clk);
  $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG);
end
