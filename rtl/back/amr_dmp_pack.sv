// ============================================================================
// amr_dmp_pack.sv : soft bits packed 48 to a beat
// ============================================================================

module amr_dmp_pack
  import amr_pkg::*;
#(
    parameter int unsigned BITS_MAX = 10
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic                                                     in_valid,
    input  logic                                                     in_first,
    input  logic                                                     in_last,
    input  mod_e                                                     in_modulation,
    input  logic       [TONES_PER_BEAT-1:0][BITS_MAX-1:0][LLR_W-1:0] in_llr,
    input  logic       [TONES_PER_BEAT-1:0]                          in_erase,
    input  axis_user_t                                               in_info,
    input  logic                                                     drop_valid,
    output logic                                                     out_valid,
    output llr_beat_t                                                out_beat,
    output logic       [   SYM_BEATS_W-1:0]                          out_sym_beats
);

  // ==========================================================================
  // Layout
  // ==========================================================================

  // The buffer holds two beats as 24 groups of four soft bits. A tone beat
  // fills m groups, so at most one beat completes per input.
  localparam int unsigned GROUP_LLRS = 4;
  localparam int unsigned HALF_GROUPS = LLRS_PER_BEAT / GROUP_LLRS;
  localparam int unsigned GROUPS = 2 * HALF_GROUPS;
  localparam int unsigned CHUNK_LLRS = TONES_PER_BEAT * BITS_MAX;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned BITS_W = $clog2(BITS_MAX + 1);

  typedef struct packed {
    logic [GROUP_LLRS-1:0][LLR_W-1:0] llr;
    logic [GROUP_LLRS-1:0]            erase;
  } group_t;

  function automatic logic [BITS_W-1:0] tone_bits(input mod_e modulation);
    case (modulation)
      MOD_BPSK:   return BITS_W'(1);
      MOD_QPSK:   return BITS_W'(2);
      MOD_QAM16:  return BITS_W'(4);
      MOD_QAM64:  return BITS_W'(6);
      MOD_QAM256: return BITS_W'(8);
      default:    return BITS_W'(10);
    endcase
  endfunction

  function automatic logic [SYM_BEATS_W-1:0] symbol_beats(input mod_e modulation);
    case (modulation)
      MOD_BPSK:   return SYM_BEATS_W'(23);
      MOD_QPSK:   return SYM_BEATS_W'(45);
      MOD_QAM16:  return SYM_BEATS_W'(89);
      MOD_QAM64:  return SYM_BEATS_W'(133);
      MOD_QAM256: return SYM_BEATS_W'(178);
      default:    return SYM_BEATS_W'(222);
    endcase
  endfunction

  // ==========================================================================
  // Chunk of one tone beat
  // ==========================================================================

  logic   [CHUNK_LLRS-1:0][LLR_W-1:0] chunk_llr;
  logic   [CHUNK_LLRS-1:0]            chunk_erase;
  group_t [  BITS_MAX-1:0]            chunk_group;
  logic   [    BITS_W-1:0]            bits;

  always_comb begin
    bits        = tone_bits(in_modulation);
    chunk_llr   = '0;
    chunk_erase = '0;
    for (int unsigned m = 1; m <= BITS_MAX; m++) begin
      if (bits == BITS_W'(m)) begin
        for (int unsigned tone = 0; tone < TONES_PER_BEAT; tone++) begin
          for (int unsigned i = 0; i < m; i++) begin
            chunk_llr[tone*m+i]   = in_llr[tone][i];
            chunk_erase[tone*m+i] = in_erase[tone];
          end
        end
      end
    end
    for (int unsigned g = 0; g < BITS_MAX; g++) begin
      for (int unsigned j = 0; j < GROUP_LLRS; j++) begin
        chunk_group[g].llr[j]   = chunk_llr[g*GROUP_LLRS+j];
        chunk_group[g].erase[j] = chunk_erase[g*GROUP_LLRS+j];
      end
    end
  end

  // ==========================================================================
  // Group buffer
  // ==========================================================================

  group_t     [     GROUPS-1:0] group_q;
  logic       [     GROUPS-1:0] filled_q;
  logic       [    GROUP_W-1:0] wr_ptr_q;
  logic                         flush_q;
  logic                         flush_half_q;
  logic                         first_pending_q;
  axis_user_t                   info_q;
  logic       [SYM_BEATS_W-1:0] sym_beats_q;

  group_t     [     GROUPS-1:0] group_next;
  logic       [     GROUPS-1:0] filled_next;
  logic       [      GROUP_W:0] end_ptr;
  logic                         half_done;
  logic                         half_done_sel;
  logic                         spill;
  logic                         emit;
  logic                         emit_half;
  logic                         emit_last;
  logic                         emit_from_next;

  always_comb begin
    group_next  = group_q;
    filled_next = filled_q;
    end_ptr     = {1'b0, wr_ptr_q} + (GROUP_W + 1)'(bits);
    for (int unsigned g = 0; g < GROUPS; g++) begin
      logic [GROUP_W:0] offset;
      offset = (g >= wr_ptr_q) ? (GROUP_W + 1)'(g - wr_ptr_q) : (GROUP_W + 1)'(g + GROUPS - wr_ptr_q);
      if (in_valid && offset < (GROUP_W + 1)'(bits)) begin
        group_next[g]  = chunk_group[offset[BITS_W-1:0]<BITS_W'(BITS_MAX)?offset[BITS_W-1:0] : '0];
        filled_next[g] = 1'b1;
      end
    end

    // Completed half and partial tail
    half_done     = 1'b0;
    half_done_sel = 1'b0;
    spill         = 1'b0;
    if (in_valid) begin
      if (wr_ptr_q < GROUP_W'(HALF_GROUPS)) begin
        half_done     = end_ptr >= (GROUP_W + 1)'(HALF_GROUPS);
        half_done_sel = 1'b0;
        spill         = end_ptr > (GROUP_W + 1)'(HALF_GROUPS);
      end else begin
        half_done     = end_ptr >= (GROUP_W + 1)'(GROUPS);
        half_done_sel = 1'b1;
        spill         = end_ptr > (GROUP_W + 1)'(GROUPS);
      end
    end

    emit           = 1'b0;
    emit_half      = half_done_sel;
    emit_last      = 1'b0;
    emit_from_next = 1'b1;
    if (flush_q) begin
      emit           = 1'b1;
      emit_half      = flush_half_q;
      emit_last      = 1'b1;
      emit_from_next = 1'b0;
    end else if (in_valid) begin
      if (half_done) begin
        emit      = 1'b1;
        emit_last = in_last && !spill;
      end else if (in_last) begin
        emit      = 1'b1;
        emit_last = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Pointer and flush
  // ==========================================================================

  logic [GROUP_W-1:0] ptr_next;

  always_comb begin
    ptr_next = (end_ptr >= (GROUP_W + 1)'(GROUPS)) ? GROUP_W'(end_ptr - GROUPS) : GROUP_W'(end_ptr);
    if (in_last) begin
      // The next symbol starts on the half after the one holding its tail.
      ptr_next = (ptr_next > GROUP_W'(0) && ptr_next <= GROUP_W'(HALF_GROUPS)) ? GROUP_W'(HALF_GROUPS) : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q        <= '0;
      filled_q        <= '0;
      flush_q         <= 1'b0;
      flush_half_q    <= 1'b0;
      first_pending_q <= 1'b0;
    end else begin
      if (in_valid) begin
        wr_ptr_q <= ptr_next;
      end
      flush_q <= in_valid && in_last && half_done && spill;
      if (in_valid && in_last && half_done && spill) begin
        flush_half_q <= !half_done_sel;
      end

      filled_q <= filled_next;
      if (emit) begin
        for (int unsigned g = 0; g < HALF_GROUPS; g++) begin
          filled_q[(emit_half?HALF_GROUPS : 0)+g] <= 1'b0;
        end
      end

      if (in_valid && in_first) begin
        first_pending_q <= 1'b1;
      end else if (emit) begin
        first_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      group_q <= group_next;
    end
    if (in_valid && in_first) begin
      info_q      <= in_info;
      sym_beats_q <= symbol_beats(in_modulation);
    end
  end

  // ==========================================================================
  // Output beat
  // ==========================================================================

  group_t     [HALF_GROUPS-1:0] half_group;
  logic       [HALF_GROUPS-1:0] half_filled;
  llr_beat_t                    beat;
  axis_user_t                   info;
  logic                         beat_first;

  always_comb begin
    for (int unsigned g = 0; g < HALF_GROUPS; g++) begin
      if (emit_from_next) begin
        half_group[g]  = group_next[(emit_half?HALF_GROUPS : 0)+g];
        half_filled[g] = filled_next[(emit_half?HALF_GROUPS : 0)+g];
      end else begin
        half_group[g]  = group_q[(emit_half?HALF_GROUPS : 0)+g];
        half_filled[g] = filled_q[(emit_half?HALF_GROUPS : 0)+g];
      end
    end

    // A flush beat belongs to the previous symbol even when the next
    // symbol starts in the same cycle.
    info       = info_q;
    beat_first = first_pending_q;
    if (emit_from_next && in_valid && in_first) begin
      info       = in_info;
      beat_first = 1'b1;
    end

    beat            = '0;
    beat.user       = info;
    beat.user.first = beat_first;
    beat.last       = emit_last;
    for (int unsigned g = 0; g < HALF_GROUPS; g++) begin
      for (int unsigned j = 0; j < GROUP_LLRS; j++) begin
        if (half_filled[g] && !half_group[g].erase[j]) begin
          beat.data[(g*GROUP_LLRS+j)*LLR_W+:LLR_W] = half_group[g].llr[j];
        end
        beat.user.erase[g*GROUP_LLRS+j] = !half_filled[g] || half_group[g].erase[j];
      end
    end
  end

  // Drop marker: a first and last beat with no length
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= emit || drop_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (drop_valid) begin
      out_beat            <= '0;
      out_beat.user       <= in_info;
      out_beat.user.first <= 1'b1;
      out_beat.last       <= 1'b1;
      out_sym_beats       <= '0;
    end else if (emit) begin
      out_beat      <= beat;
      out_sym_beats <= (in_valid && in_first) ? symbol_beats(in_modulation) : sym_beats_q;
    end
  end

endmodule
