// ============================================================================
// amr_regs.sv : APB4 registers, shadowed configuration and counters
// ============================================================================

module amr_regs
  import amr_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  logic           s_apb_psel,
    input  logic           s_apb_penable,
    input  logic           s_apb_pwrite,
    input  logic    [11:0] s_apb_paddr,
    input  logic    [31:0] s_apb_pwdata,
    input  logic    [ 3:0] s_apb_pstrb,
    input  logic    [ 2:0] s_apb_pprot,
    output logic    [31:0] s_apb_prdata,
    output logic           s_apb_pready,
    output logic           s_apb_pslverr,
    output cfg_t           regs_cfg,
    output logic           regs_soft_rst,
    input  logic           ctrl_regs_sf_boundary,
    input  logic           ctrl_regs_apply_now,
    input  status_t        ctrl_regs_status,
    input  events_t        unit_regs_events,
    output logic           regs_irq
);

  assign s_apb_prdata  = '0;
  assign s_apb_pready  = 1'b0;
  assign s_apb_pslverr = 1'b0;
  assign regs_cfg      = '0;
  assign regs_soft_rst = 1'b0;
  assign regs_irq      = 1'b0;

endmodule
