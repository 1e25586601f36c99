// ============================================================================
// amr_out_buffer.sv : four-symbol output buffer and AXI4-Stream master
// ============================================================================

module amr_out_buffer
  import amr_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        soft_rst,
    input  logic                        dmp_obuf_valid,
    input  llr_beat_t                   dmp_obuf_beat,
    input  logic      [SYM_BEATS_W-1:0] dmp_obuf_sym_beats,
    output logic                        m_axis_tvalid,
    input  logic                        m_axis_tready,
    output logic      [AXIS_DATA_W-1:0] m_axis_tdata,
    output logic      [AXIS_USER_W-1:0] m_axis_tuser,
    output logic                        m_axis_tlast,
    output logic                        obuf_regs_delivered,
    output logic                        obuf_regs_dropped
);

  assign m_axis_tvalid       = 1'b0;
  assign m_axis_tdata        = '0;
  assign m_axis_tuser        = '0;
  assign m_axis_tlast        = 1'b0;
  assign obuf_regs_delivered = 1'b0;
  assign obuf_regs_dropped   = 1'b0;

endmodule
