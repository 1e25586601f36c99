// ============================================================================
// amr_det_tb_harness.svh : clock, interface and frame detector
// ============================================================================

logic clk = 1'b0;
always #1.111 clk = ~clk;

amr_det_tb_if vif (.clk(clk));

cfg_det_t cfg;

amr_frame_detect u_dut (
    .clk           (clk),
    .rst_n         (vif.rst_n),
    .cfg           (cfg),
    .cond_det_valid(vif.valid),
    .cond_det_beat (vif.beat),
    .ctrl_det_cycle(vif.cycle),
    .det_ctrl_valid(vif.det_valid),
    .det_ctrl_sync (vif.det_sync)
);
