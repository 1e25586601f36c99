// ============================================================================
// amr_macro_sp_model.sv : behaviour of a single-port SRAM macro
// ============================================================================

module amr_macro_sp_model #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    parameter string       NAME  = "fakeram"
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(DEPTH)-1:0] addr_in,
    input  logic [        WIDTH-1:0] wd_in,
    output logic [        WIDTH-1:0] rd_out
);

  // Words start unknown, so a read of an unwritten word returns X.
  logic [WIDTH-1:0] mem[DEPTH];

  // Access
  // The output is only defined the cycle after a read. It goes to X after
  // a write or an idle cycle, so a user that relies on it holding is caught.
  always @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && $isunknown({we_in, addr_in}))) begin
      $error("%s %m: unknown control (ce_in %b we_in %b addr_in %h)", NAME, ce_in, we_in, addr_in);
      for (int unsigned i = 0; i < DEPTH; i++) begin
        mem[i] <= 'x;
      end
      rd_out <= 'x;
    end else if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= 'x;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

  // Fault injection
  task automatic flip_bit(input int unsigned word_index, input int unsigned bit_index);
    mem[word_index%DEPTH][bit_index%WIDTH] = ~mem[word_index%DEPTH][bit_index%WIDTH];
  endtask

endmodule
