// ============================================================================
// amr_regs_log.sv : error log FIFO of typed events
// ============================================================================

module amr_regs_log #(
    parameter int unsigned TYPES  = 19,
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned TYPE_W = 5,
    parameter int unsigned SEQ_W  = 8
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic [          TYPES-1:0] evt_log_event,
    input  logic [          SEQ_W-1:0] evt_log_sf_seq,
    input  logic                       apb_log_pop,
    output logic                       log_apb_valid,
    output logic [         TYPE_W-1:0] log_apb_type,
    output logic [          SEQ_W-1:0] log_apb_sf_seq,
    output logic [$clog2(DEPTH+1)-1:0] log_apb_level,
    output logic                       log_apb_overflow
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);

  logic [  TYPES-1:0]             pending_q;
  logic [  DEPTH-1:0][TYPE_W-1:0] entry_type_q;
  logic [  DEPTH-1:0][ SEQ_W-1:0] entry_seq_q;
  logic [  PTR_W-1:0]             write_ptr_q;
  logic [  PTR_W-1:0]             read_ptr_q;
  logic [LEVEL_W-1:0]             level_q;

  logic                           push_c;
  logic [ TYPE_W-1:0]             push_type_c;
  logic                           pop_c;
  logic                           full_c;
  logic [  TYPES-1:0]             sent_c;

  // ==========================================================================
  // Pending events, lowest type first
  // ==========================================================================

  // An event waits in its pending bit until the log takes it, one entry a
  // cycle. A second event of the same type while it waits shares its entry.
  always_comb begin
    push_c      = 1'b0;
    push_type_c = '0;
    sent_c      = '0;
    for (int i = TYPES - 1; i >= 0; i--) begin
      if (pending_q[i]) begin
        push_c      = 1'b1;
        push_type_c = TYPE_W'(unsigned'(i));
        sent_c      = TYPES'(1'b1) << i;
      end
    end
    pop_c  = apb_log_pop && level_q != '0;
    full_c = level_q == LEVEL_W'(DEPTH) && !pop_c;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= (pending_q & ~sent_c) | evt_log_event;
    end
  end

  // ==========================================================================
  // FIFO
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_type_q     <= '0;
      entry_seq_q      <= '0;
      write_ptr_q      <= '0;
      read_ptr_q       <= '0;
      level_q          <= '0;
      log_apb_overflow <= 1'b0;
    end else begin
      log_apb_overflow <= push_c && full_c;
      if (push_c && !full_c) begin
        entry_type_q[write_ptr_q] <= push_type_c;
        entry_seq_q[write_ptr_q]  <= evt_log_sf_seq;
        write_ptr_q               <= write_ptr_q + 1'b1;
      end
      if (pop_c) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if ((push_c && !full_c) && !pop_c) begin
        level_q <= level_q + 1'b1;
      end else if (!(push_c && !full_c) && pop_c) begin
        level_q <= level_q - 1'b1;
      end
    end
  end

  assign log_apb_valid  = level_q != '0;
  assign log_apb_type   = entry_type_q[read_ptr_q];
  assign log_apb_sf_seq = entry_seq_q[read_ptr_q];
  assign log_apb_level  = level_q;

endmodule
