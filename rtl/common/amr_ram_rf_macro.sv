// ============================================================================
// amr_ram_rf_macro.sv : one register-file macro of the table
// ============================================================================

module amr_ram_rf_macro
  import amr_ram_pkg::*;
#(
    parameter int unsigned INDEX = 0,
    localparam macro_t M = rf_macro(INDEX),
    localparam int unsigned AW = unsigned'($clog2(M.depth))
) (
    input  logic               clk,
    input  logic               we,
    input  logic [     AW-1:0] waddr,
    input  logic [M.width-1:0] wdata,
    input  logic               re,
    input  logic [     AW-1:0] raddr,
    output logic [M.width-1:0] rdata
);

  // Every branch names its instance u_macro, to let fault injection reach
  // the model without knowing which macro was picked.
  generate
    case (INDEX)
      0: begin : g_macro
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (re),
            .raddr_in (raddr),
            .rdata_out(rdata),
            .wclk     (clk),
            .wen_in   (we),
            .waddr_in (waddr),
            .wdata_in (wdata),
            .wmask_in ({M.width{1'b1}})
        );
      end
      1: begin : g_macro
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .ren_in   (re),
            .raddr_in (raddr),
            .rdata_out(rdata),
            .wclk     (clk),
            .wen_in   (we),
            .waddr_in (waddr),
            .wdata_in (wdata),
            .wmask_in ({M.width{1'b1}})
        );
      end
      default:
      begin : g_macro
        fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .ren_in   (re),
            .raddr_in (raddr),
            .rdata_out(rdata),
            .wclk     (clk),
            .wen_in   (we),
            .waddr_in (waddr),
            .wdata_in (wdata),
            .wmask_in ({M.width{1'b1}})
        );
      end
    endcase
  endgenerate

endmodule
