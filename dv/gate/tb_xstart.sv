// ============================================================================
// tb_xstart.sv : control outputs of the netlist after reset from unknown
// ============================================================================

`timescale 1ns / 1ps

module tb_xstart;
  import amr_pkg::*;

  localparam realtime HALF_PERIOD = 1.111ns;
  localparam int unsigned RESET_CYCLES = 5;
  localparam int unsigned CHECK_CYCLES = 4000;
  localparam int unsigned CONTROLS = 7;

  localparam string CONTROL_NAME[CONTROLS] = '{
      "m_axis_tvalid",
      "m_axis_tlast",
      "s_apb_pready",
      "s_apb_pslverr",
      "irq",
      "rx_radio_gain_req",
      "rx_radio_gain_down"
  };

  logic                   clk = 1'b0;
  logic                   rst_n;
  logic                   rx_radio_gain_req;
  logic                   rx_radio_gain_down;
  logic [           31:0] s_apb_prdata;
  logic                   s_apb_pready;
  logic                   s_apb_pslverr;
  logic                   irq;
  logic                   m_axis_tvalid;
  logic [AXIS_DATA_W-1:0] m_axis_tdata;
  logic [AXIS_USER_W-1:0] m_axis_tuser;
  logic                   m_axis_tlast;
  logic [   CONTROLS-1:0] control;

  always #(HALF_PERIOD) clk = ~clk;

  // Idle inputs throughout
  amr_ofdm_rx dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .adc_rx_i          ('0),
      .adc_rx_q          ('0),
      .adc_rx_ovr        ('0),
      .rx_radio_gain_req (rx_radio_gain_req),
      .rx_radio_gain_down(rx_radio_gain_down),
      .radio_rx_gain_ack (1'b0),
      .s_apb_psel        (1'b0),
      .s_apb_penable     (1'b0),
      .s_apb_pwrite      (1'b0),
      .s_apb_paddr       ('0),
      .s_apb_pwdata      ('0),
      .s_apb_pstrb       ('0),
      .s_apb_pprot       ('0),
      .s_apb_prdata      (s_apb_prdata),
      .s_apb_pready      (s_apb_pready),
      .s_apb_pslverr     (s_apb_pslverr),
      .irq               (irq),
      .m_axis_tvalid     (m_axis_tvalid),
      .m_axis_tready     (1'b1),
      .m_axis_tdata      (m_axis_tdata),
      .m_axis_tuser      (m_axis_tuser),
      .m_axis_tlast      (m_axis_tlast)
  );

  assign control = {
    rx_radio_gain_down,
    rx_radio_gain_req,
    irq,
    s_apb_pslverr,
    s_apb_pready,
    m_axis_tlast,
    m_axis_tvalid
  };

  // ==========================================================================
  // Checks
  // ==========================================================================

  int unsigned errors = 0;
  int          first_unknown [CONTROLS];
  int unsigned unknown_cycles[CONTROLS];

  // Outputs are sampled half a cycle after each rising edge. While rst_n is
  // low, TVALID and PREADY must be low.
  task automatic check_cycle(input int cycle, input bit in_reset);
    if (in_reset && (m_axis_tvalid !== 1'b0 || s_apb_pready !== 1'b0)) begin
      errors++;
      $display("cycle %0d in reset: TVALID %b, PREADY %b", cycle, m_axis_tvalid, s_apb_pready);
    end
    if (in_reset) return;
    for (int i = 0; i < CONTROLS; i++) begin
      if ($isunknown(control[i])) begin
        if (unknown_cycles[i] == 0) first_unknown[i] = cycle;
        unknown_cycles[i]++;
      end
    end
  endtask

  initial begin : main
    rst_n = 1'b0;

    for (int cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      check_cycle(cycle, 1'b1);
    end

    rst_n = 1'b1;
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_cycle(cycle, 1'b0);
    end

    // Report
    for (int i = 0; i < CONTROLS; i++) begin
      if (unknown_cycles[i] != 0) begin
        errors++;
        $display("%s unknown in %0d of %0d cycles after reset, first in cycle %0d",
                 CONTROL_NAME[i], unknown_cycles[i], CHECK_CYCLES, first_unknown[i]);
      end else begin
        $display("%s known in every cycle after reset", CONTROL_NAME[i]);
      end
    end
    $display("summary: %0d reset cycles, %0d cycles checked, %0d errors", RESET_CYCLES,
             CHECK_CYCLES, errors);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
