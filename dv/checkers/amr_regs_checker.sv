// ============================================================================
// amr_regs_checker.sv : APB4 protocol and register-block rules
// ============================================================================

module amr_regs_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pwrite,
    input logic [11:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic [31:0] s_apb_prdata,
    input logic        s_apb_pready,
    input logic        s_apb_pslverr,
    input logic        regs_irq,
    input logic [20:0] irq_status,
    input logic [20:0] irq_enable
);

  // Master side: an access phase follows its setup phase with stable fields
  a_enable_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable);

  a_stable_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_apb_psel && s_apb_penable && !s_apb_pready
      |=> $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ));

  // Slave side
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready);

  a_error_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_apb_pslverr |-> s_apb_psel && s_apb_penable && s_apb_pready);

  a_read_data_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(s_apb_psel && s_apb_penable) |-> s_apb_prdata == '0);

  a_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_psel && s_apb_penable && $past(
      rst_n
  ) |-> s_apb_pready);

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) regs_irq == |($past(
      irq_status
  ) & $past(
      irq_enable
  )));

  c_error :
  cover property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr);

endmodule

bind amr_regs amr_regs_checker u_amr_regs_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_paddr  (s_apb_paddr),
    .s_apb_pwdata (s_apb_pwdata),
    .s_apb_prdata (s_apb_prdata),
    .s_apb_pready (s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .regs_irq     (regs_irq),
    .irq_status   (irq_status_q),
    .irq_enable   (irq_enable_q)
);
