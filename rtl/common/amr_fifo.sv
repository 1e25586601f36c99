// ============================================================================
// amr_fifo.sv : synchronous show-ahead FIFO
// ============================================================================

module amr_fifo #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 16
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push,
    input  logic [          WIDTH-1:0] wdata,
    output logic                       full,
    input  logic                       pop,
    output logic [          WIDTH-1:0] rdata,
    output logic                       empty,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned COUNT_W = unsigned'($clog2(DEPTH + 1));
  localparam int unsigned PTR_W = DEPTH > 1 ? unsigned'($clog2(DEPTH)) : 1;
  localparam bit USE_RAM = DEPTH * WIDTH > amr_ram_pkg::FLOP_MAX_BITS;

  logic               push_accept;
  logic               pop_accept;
  logic               store_write;
  logic               store_read;
  logic [  PTR_W-1:0] wr_ptr_q;
  logic [  PTR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] store_count_q;

  // A push while full and a pop while empty are dropped.
  assign push_accept = push && !full;
  assign pop_accept  = pop && !empty;

  // ==========================================================================
  // Storage pointers and occupancy
  // ==========================================================================

  // In the RAM style these count the RAM words alone, not the head registers.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
    end else if (store_write) begin
      wr_ptr_q <= wr_ptr_q == PTR_W'(DEPTH - 1) ? '0 : wr_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
    end else if (store_read) begin
      rd_ptr_q <= rd_ptr_q == PTR_W'(DEPTH - 1) ? '0 : rd_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_count_q <= '0;
    end else if (store_write != store_read) begin
      store_count_q <= store_write ? store_count_q + 1'b1 : store_count_q - 1'b1;
    end
  end

  generate
    if (!USE_RAM) begin : g_flops

      // ======================================================================
      // Flop storage
      // ======================================================================

      logic [WIDTH-1:0] mem_q[DEPTH];

      assign store_write = push_accept;
      assign store_read  = pop_accept;

      always_ff @(posedge clk) begin
        if (store_write) begin
          mem_q[wr_ptr_q] <= wdata;
        end
      end

      assign rdata = mem_q[rd_ptr_q];
      assign count = store_count_q;
      assign empty = store_count_q == '0;
      assign full  = store_count_q == COUNT_W'(DEPTH);

    end else begin : g_ram

      // ======================================================================
      // RAM storage with a two-word prefetch
      // ======================================================================

      // A word written to the RAM can be read one cycle later and reaches
      // the head one cycle after that. A push while the RAM is empty goes
      // straight to the head registers, behind any word still in flight, to
      // keep the head from waiting on the RAM.
      logic [WIDTH-1:0] ram_rdata;
      logic             inflight_q;
      logic [      1:0] head_count_q;
      logic [WIDTH-1:0] head_q       [2];
      logic [      1:0] head_kept;
      logic [      1:0] head_fill;
      logic             bypass;
      logic             arrive;
      logic [WIDTH-1:0] arrive_data;

      assign head_kept = head_count_q - {1'b0, pop_accept};
      assign head_fill = head_kept + {1'b0, inflight_q};
      assign bypass = push_accept && store_count_q == '0 && head_fill != 2'd2;
      assign store_write = push_accept && !bypass;
      assign store_read = store_count_q != '0 && head_fill <= 2'd1;
      assign arrive = inflight_q || bypass;
      assign arrive_data = inflight_q ? ram_rdata : wdata;

      amr_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk  (clk),
          .we   (store_write),
          .waddr(wr_ptr_q),
          .wdata(wdata),
          .re   (store_read),
          .raddr(rd_ptr_q),
          .rdata(ram_rdata)
      );

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          inflight_q <= 1'b0;
        end else begin
          inflight_q <= store_read;
        end
      end

      // Head registers
      // A word from the RAM and a bypassed push can arrive together, and
      // then the push takes the second place.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          head_count_q <= '0;
        end else if (pop_accept || arrive) begin
          head_count_q <= head_fill + {1'b0, bypass};
        end
      end

      always_ff @(posedge clk) begin
        if (pop_accept && head_count_q == 2'd2) begin
          head_q[0] <= head_q[1];
        end else if (arrive && head_kept == 2'd0) begin
          head_q[0] <= arrive_data;
        end
      end

      always_ff @(posedge clk) begin
        if (arrive && head_kept == 2'd1) begin
          head_q[1] <= arrive_data;
        end else if (inflight_q && bypass && head_kept == 2'd0) begin
          head_q[1] <= wdata;
        end
      end

      assign rdata = head_q[0];
      assign empty = head_count_q == 2'd0;
      assign count = store_count_q + COUNT_W'(inflight_q) + COUNT_W'(head_count_q);
      assign full  = count == COUNT_W'(DEPTH);

    end
  endgenerate

endmodule
