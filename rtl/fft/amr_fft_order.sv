// ============================================================================
// amr_fft_order.sv : tone indices of each output beat
// ============================================================================

module amr_fft_order
  import amr_pkg::*;
#(
    parameter int unsigned BEAT_W  = $clog2(TONE_BEATS),
    parameter int unsigned PILOT_W = $clog2(PILOT_TONES)
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      start,
    input  logic                                      start_pilots_first,
    input  logic                                      step,
    output logic                                      last_beat,
    output logic                                      first_beat,
    output logic [TONES_PER_BEAT-1:0][TONE_IDX_W-1:0] tone_k,
    output logic [TONES_PER_BEAT-1:0]                 tone_pilot,
    output logic [TONES_PER_BEAT-1:0][   PILOT_W-1:0] tone_pilot_index
);

  localparam int unsigned MOD20_W = 5;
  localparam int unsigned PILOT_SPACING = 20;
  localparam int unsigned PILOT_RESIDUE = 10;
  localparam logic signed [TONE_IDX_W-1:0] K_LOWEST = -TONE_IDX_W'(ACTIVE_MAX);
  localparam logic signed [TONE_IDX_W-1:0] K_PILOT_LOWEST = -TONE_IDX_W'(550);
  localparam logic [2:0] NO_SKIP = 3'(TONES_PER_BEAT);

  logic        [    BEAT_W-1:0] beat_q;
  logic                         pilots_first_q;
  logic signed [TONE_IDX_W-1:0] k_ptr_q;
  logic        [   MOD20_W-1:0] mod_q;
  logic        [   PILOT_W-1:0] pilot_count_q;
  logic signed [TONE_IDX_W-1:0] k_next;
  logic        [   MOD20_W-1:0] mod_next;
  logic        [   PILOT_W-1:0] pilot_count_next;
  logic                         pilot_phase;
  logic                         pilot_phase_end;

  // k mod 20, kept beside k so that no divider is needed
  function automatic logic [MOD20_W-1:0] mod20_add(input logic [MOD20_W-1:0] value,
                                                   input logic [2:0] increment);
    logic [MOD20_W:0] sum;
    sum = (MOD20_W + 1)'(value) + (MOD20_W + 1)'(increment);
    return (sum >= (MOD20_W + 1)'(PILOT_SPACING)) ? MOD20_W'(sum - (MOD20_W + 1)'(PILOT_SPACING)) :
        MOD20_W'(sum);
  endfunction

  // ==========================================================================
  // Tones of the current beat
  // ==========================================================================

  assign pilot_phase     = pilots_first_q && beat_q < BEAT_W'(PILOT_BEATS);
  assign pilot_phase_end = pilots_first_q && beat_q == BEAT_W'(PILOT_BEATS - 1);

  // A data beat spans at most five tones, one of which may be a pilot.
  always_comb begin
    logic [2:0] skip_at;
    tone_k           = '0;
    tone_pilot       = '0;
    tone_pilot_index = '0;
    k_next           = k_ptr_q + TONE_IDX_W'(TONES_PER_BEAT);
    mod_next         = mod20_add(mod_q, 3'(TONES_PER_BEAT));
    pilot_count_next = pilot_count_q;
    skip_at          = NO_SKIP;

    if (pilot_phase) begin
      for (int i = 0; i < TONES_PER_BEAT; i++) begin
        tone_k[i]           = k_ptr_q + TONE_IDX_W'(PILOT_SPACING * i);
        tone_pilot[i]       = 1'b1;
        tone_pilot_index[i] = pilot_count_q + PILOT_W'(i);
      end
      k_next           = k_ptr_q + TONE_IDX_W'(PILOT_SPACING * TONES_PER_BEAT);
      pilot_count_next = pilot_count_q + PILOT_W'(TONES_PER_BEAT);
    end else if (pilots_first_q) begin
      for (int o = TONES_PER_BEAT - 1; o >= 0; o--) begin
        if (mod20_add(mod_q, 3'(o)) == MOD20_W'(PILOT_RESIDUE)) begin
          skip_at = 3'(o);
        end
      end
      for (int i = 0; i < TONES_PER_BEAT; i++) begin
        tone_k[i] = k_ptr_q + TONE_IDX_W'(i) + ((3'(i) >= skip_at) ? TONE_IDX_W'(1) : '0);
      end
      if (skip_at != NO_SKIP) begin
        k_next   = k_ptr_q + TONE_IDX_W'(TONES_PER_BEAT + 1);
        mod_next = mod20_add(mod_q, 3'(TONES_PER_BEAT + 1));
      end
    end else begin
      for (int i = 0; i < TONES_PER_BEAT; i++) begin
        tone_k[i]           = k_ptr_q + TONE_IDX_W'(i);
        tone_pilot[i]       = mod20_add(mod_q, 3'(i)) == MOD20_W'(PILOT_RESIDUE);
        tone_pilot_index[i] = pilot_count_q;
      end
      pilot_count_next = pilot_count_q + PILOT_W'(|tone_pilot);
    end

    // Both halves fill whole beats, so DC only ever falls between beats.
    if (k_next == '0) begin
      k_next   = TONE_IDX_W'(1);
      mod_next = MOD20_W'(1);
    end
  end

  // ==========================================================================
  // Beat state
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q         <= '0;
      pilots_first_q <= 1'b0;
      k_ptr_q        <= K_LOWEST;
      mod_q          <= '0;
      pilot_count_q  <= '0;
    end else if (start) begin
      beat_q         <= '0;
      pilots_first_q <= start_pilots_first;
      k_ptr_q        <= start_pilots_first ? K_PILOT_LOWEST : K_LOWEST;
      mod_q          <= start_pilots_first ? MOD20_W'(PILOT_RESIDUE) : '0;
      pilot_count_q  <= '0;
    end else if (step) begin
      beat_q        <= beat_q + BEAT_W'(1);
      pilot_count_q <= pilot_count_next;
      k_ptr_q       <= pilot_phase_end ? K_LOWEST : k_next;
      mod_q         <= pilot_phase_end ? '0 : mod_next;
    end
  end

  assign first_beat = beat_q == '0;
  assign last_beat  = beat_q == BEAT_W'(TONE_BEATS - 1);

endmodule
