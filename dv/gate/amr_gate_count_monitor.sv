// ============================================================================
// amr_gate_count_monitor.sv : framed data slots seen in the netlist
// ============================================================================

module amr_gate_count_monitor
  import amr_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic framed_inverted
);

  // Posedges since time 0, as the testbench clock counts them
  longint cycle = 0;

  always @(posedge clk) begin
    cycle++;
    if (rst_n === 1'b1 && framed_inverted === 1'b0)
      amr_tb_count_probe::framed_cycle.push_back(cycle);
  end

  // Counted from the last rst_n, like the event counters
  always @(posedge clk or negedge rst_n) begin
    if (rst_n !== 1'b1) amr_tb_count_probe::framed = 0;
    else if (framed_inverted === 1'b0) amr_tb_count_probe::framed++;
  end

endmodule

// The netlist keeps the register that flags a framed DATA slot under its RTL
// name, and the cell drives its inverted output.
bind amr_ofdm_rx amr_gate_count_monitor u_amr_gate_count_monitor (
    .clk            (clk),
    .rst_n          (rst_n),
    .framed_inverted(\u_frame_ctrl.u_sched.sched_sym_framed$_DFF_PN0_ .QN)
);
