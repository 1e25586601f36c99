// ============================================================================
// amr_corrector_checker.sv : swap and latency assertions for amr_corrector
// ============================================================================

module amr_corrector_checker
  import amr_pkg::*;
#(
    parameter int unsigned LATENCY = 7
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     dly_corr_valid,
    input slot_beat_t               dly_corr_beat,
    input logic                     ctrl_corr_arm,
    input logic                     ctrl_corr_keep,
    input logic                     eq_corr_delta_valid,
    input logic                     corr_align_valid,
    input slot_beat_t               corr_align_beat,
    input logic signed [COEF_W-1:0] c11_q,
    input logic signed [COEF_W-1:0] c12_q,
    input logic signed [COEF_W-1:0] c21_q,
    input logic signed [COEF_W-1:0] c22_q,
    input logic        [ NCO_W-1:0] step_abs_q,
    input logic        [ NCO_W-1:0] step_q
);

  // Requests armed since the last boundary that could take them, kept apart
  // from the design's own pending registers. A delta that arrives less than
  // DELTA_HOLD cycles after a new set is taken is never armed.
  localparam int unsigned DELTA_HOLD = 576;

  logic                            set_armed_q;
  logic                            set_keep_q;
  logic                            delta_armed_q;
  logic                            start;
  slot_type_e                      start_type;
  logic                            set_boundary;
  logic                            delta_boundary;
  logic       [       LATENCY-1:0] valid_q;
  logic                            prev_ok_q;
  logic                            set_taken_q;
  logic                            delta_taken_q;
  logic       [4*COEF_W+NCO_W-1:0] coef_prev_q;
  logic       [         NCO_W-1:0] step_prev_q;
  logic                            new_set;
  logic       [               9:0] since_set_q;
  logic                            delta_late;

  assign start          = dly_corr_valid && dly_corr_beat.slot_start;
  assign start_type     = dly_corr_beat.desc.slot_type;
  assign set_boundary   = start && start_type != SLOT_PAIR && start_type != SLOT_PAIR2;
  assign delta_boundary = start && start_type == SLOT_DATA;
  assign new_set        = set_boundary && set_armed_q && !set_keep_q;
  assign delta_late     = new_set || since_set_q < 10'(DELTA_HOLD - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_armed_q   <= 1'b0;
      set_keep_q    <= 1'b0;
      delta_armed_q <= 1'b0;
      valid_q       <= '0;
      prev_ok_q     <= 1'b0;
      set_taken_q   <= 1'b0;
      delta_taken_q <= 1'b0;
      coef_prev_q   <= '0;
      step_prev_q   <= '0;
      since_set_q   <= '1;
    end else begin
      prev_ok_q     <= 1'b1;
      set_taken_q   <= new_set;
      delta_taken_q <= delta_boundary && delta_armed_q;
      coef_prev_q   <= {c11_q, c12_q, c21_q, c22_q, step_abs_q};
      step_prev_q   <= step_q;
      if (ctrl_corr_arm) begin
        set_armed_q <= 1'b1;
        set_keep_q  <= ctrl_corr_keep;
      end else if (set_boundary) begin
        set_armed_q <= 1'b0;
      end
      if (new_set) begin
        since_set_q <= '0;
      end else if (since_set_q != '1) begin
        since_set_q <= since_set_q + 1'b1;
      end
      if (eq_corr_delta_valid && !delta_late) begin
        delta_armed_q <= 1'b1;
      end else if (delta_boundary || new_set) begin
        delta_armed_q <= 1'b0;
      end
      valid_q <= {valid_q[LATENCY-2:0], dly_corr_valid};
    end
  end

  // ==========================================================================
  // Swap rules
  // ==========================================================================

  a_coef_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
    prev_ok_q && {c11_q, c12_q, c21_q, c22_q, step_abs_q} != coef_prev_q |-> set_taken_q)
  else $error("amr_corrector: coefficients changed outside an armed boundary");

  a_step_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
    prev_ok_q && step_q != step_prev_q |-> set_taken_q || delta_taken_q)
  else $error("amr_corrector: NCO step changed outside an armed boundary");

  // ==========================================================================
  // Stream
  // ==========================================================================

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) corr_align_valid == valid_q[LATENCY-1])
  else $error("amr_corrector: output valid is not input valid delayed by %0d", LATENCY);

  a_start_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    corr_align_beat.slot_start |-> corr_align_valid)
  else $error("amr_corrector: slot start on an invalid beat");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {corr_align_valid, corr_align_beat.slot_start}
  ))
  else $error("amr_corrector: control output unknown");

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_delta_after_set :
  cover property (@(posedge clk) disable iff (!rst_n) eq_corr_delta_valid && delta_late);

endmodule

bind amr_corrector amr_corrector_checker #(.LATENCY(LATENCY)) u_checker (.*);
