// ============================================================================
// amr_fifo_checker.sv : handshake and occupancy assertions for amr_fifo
// ============================================================================

module amr_fifo_checker #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 16
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push,
    input logic                       full,
    input logic                       pop,
    input logic [          WIDTH-1:0] rdata,
    input logic                       empty,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // Requests
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
  else $error("amr_fifo: push while full");

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("amr_fifo: pop while empty");

  // Occupancy
  // Properties that look one cycle back are guarded by the sampled reset of
  // both cycles, because disable iff sees the reset after it is released.
  a_count_step :
  assert property (@(posedge clk) rst_n && $past(
      rst_n
  ) |-> count == COUNT_W'($past(
      count
  ) + ($past(
      push
  ) && !$past(
      full
  )) - ($past(
      pop
  ) && !$past(
      empty
  ))))
  else
    $error(
        "amr_fifo: count %0d does not follow the accepted pushes and pops (was %0d push %b pop %b)",
        count,
        $past(
            count
        ),
        $past(
            push
        ),
        $past(
            pop
        )
    );

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
  else $error("amr_fifo: count %0d above depth", count);

  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      empty == (count == '0) && full == (count == COUNT_W'(DEPTH)))
  else $error("amr_fifo: flags disagree with count %0d", count);

  // The head only moves on a pop
  a_head_stable :
  assert property (@(posedge clk) rst_n && $past(rst_n) && $past(!empty && !pop) |-> $stable(rdata))
  else $error("amr_fifo: head changed without a pop");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {push, pop, full, empty, count}
  ) && (empty || !$isunknown(
      rdata
  )))
  else $error("amr_fifo: unknown control or head");

  // Reset empties the FIFO from the first clock edge in reset
  logic reset_seen_q = 1'b0;

  always @(posedge clk) begin
    reset_seen_q <= !rst_n;
  end

  a_reset_empty :
  assert property (@(posedge clk) !rst_n && reset_seen_q |-> empty && count == '0)
  else $error("amr_fifo: not empty in reset");

endmodule

bind amr_fifo amr_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_checker (.*);
