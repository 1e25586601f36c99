// ============================================================================
// amr_ram_sp_model.sv : output-buffer RAM stand-in for proofs
// ============================================================================

// Same ports and read timing as the wrapper in rtl/common, but sized for the
// output-buffer proof. Its symbols of at most three beats use the first two
// words of each of the four slots (slot s starts at word 111 s), which is
// asserted. Only the bits that the proof observes are stored in each half of
// a word: last, first, truncated, four tag bits of data_index and two data
// bits. Every other bit reads as zero.
module amr_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int unsigned SLOT_WORDS = 111;
  localparam int unsigned HALF = WIDTH / 2;
  localparam int unsigned KEPT = 9;
  localparam int unsigned POS[KEPT] = '{0, 49, 57, 63, 64, 65, 66, 81, 82};

  logic [       2*KEPT-1:0] mem_q   [8];
  logic [       2*KEPT-1:0] kept_in;
  logic [              1:0] slot;
  logic [$clog2(DEPTH)-1:0] word;
  logic [              2:0] index;

  always_comb begin
    slot = addr >= 3 * SLOT_WORDS ? 2'd3 : addr >= 2 * SLOT_WORDS ? 2'd2
         : addr >= SLOT_WORDS ? 2'd1 : 2'd0;
    word = addr - $clog2(DEPTH)'(slot * SLOT_WORDS);
    index = {slot, word[0]};
    if (en) assert (word < 2);
    for (int unsigned h = 0; h < 2; h++) begin
      for (int unsigned k = 0; k < KEPT; k++) begin
        kept_in[h*KEPT+k] = wdata[h*HALF+POS[k]];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (en && we) begin
      mem_q[index] <= kept_in;
    end
    if (en && !we) begin
      rdata <= '0;
      for (int unsigned h = 0; h < 2; h++) begin
        for (int unsigned k = 0; k < KEPT; k++) begin
          rdata[h*HALF+POS[k]] <= mem_q[index][h*KEPT+k];
        end
      end
    end
  end

endmodule
