// ============================================================================
// amr_ch_refresh_checker.sv : midamble refresh and slip report rules
// ============================================================================

module amr_ch_refresh_checker
  import amr_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              t1_first,
    input logic              refresh_start,
    input logic signed [1:0] slip,
    input logic              skipped,
    input logic              store_lost,
    input logic              status_valid,
    input ch_status_t        status
);

  // ==========================================================================
  // Refresh
  // ==========================================================================

  a_no_refresh_on_slip :
  assert property (@(posedge clk) disable iff (!rst_n) refresh_start |-> slip == 2'sd0);

  // ==========================================================================
  // Reports
  // ==========================================================================

  logic reported_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reported_q <= 1'b0;
    end else if (t1_first) begin
      reported_q <= 1'b0;
    end else if (status_valid) begin
      reported_q <= 1'b1;
    end
  end

  a_one_report_a_pair :
  assert property (@(posedge clk) disable iff (!rst_n) status_valid |-> !reported_q);

  a_skip_reported :
  assert property (@(posedge clk) disable iff (!rst_n) skipped |-> status_valid);

  a_report_of_a_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_valid |-> status.desc.slot_type == SLOT_PAIR && status.slip != -2'sd2);

  c_slip_reported :
  cover property (@(posedge clk) disable iff (!rst_n) status_valid && status.slip != 2'sd0);

  // ==========================================================================
  // Store lost after a refresh
  // ==========================================================================

  logic refreshed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refreshed_q <= 1'b0;
    end else if (refresh_start) begin
      refreshed_q <= 1'b1;
    end else if (t1_first) begin
      refreshed_q <= 1'b0;
    end
  end

  a_lost_after_refresh :
  assert property (@(posedge clk) disable iff (!rst_n) store_lost |-> refreshed_q);

endmodule

bind amr_ch_refresh amr_ch_refresh_checker u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .t1_first     (t1_first),
    .refresh_start(decide && refresh_go),
    .slip         (slip_q),
    .skipped      (skipped),
    .store_lost   (store_lost),
    .status_valid (status_valid),
    .status       (status)
);
