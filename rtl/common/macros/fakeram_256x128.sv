// ============================================================================
// fakeram_256x128.sv : simulation model of the 256 x 128 SRAM macro
// ============================================================================

module fakeram_256x128 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [127:0] wd_in,
    output logic [127:0] rd_out
);

  amr_macro_sp_model #(
      .DEPTH(256),
      .WIDTH(128),
      .NAME ("fakeram_256x128")
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

  task automatic flip_bit(input int unsigned word_index, input int unsigned bit_index);
    u_model.flip_bit(word_index, bit_index);
  endtask

endmodule
