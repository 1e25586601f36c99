// ============================================================================
// tb.sv : top-level testbench of amr_ofdm_rx
// ============================================================================

`timescale 1ns / 1ps

// Every top-level test gets the monitors without its own file list. They
// bind to RTL signals, so a run of the flat netlist leaves them out.
`ifndef AMR_TB_NETLIST
`include "amr_tb_eq_monitor.sv"
`include "amr_tb_count_monitor.sv"
`include "amr_tb_est_monitor.sv"
`endif

module tb;
  import amr_pkg::*;
  import amr_tb_pkg::*;

  // Half of the 450 MHz period, rounded
  localparam realtime HALF_PERIOD = 1.111ns;

  logic clk = 1'b0;

  always #(HALF_PERIOD) clk = ~clk;

  amr_tb_if tb_if (.clk(clk));

  amr_ofdm_rx dut (
      .clk               (clk),
      .rst_n             (tb_if.rst_n),
      .adc_rx_i          (tb_if.adc_rx_i),
      .adc_rx_q          (tb_if.adc_rx_q),
      .adc_rx_ovr        (tb_if.adc_rx_ovr),
      .rx_radio_gain_req (tb_if.rx_radio_gain_req),
      .rx_radio_gain_down(tb_if.rx_radio_gain_down),
      .radio_rx_gain_ack (tb_if.radio_rx_gain_ack),
      .s_apb_psel        (tb_if.s_apb_psel),
      .s_apb_penable     (tb_if.s_apb_penable),
      .s_apb_pwrite      (tb_if.s_apb_pwrite),
      .s_apb_paddr       (tb_if.s_apb_paddr),
      .s_apb_pwdata      (tb_if.s_apb_pwdata),
      .s_apb_pstrb       (tb_if.s_apb_pstrb),
      .s_apb_pprot       (tb_if.s_apb_pprot),
      .s_apb_prdata      (tb_if.s_apb_prdata),
      .s_apb_pready      (tb_if.s_apb_pready),
      .s_apb_pslverr     (tb_if.s_apb_pslverr),
      .irq               (tb_if.irq),
      .m_axis_tvalid     (tb_if.m_axis_tvalid),
      .m_axis_tready     (tb_if.m_axis_tready),
      .m_axis_tdata      (tb_if.m_axis_tdata),
      .m_axis_tuser      (tb_if.m_axis_tuser),
      .m_axis_tlast      (tb_if.m_axis_tlast)
  );

  initial begin : main
    automatic amr_tb_env env = new(tb_if);
    amr_test_pkg::amr_test::run(env);
    env.finish();
  end

endmodule
