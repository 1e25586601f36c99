// ============================================================================
// amr_delay_line.sv : four-slot sample delay with SECDED and realignment
// ============================================================================

module amr_delay_line
  import amr_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       cond_dly_valid,
    input  sample_beat_t               cond_dly_beat,
    input  logic         [CYCLE_W-1:0] ctrl_dly_cycle,
    input  logic                       ctrl_dly_slot_start,
    input  logic         [CYCLE_W-1:0] ctrl_dly_slot_cycle,
    input  logic         [ LANE_W-1:0] ctrl_dly_phase,
    input  slot_desc_t                 ctrl_dly_desc,
    output logic                       dly_corr_valid,
    output slot_beat_t                 dly_corr_beat,
    output logic                       dly_regs_corrected,
    output logic                       dly_regs_uncorrectable,
    output logic                       dly_ctrl_sym_dropped
);

  // ==========================================================================
  // Storage layout
  // ==========================================================================

  // One SECDED word holds two lanes with their flags. Beats alternate
  // between two banks, and the read runs an odd number of beats behind the
  // write, so each single-port bank sees exactly one access per cycle.
  localparam int unsigned LANE_BITS = 2 * SAMPLE_W + 2;
  localparam int unsigned WORD_LANES = 2;
  localparam int unsigned WORDS = LANES / WORD_LANES;
  localparam int unsigned WORD_DATA_W = WORD_LANES * LANE_BITS;
  localparam int unsigned WORD_CODE_W = secded_code_w(WORD_DATA_W);
  localparam int unsigned ROW_W = WORDS * WORD_CODE_W;
  localparam int unsigned BANKS = 2;
  localparam int unsigned RING = DELAY_CYCLES;
  localparam int unsigned BANK_DEPTH = RING / BANKS;
  localparam int unsigned RING_W = $clog2(RING);
  localparam int unsigned ROW_AW = $clog2(BANK_DEPTH);

  // ==========================================================================
  // Pipeline timing
  // ==========================================================================

  // The beat of input cycle b is written in cycle b + 1. A read issued in
  // cycle r returns the beat of cycle r - 1148, which is decoded in r + 1,
  // realigned in r + 2 and leaves in r + 3 together with the beat before
  // it, so the older beat of an output cycle is DELAY_CYCLES old.
  localparam int unsigned READ_LEAD = 5;
  localparam int unsigned FILL_W = $clog2(DELAY_CYCLES);
  localparam int unsigned FILL_OUT = DELAY_CYCLES - 2;
  localparam int unsigned FILL_EVENT = DELAY_CYCLES - 3;
  localparam int unsigned MATCH_OFFSET = DELAY_CYCLES - 3;
  localparam int unsigned MARKER_DEPTH = 8;
  localparam int unsigned WINDOW_W = LANE_W + 1;

  // ==========================================================================
  // Signals
  // ==========================================================================

  typedef logic [LANE_BITS-1:0] lane_bits_t;

  sample_beat_t               write_beat_q;
  logic         [ RING_W-1:0] write_ptr_q;
  logic         [ RING_W-1:0] read_ptr_q;
  logic                       read_bank_q;
  logic         [  ROW_W-1:0] write_row;
  logic         [  ROW_W-1:0] bank_rdata         [BANKS];
  logic         [  ROW_W-1:0] read_row;
  logic         [ FILL_W-1:0] fill_q;

  lane_bits_t   [  LANES-1:0] decoded;
  logic         [  WORDS-1:0] word_corrected;
  logic         [  WORDS-1:0] word_uncorrectable;
  sample_beat_t               newer_q;
  sample_beat_t               older_q;
  logic                       mux_valid_q;

  logic         [CYCLE_W-1:0] match_stamp_q;
  logic         [CYCLE_W-1:0] match_distance;
  logic                       head_valid;
  logic         [CYCLE_W-1:0] head_cycle;
  logic         [ LANE_W-1:0] head_phase;
  slot_desc_t                 head_desc;
  logic                       head_hit;
  logic                       head_stale;
  logic                       queue_full;
  logic                       hit_q;
  logic         [ LANE_W-1:0] hit_phase_q;
  slot_desc_t                 hit_desc_q;
  logic         [ LANE_W-1:0] phase_q;
  logic         [ LANE_W-1:0] phase_now;

  sample_beat_t               aligned;
  sample_beat_t               out_beat_q;
  logic                       out_start_q;
  slot_desc_t                 out_desc_q;

  // ==========================================================================
  // Write side
  // ==========================================================================

  always_ff @(posedge clk) begin
    write_beat_q <= cond_dly_beat;
  end

  for (genvar w = 0; w < WORDS; w++) begin : g_encode
    logic [WORD_DATA_W-1:0] word_data;

    for (genvar k = 0; k < WORD_LANES; k++) begin : g_lane
      localparam int unsigned L = w * WORD_LANES + k;
      assign word_data[k*LANE_BITS+:LANE_BITS] = {
        write_beat_q.unc[L], write_beat_q.sat[L], write_beat_q.sample[L]
      };
    end

    amr_secded_enc #(
        .DATA_W(WORD_DATA_W)
    ) u_enc (
        .data(word_data),
        .code(write_row[w*WORD_CODE_W+:WORD_CODE_W])
    );
  end

  // Ring pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= RING_W'(READ_LEAD);
      read_bank_q <= 1'b0;
    end else begin
      write_ptr_q <= (write_ptr_q == RING_W'(RING - 1)) ? '0 : write_ptr_q + RING_W'(1'b1);
      read_ptr_q  <= (read_ptr_q == RING_W'(RING - 1)) ? '0 : read_ptr_q + RING_W'(1'b1);
      read_bank_q <= read_ptr_q[0];
    end
  end

  // ==========================================================================
  // Banks
  // ==========================================================================

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic              bank_write;
    logic [ROW_AW-1:0] bank_addr;

    assign bank_write = (b != 0) ? write_ptr_q[0] : !write_ptr_q[0];
    assign bank_addr  = bank_write ? write_ptr_q[RING_W-1:1] : read_ptr_q[RING_W-1:1];

    amr_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(ROW_W)
    ) u_ram (
        .clk  (clk),
        .en   (1'b1),
        .we   (bank_write),
        .addr (bank_addr),
        .wdata(write_row),
        .rdata(bank_rdata[b])
    );
  end

  assign read_row = bank_rdata[read_bank_q];

  // ==========================================================================
  // Decode
  // ==========================================================================

  for (genvar w = 0; w < WORDS; w++) begin : g_decode
    logic [WORD_DATA_W-1:0] word_data;

    amr_secded_dec #(
        .DATA_W(WORD_DATA_W)
    ) u_dec (
        .code         (read_row[w*WORD_CODE_W+:WORD_CODE_W]),
        .data         (word_data),
        .corrected    (word_corrected[w]),
        .uncorrectable(word_uncorrectable[w])
    );

    for (genvar k = 0; k < WORD_LANES; k++) begin : g_lane
      assign decoded[w*WORD_LANES+k] = word_data[k*LANE_BITS+:LANE_BITS];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      newer_q.sample[l] <= decoded[l][2*SAMPLE_W-1:0];
      newer_q.sat[l]    <= decoded[l][2*SAMPLE_W];
      newer_q.unc[l]    <= decoded[l][2*SAMPLE_W+1] | word_uncorrectable[l/WORD_LANES];
    end
    older_q <= newer_q;
  end

  // ==========================================================================
  // Fill and events
  // ==========================================================================

  // The fill count starts with the first valid input beat and stops at the
  // cycle from which the realigned output holds only written beats.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q                 <= '0;
      mux_valid_q            <= 1'b0;
      dly_corr_valid         <= 1'b0;
      dly_regs_corrected     <= 1'b0;
      dly_regs_uncorrectable <= 1'b0;
    end else begin
      if ((cond_dly_valid || fill_q != '0) && fill_q != FILL_W'(FILL_OUT)) begin
        fill_q <= fill_q + FILL_W'(1'b1);
      end
      mux_valid_q            <= fill_q == FILL_W'(FILL_OUT);
      dly_corr_valid         <= mux_valid_q;
      dly_regs_corrected     <= fill_q >= FILL_W'(FILL_EVENT) && (|word_corrected);
      dly_regs_uncorrectable <= fill_q >= FILL_W'(FILL_EVENT) && (|word_uncorrectable);
    end
  end

  // ==========================================================================
  // Slot markers
  // ==========================================================================

  amr_dly_marker_queue #(
      .DEPTH(MARKER_DEPTH)
  ) u_markers (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (ctrl_dly_slot_start),
      .push_cycle(ctrl_dly_slot_cycle),
      .push_phase(ctrl_dly_phase),
      .push_desc (ctrl_dly_desc),
      .pop       (head_hit || head_stale),
      .head_valid(head_valid),
      .head_cycle(head_cycle),
      .head_phase(head_phase),
      .head_desc (head_desc),
      .full      (queue_full)
  );

  // A marker matches one cycle before the realignment of its beat. A marker
  // whose beat has already passed is dropped, so a late or out-of-order
  // marker cannot block the queue until the stamps wrap.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_stamp_q <= '0;
    end else begin
      match_stamp_q <= ctrl_dly_cycle - CYCLE_W'(MATCH_OFFSET);
    end
  end

  assign match_distance = match_stamp_q - head_cycle;
  assign head_hit = head_valid && match_distance == '0;
  assign head_stale = head_valid && match_distance != '0 && !match_distance[CYCLE_W-1];

  // A DATA marker that is popped stale, refused by a full queue or matched
  // before the output is valid marks no slot start.
  logic push_refused;

  assign push_refused = ctrl_dly_slot_start && head_valid && !head_hit && !head_stale && queue_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dly_ctrl_sym_dropped <= 1'b0;
    end else begin
      dly_ctrl_sym_dropped <= (head_stale && head_desc.slot_type == SLOT_DATA)
                            || (push_refused && ctrl_dly_desc.slot_type == SLOT_DATA)
                            || (hit_q && !mux_valid_q && hit_desc_q.slot_type == SLOT_DATA);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q       <= 1'b0;
      hit_phase_q <= '0;
      hit_desc_q  <= '0;
      phase_q     <= '0;
    end else begin
      hit_q <= head_hit;
      if (head_hit) begin
        hit_phase_q <= head_phase;
        hit_desc_q  <= head_desc;
      end
      phase_q <= phase_now;
    end
  end

  assign phase_now = hit_q ? hit_phase_q : phase_q;

  // ==========================================================================
  // Realignment
  // ==========================================================================

  always_comb begin
    logic [2*LANES-1:0][LANE_BITS-1:0] window;
    for (int unsigned l = 0; l < LANES; l++) begin
      window[l]       = {older_q.unc[l], older_q.sat[l], older_q.sample[l]};
      window[LANES+l] = {newer_q.unc[l], newer_q.sat[l], newer_q.sample[l]};
    end
    for (int unsigned l = 0; l < LANES; l++) begin
      {aligned.unc[l], aligned.sat[l], aligned.sample[l]} = window[{1'b0, phase_now}+WINDOW_W'(l)];
    end
  end

  always_ff @(posedge clk) begin
    out_beat_q <= aligned;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_start_q <= 1'b0;
      out_desc_q  <= '0;
    end else begin
      out_start_q <= hit_q && mux_valid_q;
      if (hit_q) begin
        out_desc_q <= hit_desc_q;
      end
    end
  end

  always_comb begin
    dly_corr_beat            = '0;
    dly_corr_beat.beat       = out_beat_q;
    dly_corr_beat.slot_start = out_start_q;
    dly_corr_beat.desc       = out_desc_q;
  end

endmodule
