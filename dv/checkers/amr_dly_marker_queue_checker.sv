// ============================================================================
// amr_dly_marker_queue_checker.sv : FIFO assertions for the marker queue
// ============================================================================

module amr_dly_marker_queue_checker (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic pop,
    input logic full,
    input logic head_valid
);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full || pop)
  else $error("amr_dly_marker_queue: marker pushed into a full queue");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid)
  else $error("amr_dly_marker_queue: pop from an empty queue");

endmodule

bind amr_dly_marker_queue amr_dly_marker_queue_checker u_checker (.*);
