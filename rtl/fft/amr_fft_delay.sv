// ============================================================================
// amr_fft_delay.sv : fixed delay line for the butterfly feedback
// ============================================================================

module amr_fft_delay #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] in_data,
    output logic [WIDTH-1:0] out_data
);

  localparam int unsigned RAM_DEPTH_MIN = 16;

  generate
    if (DEPTH >= RAM_DEPTH_MIN) begin : g_ram

      // ======================================================================
      // RAM delay
      // ======================================================================

      localparam int unsigned ADDR_W = $clog2(DEPTH);

      logic [ADDR_W-1:0] write_addr_q;
      logic [ADDR_W-1:0] read_addr;
      logic [ WIDTH-1:0] ram_rdata;
      logic [ WIDTH-1:0] out_data_q;

      // The read runs two entries ahead of the write, so the word read is
      // the one written DEPTH - 2 cycles earlier, and the RAM read cycle and
      // the output register make up the last two.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          write_addr_q <= '0;
        end else begin
          write_addr_q <= write_addr_q + ADDR_W'(1);
        end
      end

      assign read_addr = write_addr_q + ADDR_W'(2);

      amr_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk  (clk),
          .we   (1'b1),
          .waddr(write_addr_q),
          .wdata(in_data),
          .re   (1'b1),
          .raddr(read_addr),
          .rdata(ram_rdata)
      );

      always_ff @(posedge clk) begin
        out_data_q <= ram_rdata;
      end

      assign out_data = out_data_q;

    end else begin : g_flops

      // ======================================================================
      // Shift register
      // ======================================================================

      logic [WIDTH-1:0] shift_q      [DEPTH];
      logic             rst_n_unused;

      assign rst_n_unused = rst_n;

      always_ff @(posedge clk) begin
        shift_q[0] <= in_data;
        for (int i = 1; i < DEPTH; i++) begin
          shift_q[i] <= shift_q[i-1];
        end
      end

      assign out_data = shift_q[DEPTH-1];

    end
  endgenerate

endmodule
