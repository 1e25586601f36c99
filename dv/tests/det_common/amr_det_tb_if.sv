// ============================================================================
// amr_det_tb_if.sv : frame detector testbench interface
// ============================================================================

`timescale 1ns / 1ps

interface amr_det_tb_if
  import amr_pkg::*;
(
    input logic clk
);
  logic                       rst_n;
  logic                       valid;
  sample_beat_t               beat;
  logic         [CYCLE_W-1:0] cycle;
  logic                       det_valid;
  det_sync_t                  det_sync;
endinterface
