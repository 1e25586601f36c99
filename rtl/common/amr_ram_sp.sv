// ============================================================================
// amr_ram_sp.sv : single-port RAM wrapper
// ============================================================================

module amr_ram_sp
  import amr_ram_pkg::*;
#(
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

  localparam int unsigned ADDR_W = unsigned'($clog2(DEPTH));
  localparam bit USE_MACRO = DEPTH * WIDTH > FLOP_MAX_BITS;

  generate
    if (!USE_MACRO) begin : g_flops

      // ======================================================================
      // Flop array
      // ======================================================================

      logic [WIDTH-1:0] mem_q[DEPTH];
      logic [WIDTH-1:0] rdata_q;

      always_ff @(posedge clk) begin
        if (en && we) begin
          mem_q[addr] <= wdata;
        end
      end

      always_ff @(posedge clk) begin
        if (en && !we) begin
          rdata_q <= mem_q[addr];
        end
      end

      assign rdata = rdata_q;

    end else begin : g_macro

      // ======================================================================
      // Macro array
      // ======================================================================

      localparam int unsigned MACRO = sp_select(DEPTH, WIDTH);
      localparam macro_t M = sp_macro(MACRO);
      localparam int unsigned ROWS = (DEPTH + M.depth - 1) / M.depth;
      localparam int unsigned COLS = (WIDTH + M.width - 1) / M.width;
      localparam int unsigned ROW_W = COLS * M.width;
      localparam int unsigned MACRO_AW = unsigned'($clog2(M.depth));
      localparam int unsigned BANK_W = ROWS > 1 ? unsigned'($clog2(ROWS)) : 1;

      logic [MACRO_AW-1:0] macro_addr;
      logic [  BANK_W-1:0] bank;
      logic [   ROW_W-1:0] wdata_row;
      logic [   ROW_W-1:0] rdata_row    [ROWS];
      logic [  BANK_W-1:0] bank_q;
      logic                read_q;
      logic [   ROW_W-1:0] rdata_sel;
      logic [   WIDTH-1:0] rdata_mux;
      logic [   WIDTH-1:0] hold_q;
      logic [   ROW_W-1:0] rdata_unused;

      // Address split
      if (ROWS > 1) begin : g_banked
        assign macro_addr = addr[MACRO_AW-1:0];
        assign bank = addr[ADDR_W-1:MACRO_AW];
      end else begin : g_single
        always_comb begin
          macro_addr = '0;
          macro_addr[ADDR_W-1:0] = addr;
        end

        assign bank = '0;
      end

      always_comb begin
        wdata_row = '0;
        wdata_row[WIDTH-1:0] = wdata;
      end

      // Tiles
      for (genvar row = 0; row < ROWS; row++) begin : g_row
        localparam logic [BANK_W-1:0] BANK = BANK_W'(unsigned'(row));

        for (genvar col = 0; col < COLS; col++) begin : g_col
          amr_ram_sp_macro #(
              .INDEX(MACRO)
          ) u_tile (
              .clk  (clk),
              .ce   (en && bank == BANK),
              .we   (we),
              .addr (macro_addr),
              .wdata(wdata_row[col*M.width+:M.width]),
              .rdata(rdata_row[row][col*M.width+:M.width])
          );
        end
      end

      // Read bank and hold
      // The wrapper keeps the last word itself, because the macro output is
      // only defined in the cycle after a read.
      always_ff @(posedge clk) begin
        read_q <= en && !we;
      end

      always_ff @(posedge clk) begin
        if (en && !we) begin
          bank_q <= bank;
        end
      end

      always_comb begin
        rdata_sel = '0;
        for (int unsigned row = 0; row < ROWS; row++) begin
          if (bank_q == BANK_W'(row)) begin
            rdata_sel = rdata_row[row];
          end
        end
      end

      assign rdata_mux = rdata_sel[WIDTH-1:0];

      always_ff @(posedge clk) begin
        if (read_q) begin
          hold_q <= rdata_mux;
        end
      end

      assign rdata = read_q ? rdata_mux : hold_q;

      // Spare columns of the last tile
      assign rdata_unused = rdata_sel;

    end
  endgenerate

endmodule
