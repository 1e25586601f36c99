// ============================================================================
// amr_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

module amr_ram_1r1w
  import amr_ram_pkg::*;
#(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata,
    input  logic                     re,
    input  logic [$clog2(DEPTH)-1:0] raddr,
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
        if (we) begin
          mem_q[waddr] <= wdata;
        end
      end

      // A read of the word written in the same cycle returns the old data.
      always_ff @(posedge clk) begin
        if (re) begin
          rdata_q <= mem_q[raddr];
        end
      end

      assign rdata = rdata_q;

    end else begin : g_macro

      // ======================================================================
      // Macro array
      // ======================================================================

      localparam int unsigned MACRO = rf_select(DEPTH, WIDTH);
      localparam macro_t M = rf_macro(MACRO);
      localparam int unsigned ROWS = (DEPTH + M.depth - 1) / M.depth;
      localparam int unsigned COLS = (WIDTH + M.width - 1) / M.width;
      localparam int unsigned ROW_W = COLS * M.width;
      localparam int unsigned MACRO_AW = unsigned'($clog2(M.depth));
      localparam int unsigned BANK_W = ROWS > 1 ? unsigned'($clog2(ROWS)) : 1;

      logic [MACRO_AW-1:0] macro_waddr;
      logic [MACRO_AW-1:0] macro_raddr;
      logic [  BANK_W-1:0] wbank;
      logic [  BANK_W-1:0] rbank;
      logic [   ROW_W-1:0] wdata_row;
      logic [   ROW_W-1:0] rdata_row    [ROWS];
      logic [  BANK_W-1:0] rbank_q;
      logic                read_q;
      logic [   ROW_W-1:0] rdata_sel;
      logic [   WIDTH-1:0] rdata_mux;
      logic [   WIDTH-1:0] hold_q;
      logic [   ROW_W-1:0] rdata_unused;

      // Address split
      if (ROWS > 1) begin : g_banked
        assign macro_waddr = waddr[MACRO_AW-1:0];
        assign macro_raddr = raddr[MACRO_AW-1:0];
        assign wbank = waddr[ADDR_W-1:MACRO_AW];
        assign rbank = raddr[ADDR_W-1:MACRO_AW];
      end else begin : g_single
        always_comb begin
          macro_waddr = '0;
          macro_raddr = '0;
          macro_waddr[ADDR_W-1:0] = waddr;
          macro_raddr[ADDR_W-1:0] = raddr;
        end

        assign wbank = '0;
        assign rbank = '0;
      end

      always_comb begin
        wdata_row = '0;
        wdata_row[WIDTH-1:0] = wdata;
      end

      // Tiles
      for (genvar row = 0; row < ROWS; row++) begin : g_row
        localparam logic [BANK_W-1:0] BANK = BANK_W'(unsigned'(row));

        for (genvar col = 0; col < COLS; col++) begin : g_col
          amr_ram_rf_macro #(
              .INDEX(MACRO)
          ) u_tile (
              .clk  (clk),
              .we   (we && wbank == BANK),
              .waddr(macro_waddr),
              .wdata(wdata_row[col*M.width+:M.width]),
              .re   (re && rbank == BANK),
              .raddr(macro_raddr),
              .rdata(rdata_row[row][col*M.width+:M.width])
          );
        end
      end

      // Read bank and hold
      // The wrapper keeps the last word itself, because the macro output is
      // only defined in the cycle after a read.
      always_ff @(posedge clk) begin
        read_q <= re;
      end

      always_ff @(posedge clk) begin
        if (re) begin
          rbank_q <= rbank;
        end
      end

      always_comb begin
        rdata_sel = '0;
        for (int unsigned row = 0; row < ROWS; row++) begin
          if (rbank_q == BANK_W'(row)) begin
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
