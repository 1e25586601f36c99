// ============================================================================
// amr_tb_count_monitor.sv : data slots framed by the schedule
// ============================================================================

module amr_tb_count_monitor
  import amr_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic framed
);

  // Posedges since time 0, as the testbench clock counts them
  longint cycle = 0;

  always @(posedge clk) begin
    cycle++;
    if (rst_n === 1'b1 && framed === 1'b1) amr_tb_count_probe::framed_cycle.push_back(cycle);
  end

  // Counted from the last rst_n, like the event counters
  always @(posedge clk or negedge rst_n) begin
    if (rst_n !== 1'b1) amr_tb_count_probe::framed = 0;
    else if (framed === 1'b1) amr_tb_count_probe::framed++;
  end

endmodule

bind amr_ofdm_rx amr_tb_count_monitor u_amr_tb_count_monitor (
    .clk   (clk),
    .rst_n (rst_n),
    .framed(u_frame_ctrl.sched_sym_framed)
);
