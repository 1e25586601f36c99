// ============================================================================
// amr_ch_delay.sv : fixed beat delay through a register file
// ============================================================================

module amr_ch_delay #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DELAY = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    output logic [WIDTH-1:0] out_data
);

  // The ring is written every cycle and read DELAY - 1 entries behind the
  // write pointer, so data leaves exactly DELAY cycles after it entered.
  localparam int unsigned DEPTH = 1 << $clog2(DELAY + 1);
  localparam int unsigned PTR_W = $clog2(DEPTH);

  logic [PTR_W-1:0] wr_ptr_q;
  logic [DELAY-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      valid_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_q + PTR_W'(1);
      valid_q  <= {valid_q[DELAY-2:0], in_valid};
    end
  end

  amr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ring (
      .clk  (clk),
      .we   (1'b1),
      .waddr(wr_ptr_q),
      .wdata(in_data),
      .re   (1'b1),
      .raddr(wr_ptr_q - PTR_W'(DELAY - 1)),
      .rdata(out_data)
  );

  assign out_valid = valid_q[DELAY-1];

endmodule
