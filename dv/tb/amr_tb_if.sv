// ============================================================================
// amr_tb_if.sv : pins of amr_ofdm_rx for the testbench
// ============================================================================

interface amr_tb_if
  import amr_pkg::*;
(
    input logic clk
);

  logic                              rst_n;

  // Converter and radio
  logic [      LANES-1:0][ADC_W-1:0] adc_rx_i;
  logic [      LANES-1:0][ADC_W-1:0] adc_rx_q;
  logic [      LANES-1:0]            adc_rx_ovr;
  logic                              rx_radio_gain_req;
  logic                              rx_radio_gain_down;
  logic                              radio_rx_gain_ack;

  // APB4
  logic                              s_apb_psel;
  logic                              s_apb_penable;
  logic                              s_apb_pwrite;
  logic [           11:0]            s_apb_paddr;
  logic [           31:0]            s_apb_pwdata;
  logic [            3:0]            s_apb_pstrb;
  logic [            2:0]            s_apb_pprot;
  logic [           31:0]            s_apb_prdata;
  logic                              s_apb_pready;
  logic                              s_apb_pslverr;
  logic                              irq;

  // AXI4-Stream
  logic                              m_axis_tvalid;
  logic                              m_axis_tready;
  logic [AXIS_DATA_W-1:0]            m_axis_tdata;
  logic [AXIS_USER_W-1:0]            m_axis_tuser;
  logic                              m_axis_tlast;

  // Rising edges seen, for monitors that sample on the rising edge
  longint                            cycle_q = 0;

  always @(posedge clk) cycle_q <= cycle_q + 1;

endinterface
