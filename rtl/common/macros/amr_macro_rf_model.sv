// ============================================================================
// amr_macro_rf_model.sv : behaviour of a 1R1W register-file macro
// ============================================================================

module amr_macro_rf_model #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    parameter string       NAME  = "fakeregfile"
) (
    input  logic                     rclk,
    input  logic                     ren_in,
    input  logic [$clog2(DEPTH)-1:0] raddr_in,
    output logic [        WIDTH-1:0] rdata_out,
    input  logic                     wclk,
    input  logic                     wen_in,
    input  logic [$clog2(DEPTH)-1:0] waddr_in,
    input  logic [        WIDTH-1:0] wdata_in,
    input  logic [        WIDTH-1:0] wmask_in
);

  // Words start unknown, so a read of an unwritten word returns X.
  logic [WIDTH-1:0] mem[DEPTH];

  // Write port
  always @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      $error("%s %m: unknown write control (wen_in %b waddr_in %h)", NAME, wen_in, waddr_in);
      for (int unsigned i = 0; i < DEPTH; i++) begin
        mem[i] <= 'x;
      end
    end else if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read port
  // With both clocks tied together, a read of the word being written
  // returns the old data. The output goes to X after a cycle without a read.
  always @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in && $isunknown(raddr_in))) begin
      $error("%s %m: unknown read control (ren_in %b raddr_in %h)", NAME, ren_in, raddr_in);
      rdata_out <= 'x;
    end else if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

  // Fault injection
  task automatic flip_bit(input int unsigned word_index, input int unsigned bit_index);
    mem[word_index%DEPTH][bit_index%WIDTH] = ~mem[word_index%DEPTH][bit_index%WIDTH];
  endtask

endmodule
