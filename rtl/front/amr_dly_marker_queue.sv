// ============================================================================
// amr_dly_marker_queue.sv : pending slot markers of the delay line
// ============================================================================

module amr_dly_marker_queue
  import amr_pkg::*;
#(
    parameter int unsigned DEPTH = 8
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     push,
    input  logic       [CYCLE_W-1:0] push_cycle,
    input  logic       [ LANE_W-1:0] push_phase,
    input  slot_desc_t               push_desc,
    input  logic                     pop,
    output logic                     head_valid,
    output logic       [CYCLE_W-1:0] head_cycle,
    output logic       [ LANE_W-1:0] head_phase,
    output slot_desc_t               head_desc,
    output logic                     full
);

  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef struct packed {
    logic [CYCLE_W-1:0] cycle;
    logic [LANE_W-1:0]  phase;
    slot_desc_t         desc;
  } marker_t;

  marker_t               entry_q     [DEPTH];
  logic    [INDEX_W-1:0] write_ptr_q;
  logic    [INDEX_W-1:0] read_ptr_q;
  logic    [COUNT_W-1:0] count_q;
  logic                  do_push;
  logic                  do_pop;

  assign full       = count_q == COUNT_W'(DEPTH);
  assign head_valid = count_q != '0;
  assign do_push    = push && (!full || pop);
  assign do_pop     = pop && head_valid;

  // Entries
  always_ff @(posedge clk) begin
    if (do_push) begin
      entry_q[write_ptr_q] <= '{cycle: push_cycle, phase: push_phase, desc: push_desc};
    end
  end

  // Pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (do_push) begin
        write_ptr_q <= write_ptr_q + INDEX_W'(1'b1);
      end
      if (do_pop) begin
        read_ptr_q <= read_ptr_q + INDEX_W'(1'b1);
      end
      if (do_push != do_pop) begin
        count_q <= do_push ? count_q + COUNT_W'(1'b1) : count_q - COUNT_W'(1'b1);
      end
    end
  end

  assign head_cycle = entry_q[read_ptr_q].cycle;
  assign head_phase = entry_q[read_ptr_q].phase;
  assign head_desc  = entry_q[read_ptr_q].desc;

endmodule
