// ============================================================================
// amr_est_bins.sv : training bin store and tone-pair sequencer
// ============================================================================

module amr_est_bins
  import amr_pkg::*;
  import amr_est_table_pkg::*;
#(
    parameter int unsigned POWER_W = 32
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      flush,
    input  logic       [        3:0]                  capture_bins_shift,
    input  logic                                      capture_lower_half,
    input  logic       [        7:0]                  cfg_weak_shift,
    input  logic                                      core_bins_valid,
    input  logic                                      core_bins_first,
    input  logic                                      core_bins_last,
    input  cplx_wide_t [  LANES-1:0]                  core_bins_bin,
    input  logic                                      core_bins_overflow,
    output logic                                      bins_lane_valid,
    output logic                                      bins_lane_last,
    output logic       [        1:0]                  bins_lane_used,
    output logic       [        1:0]                  bins_lane_clip,
    output logic       [        1:0][EST_GROUP_W-1:0] bins_lane_group,
    output cplx_t      [        1:0]                  bins_lane_p1,
    output cplx_t      [        1:0]                  bins_lane_m1,
    output cplx_t      [        1:0]                  bins_lane_p2,
    output cplx_t      [        1:0]                  bins_lane_m2,
    output logic       [POWER_W-1:0]                  bins_lane_threshold,
    output logic                                      bins_post_overflow,
    output logic                                      bins_edge_valid,
    output logic                                      bins_edge_window,
    output logic       [        7:0]                  bins_edge_cycle,
    output cplx_t      [        1:0]                  bins_edge_tone,
    output logic       [POWER_W-1:0]                  bins_edge_power
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned SLOTS = 6;
  localparam int unsigned ADDR_W = 7;
  localparam int unsigned DEPTH = 1 << ADDR_W;
  localparam int unsigned ENTRY_W = 2 * TONE_W + 1;
  localparam int unsigned WORD_W = SLOTS * ENTRY_W;
  localparam int unsigned STEP_W = $clog2(EST_STEPS);
  localparam int unsigned OUT_CYCLE_W = 8;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned BANKS = 4;

  // Row widths of the generated tables, wider than their structs
  localparam int unsigned CYCLE_ROW_W = 24;
  localparam int unsigned STEP_ROW_W = 40;
  localparam int unsigned POWER_SHIFT = 9;
  localparam int unsigned TONE_POWER_W = 2 * TONE_W - POWER_SHIFT;
  localparam logic signed [TONE_W-1:0] TONE_MAX = TONE_W'((1 << (TONE_W - 1)) - 1);

  // Core lanes kept in the store, in store order
  localparam int STORED_LANE[SLOTS] = '{0, 1, 2, 5, 6, 7};

  typedef struct packed {
    logic                     clip;
    logic signed [TONE_W-1:0] re;
    logic signed [TONE_W-1:0] im;
  } entry_t;

  typedef struct packed {
    logic              valid;
    logic              pos_late;
    logic [SLOT_W-1:0] pos_slot;
    logic              neg_late;
    logic [SLOT_W-1:0] neg_slot;
  } pair_slot_t;

  typedef struct packed {
    logic [EST_GROUP_W-1:0] second_group;
    logic [EST_GROUP_W-1:0] first_group;
    logic [OUT_CYCLE_W-1:0] ready;
    logic [ADDR_W-1:0]      addr;
    pair_slot_t             first;
    pair_slot_t             second;
  } step_t;

  typedef struct packed {
    logic              late;
    logic [ADDR_W-1:0] addr;
    logic [SLOTS-1:0]  upper;
    logic [SLOTS-1:0]  lower;
  } cycle_t;

  // ==========================================================================
  // Stage 1: core output register
  // ==========================================================================

  logic                         started_q;
  logic                         window_q;
  logic                         window_done_q;
  logic                         valid_w1;
  logic                         window_w1;
  logic       [OUT_CYCLE_W-1:0] cycle_w1;
  cplx_wide_t [      SLOTS-1:0] bin_w1;
  logic                         keep_bin;
  logic                         next_window;
  logic       [OUT_CYCLE_W-1:0] next_cycle;

  // Only the first two windows after a restart are the pair's.
  assign keep_bin    = core_bins_valid && !window_done_q && (core_bins_first || started_q);
  assign next_window = core_bins_first ? window_q : window_w1;
  assign next_cycle  = core_bins_first ? '0 : cycle_w1 + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q     <= 1'b0;
      window_q      <= 1'b0;
      window_done_q <= 1'b0;
      valid_w1      <= 1'b0;
      window_w1     <= 1'b0;
      cycle_w1      <= '0;
    end else if (flush) begin
      started_q     <= 1'b0;
      window_q      <= 1'b0;
      window_done_q <= 1'b0;
      valid_w1      <= 1'b0;
      window_w1     <= 1'b0;
      cycle_w1      <= '0;
    end else begin
      valid_w1 <= keep_bin;
      if (keep_bin) begin
        started_q     <= 1'b1;
        window_q      <= 1'b1;
        window_w1     <= next_window;
        cycle_w1      <= next_cycle;
        window_done_q <= next_window && next_cycle == '1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (keep_bin) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        bin_w1[slot] <= core_bins_bin[STORED_LANE[slot]];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bins_post_overflow <= 1'b0;
    end else if (flush) begin
      bins_post_overflow <= 1'b0;
    end else if (keep_bin && core_bins_last && core_bins_overflow) begin
      bins_post_overflow <= 1'b1;
    end
  end

  // ==========================================================================
  // Stage 2: normalization and cycle map
  // ==========================================================================

  // Shift right with rounding, then saturate symmetrically so that a power
  // of two full-scale tones still fits 32 bits unsigned.
  function automatic logic [TONE_W:0] normalize(input logic signed [CORE_W-1:0] value,
                                                input logic [3:0] shift);
    logic signed [  CORE_W:0] scaled;
    logic                     clip;
    logic signed [TONE_W-1:0] out;
    if (shift == 0) begin
      scaled = (CORE_W + 1)'(value);
    end else begin
      scaled = ((CORE_W + 1)'(value >>> (shift - 1)) + (CORE_W + 1)'(1)) >>> 1;
    end
    clip = scaled > (CORE_W + 1)'(TONE_MAX) || scaled < -(CORE_W + 1)'(TONE_MAX);
    if (scaled > (CORE_W + 1)'(TONE_MAX)) begin
      out = TONE_MAX;
    end else if (scaled < -(CORE_W + 1)'(TONE_MAX)) begin
      out = -TONE_MAX;
    end else begin
      out = TONE_W'(scaled);
    end
    return {clip, out};
  endfunction

  logic                     valid_w2;
  logic                     window_w2;
  logic   [OUT_CYCLE_W-1:0] cycle_w2;
  cycle_t                   map_w2;
  logic   [      SLOTS-1:0] clip_w2;
  cplx_t  [      SLOTS-1:0] tone_w2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_w2  <= 1'b0;
      window_w2 <= 1'b0;
    end else if (flush) begin
      valid_w2  <= 1'b0;
      window_w2 <= 1'b0;
    end else begin
      valid_w2  <= valid_w1;
      window_w2 <= window_w1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_w1) begin
      map_w2   <= cycle_t'(CYCLE_MAP[cycle_w1*CYCLE_ROW_W+:$bits(cycle_t)]);
      cycle_w2 <= cycle_w1;
      for (int slot = 0; slot < SLOTS; slot++) begin
        logic [TONE_W:0] norm_re;
        logic [TONE_W:0] norm_im;
        norm_re = normalize(bin_w1[slot].re, capture_bins_shift);
        norm_im = normalize(bin_w1[slot].im, capture_bins_shift);
        tone_w2[slot].re <= norm_re[TONE_W-1:0];
        tone_w2[slot].im <= norm_im[TONE_W-1:0];
        clip_w2[slot]    <= norm_re[TONE_W] | norm_im[TONE_W];
      end
    end
  end

  // Edge lanes for the branch test: core lanes 2 and 5 are stored slots 2
  // and 3.
  assign bins_edge_valid  = valid_w2;
  assign bins_edge_window = window_w2;
  assign bins_edge_cycle  = cycle_w2;
  assign bins_edge_tone   = {tone_w2[3], tone_w2[2]};

  // ==========================================================================
  // Stage 3: store write
  // ==========================================================================

  logic [WORD_W-1:0] word_w2;
  logic [ BANKS-1:0] bank_we;
  logic [WORD_W-1:0] bank_rdata[BANKS];
  logic              read_en;
  logic [ADDR_W-1:0] read_addr;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      word_w2[slot*ENTRY_W+:ENTRY_W] = {clip_w2[slot], tone_w2[slot].re, tone_w2[slot].im};
    end
  end

  // Banks: T1 early, T1 late, T2 early, T2 late
  always_comb begin
    bank_we = '0;
    bank_we[{window_w2, map_w2.late}] = valid_w2;
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    amr_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk  (clk),
        .we   (bank_we[bank]),
        .waddr(map_w2.addr),
        .wdata(word_w2),
        .re   (read_en),
        .raddr(read_addr),
        .rdata(bank_rdata[bank])
    );
  end

  // ==========================================================================
  // T1 power over the populated tones
  // ==========================================================================

  logic                    valid_p3;
  logic                    last_p3;
  logic [             2:0] mask_p3;
  logic [    2*TONE_W-1:0] square_re_p3  [3];
  logic [    2*TONE_W-1:0] square_im_p3  [3];
  logic                    valid_p4;
  logic                    last_p4;
  logic [TONE_POWER_W-1:0] power_p4      [3];
  logic                    valid_p5;
  logic                    last_p5;
  logic [TONE_POWER_W+1:0] power_p5;
  logic [     POWER_W-1:0] power_sum_q;
  logic                    power_ready_q;
  logic                    t1_w2;

  assign t1_w2 = valid_w2 && !window_w2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p3 <= 1'b0;
      last_p3  <= 1'b0;
      valid_p4 <= 1'b0;
      last_p4  <= 1'b0;
      valid_p5 <= 1'b0;
      last_p5  <= 1'b0;
    end else if (flush) begin
      valid_p3 <= 1'b0;
      last_p3  <= 1'b0;
      valid_p4 <= 1'b0;
      last_p4  <= 1'b0;
      valid_p5 <= 1'b0;
      last_p5  <= 1'b0;
    end else begin
      valid_p3 <= t1_w2;
      last_p3  <= t1_w2 && cycle_w2 == '1;
      valid_p4 <= valid_p3;
      last_p4  <= valid_p3 && last_p3;
      valid_p5 <= valid_p4;
      last_p5  <= valid_p4 && last_p4;
    end
  end

  function automatic logic [2*TONE_W-1:0] square(input logic signed [TONE_W-1:0] value);
    logic signed [2*TONE_W-1:0] product;
    product = value * value;
    return product;
  endfunction

  // Upper pairs populate stored lanes 0 to 2, lower pairs lanes 3 to 5.
  always_ff @(posedge clk) begin
    if (t1_w2) begin
      for (int index = 0; index < 3; index++) begin
        cplx_t tone;
        tone = capture_lower_half ? tone_w2[3+index] : tone_w2[index];
        square_re_p3[index] <= square(tone.re);
        square_im_p3[index] <= square(tone.im);
      end
      mask_p3 <= capture_lower_half ? map_w2.lower[5:3] : map_w2.upper[2:0];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p3) begin
      for (int index = 0; index < 3; index++) begin
        power_p4[index] <= mask_p3[index] ? TONE_POWER_W'((square_re_p3[index] + square_im_p3[index]) >> POWER_SHIFT)
                                          : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p4) begin
      power_p5 <= (TONE_POWER_W + 2)'(power_p4[0]) + (TONE_POWER_W + 2)'(power_p4[1])
                + (TONE_POWER_W + 2)'(power_p4[2]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_sum_q   <= '0;
      power_ready_q <= 1'b0;
    end else if (flush) begin
      power_sum_q   <= '0;
      power_ready_q <= 1'b0;
    end else if (valid_p5 && !power_ready_q) begin
      power_sum_q   <= power_sum_q + POWER_W'(power_p5);
      power_ready_q <= last_p5;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bins_lane_threshold <= '0;
    end else if (flush) begin
      bins_lane_threshold <= '0;
    end else begin
      bins_lane_threshold <= cfg_weak_shift >= 8'(POWER_W) ? '0 : power_sum_q >> cfg_weak_shift;
    end
  end

  assign bins_edge_power = power_sum_q;

  // ==========================================================================
  // Pair sequencer
  // ==========================================================================

  logic  [OUT_CYCLE_W:0] t2_written_q;
  logic  [   STEP_W-1:0] step_q;
  logic                  seq_done_q;
  step_t                 step;
  logic                  issue;

  assign step      = step_t'(STEP_MAP[step_q*STEP_ROW_W+:$bits(step_t)]);
  assign issue     = power_ready_q && !seq_done_q && t2_written_q > {1'b0, step.ready};
  assign read_en   = issue;
  assign read_addr = step.addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t2_written_q <= '0;
    end else if (flush) begin
      t2_written_q <= '0;
    end else if (valid_w2 && window_w2) begin
      t2_written_q <= t2_written_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q     <= '0;
      seq_done_q <= 1'b0;
    end else if (flush) begin
      step_q     <= '0;
      seq_done_q <= 1'b0;
    end else if (issue) begin
      step_q     <= step_q + 1'b1;
      seq_done_q <= step_q == STEP_W'(EST_STEPS - 1);
    end
  end

  // ==========================================================================
  // Pair read and lane inputs
  // ==========================================================================

  logic                              valid_r1;
  logic                              last_r1;
  pair_slot_t [1:0]                  slots_r1;
  logic       [1:0][EST_GROUP_W-1:0] groups_r1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r1 <= 1'b0;
      last_r1  <= 1'b0;
    end else if (flush) begin
      valid_r1 <= 1'b0;
      last_r1  <= 1'b0;
    end else begin
      valid_r1 <= issue;
      last_r1  <= issue && step_q == STEP_W'(EST_STEPS - 1);
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      slots_r1  <= {step.second, step.first};
      groups_r1 <= {step.second_group, step.first_group};
    end
  end

  function automatic entry_t pick(input logic [WORD_W-1:0] early, input logic [WORD_W-1:0] late,
                                  input logic use_late, input logic [SLOT_W-1:0] slot);
    logic [WORD_W-1:0] word;
    word = use_late ? late : early;
    case (slot)
      3'd0:    return entry_t'(word[0*ENTRY_W+:ENTRY_W]);
      3'd1:    return entry_t'(word[1*ENTRY_W+:ENTRY_W]);
      3'd2:    return entry_t'(word[2*ENTRY_W+:ENTRY_W]);
      3'd3:    return entry_t'(word[3*ENTRY_W+:ENTRY_W]);
      3'd4:    return entry_t'(word[4*ENTRY_W+:ENTRY_W]);
      default: return entry_t'(word[5*ENTRY_W+:ENTRY_W]);
    endcase
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bins_lane_valid <= 1'b0;
      bins_lane_last  <= 1'b0;
      bins_lane_used  <= '0;
    end else if (flush) begin
      bins_lane_valid <= 1'b0;
      bins_lane_last  <= 1'b0;
      bins_lane_used  <= '0;
    end else begin
      bins_lane_valid <= valid_r1;
      bins_lane_last  <= last_r1;
      bins_lane_used  <= valid_r1 ? {slots_r1[1].valid, slots_r1[0].valid} : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_r1) begin
      for (int lane = 0; lane < 2; lane++) begin
        entry_t pos1;
        entry_t neg1;
        entry_t pos2;
        entry_t neg2;
        pos1 = pick(bank_rdata[0], bank_rdata[1], slots_r1[lane].pos_late, slots_r1[lane].pos_slot);
        neg1 = pick(bank_rdata[0], bank_rdata[1], slots_r1[lane].neg_late, slots_r1[lane].neg_slot);
        pos2 = pick(bank_rdata[2], bank_rdata[3], slots_r1[lane].pos_late, slots_r1[lane].pos_slot);
        neg2 = pick(bank_rdata[2], bank_rdata[3], slots_r1[lane].neg_late, slots_r1[lane].neg_slot);
        if (capture_lower_half) begin
          bins_lane_p1[lane] <= '{re: neg1.re, im: neg1.im};
          bins_lane_m1[lane] <= '{re: pos1.re, im: pos1.im};
          bins_lane_p2[lane] <= '{re: neg2.re, im: neg2.im};
          bins_lane_m2[lane] <= '{re: pos2.re, im: pos2.im};
        end else begin
          bins_lane_p1[lane] <= '{re: pos1.re, im: pos1.im};
          bins_lane_m1[lane] <= '{re: neg1.re, im: neg1.im};
          bins_lane_p2[lane] <= '{re: pos2.re, im: pos2.im};
          bins_lane_m2[lane] <= '{re: neg2.re, im: neg2.im};
        end
        bins_lane_clip[lane]  <= pos1.clip | neg1.clip | pos2.clip | neg2.clip;
        bins_lane_group[lane] <= groups_r1[lane];
      end
    end
  end

endmodule
