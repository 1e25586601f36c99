// ============================================================================
// amr_ctrl_account.sv : superframe numbers and symbol drops over resets
// ============================================================================

module amr_ctrl_account
  import amr_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   soft_rst,
    input  logic [   SF_SEQ_W-1:0] sched_sf_seq,
    input  logic                   sched_sym_framed,
    input  logic                   sched_sym_abandoned,
    input  logic                   dly_sym_dropped,
    input  logic                   align_sym_dropped,
    input  logic                   fft_sym_dropped,
    input  logic                   dmp_sym_valid,
    input  logic                   dmp_sym_first,
    input  logic                   obuf_sym_dropped,
    input  logic                   axis_tvalid,
    input  logic                   axis_tready,
    input  logic                   axis_tlast,
    input  logic [AXIS_USER_W-1:0] obuf_axis_tuser,
    output logic [AXIS_USER_W-1:0] account_axis_tuser,
    output logic [   SF_SEQ_W-1:0] account_sf_seq,
    output logic                   account_sym_dropped
);

  localparam int unsigned COUNT_W = 8;

  // ==========================================================================
  // Superframe numbers over a soft reset
  // ==========================================================================

  // The schedule restarts its count at a soft reset, so a base held on the
  // full reset keeps the numbers at the ports rising. A packet keeps the
  // base of its first beat, which a truncated packet needs. The schedule is
  // already in reset in the cycle the bit rises, so its last number is
  // taken from a copy held while the bit is low.
  logic                      soft_rst_q;
  logic       [SF_SEQ_W-1:0] sf_last_q;
  logic       [SF_SEQ_W-1:0] sf_base_q;
  logic                      pkt_open_q;
  logic       [SF_SEQ_W-1:0] pkt_base_q;
  logic       [SF_SEQ_W-1:0] pkt_base;
  axis_user_t                axis_user;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_rst_q <= 1'b0;
      sf_last_q  <= '0;
      sf_base_q  <= '0;
      pkt_open_q <= 1'b0;
      pkt_base_q <= '0;
    end else begin
      soft_rst_q <= soft_rst;
      if (!soft_rst) begin
        sf_last_q <= sched_sf_seq;
      end
      if (soft_rst && !soft_rst_q) begin
        sf_base_q <= sf_base_q + sf_last_q + SF_SEQ_W'(1'b1);
      end
      if (axis_tvalid && axis_tready && axis_tlast) begin
        pkt_open_q <= 1'b0;
      end else if (axis_tvalid) begin
        pkt_open_q <= 1'b1;
      end
      if (!pkt_open_q) begin
        pkt_base_q <= sf_base_q;
      end
    end
  end

  assign pkt_base = pkt_open_q ? pkt_base_q : sf_base_q;

  always_comb begin
    axis_user          = axis_user_t'(obuf_axis_tuser);
    axis_user.sf_seq   = axis_user.sf_seq + pkt_base;
    account_axis_tuser = axis_user;
  end

  assign account_sf_seq = sched_sf_seq + sf_base_q;

  // ==========================================================================
  // Symbols between the schedule and the output buffer
  // ==========================================================================

  // Every DATA slot the schedule creates is counted here until its symbol
  // reaches the output buffer, which counts it from there. A symbol lost on
  // the way, or still on the way at a soft reset, is added to the drops.
  logic               arrived_c;
  logic [COUNT_W-1:0] lost_c;
  logic [COUNT_W-1:0] flight_q;
  logic [COUNT_W-1:0] flight_next_c;
  logic [COUNT_W-1:0] drops_q;
  logic               emit_c;

  always_comb begin
    arrived_c = dmp_sym_valid && dmp_sym_first && !soft_rst;
    lost_c        = COUNT_W'(sched_sym_abandoned) + COUNT_W'(dly_sym_dropped)
                  + COUNT_W'(align_sym_dropped) + COUNT_W'(fft_sym_dropped);
    flight_next_c = flight_q + COUNT_W'(sched_sym_framed) - COUNT_W'(arrived_c) - lost_c;
    emit_c = drops_q != '0 && !obuf_sym_dropped;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q            <= '0;
      drops_q             <= '0;
      account_sym_dropped <= 1'b0;
    end else begin
      if (soft_rst) begin
        flight_q <= '0;
        drops_q  <= drops_q + flight_next_c + lost_c - COUNT_W'(emit_c);
      end else begin
        flight_q <= flight_next_c;
        drops_q  <= drops_q + lost_c - COUNT_W'(emit_c);
      end
      account_sym_dropped <= obuf_sym_dropped || emit_c;
    end
  end

endmodule
