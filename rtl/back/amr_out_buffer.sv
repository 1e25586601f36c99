// ============================================================================
// amr_out_buffer.sv : four-symbol output buffer and AXI4-Stream master
// ============================================================================

module amr_out_buffer
  import amr_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        soft_rst,
    input  logic                        dmp_obuf_valid,
    input  llr_beat_t                   dmp_obuf_beat,
    input  logic      [SYM_BEATS_W-1:0] dmp_obuf_sym_beats,
    output logic                        m_axis_tvalid,
    input  logic                        m_axis_tready,
    output logic      [AXIS_DATA_W-1:0] m_axis_tdata,
    output logic      [AXIS_USER_W-1:0] m_axis_tuser,
    output logic                        m_axis_tlast,
    output logic                        obuf_regs_delivered,
    output logic                        obuf_regs_dropped
);

  // ==========================================================================
  // Geometry
  // ==========================================================================

  // Two beats share a word, so the single-port memory is free at least
  // every other cycle for a read while the demapper writes. The prefetch
  // queue is deep enough to keep reading in every free cycle.
  localparam int unsigned SLOTS = 4;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned WORD_BEATS = 2;
  localparam int unsigned BEAT_W = $bits(llr_beat_t);
  localparam int unsigned WORD_W = WORD_BEATS * BEAT_W;
  localparam int unsigned SLOT_WORDS = SYM_BEATS_MAX / WORD_BEATS;
  localparam int unsigned WORDS = SLOTS * SLOT_WORDS;
  localparam int unsigned ADDR_W = $clog2(WORDS);
  localparam int unsigned WORD_IDX_W = $clog2(SLOT_WORDS);
  localparam int unsigned FIFO_DEPTH = 8;
  localparam int unsigned FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned SYM_CNT_W = 4;

  typedef struct packed {
    logic [SYM_BEATS_W-1:0] beats;
    llr_beat_t              beat;
  } entry_t;

  function automatic logic [ADDR_W-1:0] word_addr(input logic [SLOT_W-1:0] slot,
                                                  input logic [WORD_IDX_W-1:0] word);
    return ADDR_W'(slot * SLOT_WORDS) + ADDR_W'(word);
  endfunction

  // ==========================================================================
  // Write side
  // ==========================================================================

  logic                                         wr_active_q;
  logic      [     SLOT_W-1:0]                  wr_slot_q;
  logic      [SYM_BEATS_W-1:0]                  wr_beat_q;
  llr_beat_t                                    hold_q;
  logic                                         mem_wr_q;
  logic      [     ADDR_W-1:0]                  mem_wr_addr_q;
  logic      [     WORD_W-1:0]                  mem_wr_data_q;
  logic                                         mem_wr_final_q;
  logic      [     SLOT_W-1:0]                  mem_wr_slot_q;
  logic      [      SLOTS-1:0][SYM_BEATS_W-1:0] slot_beats_q;
  logic      [      SLOTS-1:0]                  slot_ready_q;
  logic      [       SLOT_W:0]                  used_q;

  logic                                         in_first;
  logic                                         in_marker;
  logic                                         in_accept;
  logic                                         in_full;
  logic                                         in_beat;
  logic                                         in_word;
  logic      [ WORD_IDX_W-1:0]                  in_word_idx;

  // Read-side releases in this cycle
  logic                                         rd_release;
  logic      [     SLOT_W-1:0]                  rd_slot_q;

  always_comb begin
    in_first    = dmp_obuf_valid && !soft_rst && dmp_obuf_beat.user.first;
    in_marker   = in_first && (dmp_obuf_sym_beats == '0);
    in_full     = in_first && !in_marker && (used_q == (SLOT_W + 1)'(SLOTS));
    in_accept   = in_first && !in_marker && !in_full;
    in_beat     = dmp_obuf_valid && !soft_rst && (in_accept || (!in_first && wr_active_q));
    in_word     = in_beat && (dmp_obuf_beat.last || (!in_accept && wr_beat_q[0]));
    in_word_idx = in_accept ? '0 : WORD_IDX_W'(wr_beat_q >> 1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_active_q    <= 1'b0;
      wr_slot_q      <= '0;
      wr_beat_q      <= '0;
      mem_wr_q       <= 1'b0;
      mem_wr_final_q <= 1'b0;
      mem_wr_slot_q  <= '0;
      slot_beats_q   <= '0;
      slot_ready_q   <= '0;
      used_q         <= '0;
    end else if (soft_rst) begin
      wr_active_q    <= 1'b0;
      wr_slot_q      <= '0;
      wr_beat_q      <= '0;
      mem_wr_q       <= 1'b0;
      mem_wr_final_q <= 1'b0;
      slot_ready_q   <= '0;
      used_q         <= '0;
    end else begin
      // Symbol framing
      if (in_beat) begin
        wr_beat_q   <= in_accept ? SYM_BEATS_W'(1) : wr_beat_q + SYM_BEATS_W'(1);
        wr_active_q <= !dmp_obuf_beat.last;
        if (dmp_obuf_beat.last) begin
          slot_beats_q[wr_slot_q] <= in_accept ? SYM_BEATS_W'(1) : wr_beat_q + SYM_BEATS_W'(1);
          wr_slot_q               <= wr_slot_q + SLOT_W'(1);
        end
      end else if (in_first) begin
        wr_active_q <= 1'b0;
      end

      // Word write, one cycle after its second beat
      mem_wr_q <= in_word;
      if (in_word) begin
        mem_wr_final_q <= dmp_obuf_beat.last;
        mem_wr_slot_q  <= wr_slot_q;
      end
      if (mem_wr_q && mem_wr_final_q) begin
        slot_ready_q[mem_wr_slot_q] <= 1'b1;
      end
      if (rd_release) begin
        slot_ready_q[rd_slot_q] <= 1'b0;
      end

      used_q <= used_q + (SLOT_W + 1)'(in_accept) - (SLOT_W + 1)'(rd_release);
    end
  end

  always_ff @(posedge clk) begin
    if (in_beat && !in_word) begin
      hold_q <= dmp_obuf_beat;
    end
    if (in_word) begin
      mem_wr_addr_q <= word_addr(wr_slot_q, in_word_idx);
      mem_wr_data_q <= (in_accept || !wr_beat_q[0]) ? {BEAT_W'(0), dmp_obuf_beat} : {dmp_obuf_beat, hold_q};
    end
  end

  // ==========================================================================
  // Memory
  // ==========================================================================

  logic              mem_rd;
  logic [ADDR_W-1:0] mem_rd_addr;
  logic [WORD_W-1:0] mem_rdata;

  amr_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk  (clk),
      .en   (mem_wr_q || mem_rd),
      .we   (mem_wr_q),
      .addr (mem_wr_q ? mem_wr_addr_q : mem_rd_addr),
      .wdata(mem_wr_data_q),
      .rdata(mem_rdata)
  );

  // ==========================================================================
  // Read side
  // ==========================================================================

  logic [ WORD_IDX_W-1:0] rd_word_q;
  logic                   rd_pending_q;
  logic                   rd_pair_q;
  logic [SYM_BEATS_W-1:0] rd_beats_q;
  logic [SYM_BEATS_W-1:0] rd_slot_beats;
  logic [ WORD_IDX_W-1:0] rd_last_word;
  logic                   rd_pair;
  logic [ FIFO_CNT_W-1:0] fifo_count_q;
  logic                   fifo_room;

  assign rd_slot_beats = slot_beats_q[rd_slot_q];
  assign rd_last_word = WORD_IDX_W'((rd_slot_beats - SYM_BEATS_W'(1)) >> 1);
  assign rd_pair = (rd_word_q != rd_last_word) || !rd_slot_beats[0];
  assign fifo_room     = (fifo_count_q + (rd_pending_q ? FIFO_CNT_W'(2) : '0)) <= FIFO_CNT_W'(FIFO_DEPTH - 2);
  assign mem_rd = !soft_rst && !mem_wr_q && slot_ready_q[rd_slot_q] && fifo_room;
  assign mem_rd_addr = word_addr(rd_slot_q, rd_word_q);
  assign rd_release = mem_rd && (rd_word_q == rd_last_word);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_slot_q    <= '0;
      rd_word_q    <= '0;
      rd_pending_q <= 1'b0;
      rd_pair_q    <= 1'b0;
      rd_beats_q   <= '0;
    end else if (soft_rst) begin
      rd_slot_q    <= '0;
      rd_word_q    <= '0;
      rd_pending_q <= 1'b0;
    end else begin
      rd_pending_q <= mem_rd;
      if (mem_rd) begin
        rd_pair_q  <= rd_pair;
        rd_beats_q <= rd_slot_beats;
        if (rd_release) begin
          rd_word_q <= '0;
          rd_slot_q <= rd_slot_q + SLOT_W'(1);
        end else begin
          rd_word_q <= rd_word_q + WORD_IDX_W'(1);
        end
      end
    end
  end

  // ==========================================================================
  // Prefetch queue
  // ==========================================================================

  entry_t [FIFO_DEPTH-1:0] fifo_q;
  logic   [FIFO_PTR_W-1:0] fifo_head_q;
  logic   [FIFO_PTR_W-1:0] fifo_tail_q;
  logic                    fifo_push;
  logic   [FIFO_CNT_W-1:0] fifo_push_count;
  logic                    fifo_pop;
  entry_t                  entry_low;
  entry_t                  entry_high;

  assign fifo_push       = rd_pending_q && !soft_rst;
  assign fifo_push_count = fifo_push ? (rd_pair_q ? FIFO_CNT_W'(2) : FIFO_CNT_W'(1)) : '0;
  assign entry_low       = '{beats: rd_beats_q, beat: mem_rdata[BEAT_W-1:0]};
  assign entry_high      = '{beats: rd_beats_q, beat: mem_rdata[WORD_W-1:BEAT_W]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_head_q  <= '0;
      fifo_tail_q  <= '0;
      fifo_count_q <= '0;
    end else if (soft_rst) begin
      fifo_head_q  <= '0;
      fifo_tail_q  <= '0;
      fifo_count_q <= '0;
    end else begin
      fifo_tail_q  <= fifo_tail_q + FIFO_PTR_W'(fifo_push_count);
      fifo_head_q  <= fifo_head_q + FIFO_PTR_W'(fifo_pop);
      fifo_count_q <= fifo_count_q + fifo_push_count - FIFO_CNT_W'(fifo_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_push) begin
      fifo_q[fifo_tail_q] <= entry_low;
      if (rd_pair_q) begin
        fifo_q[fifo_tail_q+FIFO_PTR_W'(1)] <= entry_high;
      end
    end
  end

  // ==========================================================================
  // Stream output
  // ==========================================================================

  logic                         out_valid_q;
  llr_beat_t                    out_beat_q;
  logic                         pkt_open_q;
  logic                         trunc_q;
  logic       [SYM_BEATS_W-1:0] pkt_left_q;
  axis_user_t                   pkt_info_q;
  logic                         handshake;
  logic                         out_free;
  logic                         load_fifo;
  logic                         load_trunc;
  entry_t                       head;
  llr_beat_t                    trunc_beat;
  logic                         trunc_next;

  assign handshake  = out_valid_q && m_axis_tready;
  assign out_free   = !out_valid_q || m_axis_tready;
  assign head       = fifo_q[fifo_head_q];

  // A soft reset finishes the open packet with erased beats.
  assign trunc_next = trunc_q || (soft_rst && pkt_open_q && !(handshake && out_beat_q.last));
  assign load_trunc = trunc_next && out_free && (pkt_left_q != '0);
  assign load_fifo  = !trunc_next && !soft_rst && out_free && (fifo_count_q != '0);
  assign fifo_pop   = load_fifo;

  always_comb begin
    trunc_beat                = '0;
    trunc_beat.user           = pkt_info_q;
    trunc_beat.user.first     = 1'b0;
    trunc_beat.user.truncated = 1'b1;
    trunc_beat.user.erase     = '1;
    trunc_beat.last           = pkt_left_q == SYM_BEATS_W'(1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      pkt_open_q  <= 1'b0;
      trunc_q     <= 1'b0;
      pkt_left_q  <= '0;
    end else begin
      if (load_trunc || load_fifo) begin
        out_valid_q <= 1'b1;
      end else if (handshake) begin
        out_valid_q <= 1'b0;
      end

      if (load_fifo && head.beat.user.first) begin
        pkt_open_q <= 1'b1;
        pkt_left_q <= head.beats - SYM_BEATS_W'(1);
      end else if (load_fifo || load_trunc) begin
        pkt_left_q <= pkt_left_q - SYM_BEATS_W'(1);
      end
      if (handshake && out_beat_q.last) begin
        pkt_open_q <= load_fifo && head.beat.user.first;
      end

      if (handshake && out_beat_q.last) begin
        trunc_q <= 1'b0;
      end else if (soft_rst && pkt_open_q) begin
        trunc_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_fifo) begin
      out_beat_q <= head.beat;
      if (head.beat.user.first) begin
        pkt_info_q <= head.beat.user;
      end
    end else if (load_trunc) begin
      out_beat_q <= trunc_beat;
    end
  end

  // Gated by the reset, like PREADY, so that TVALID is low in reset even
  // before a reset edge has cleared the flop.
  assign m_axis_tvalid = out_valid_q && rst_n;
  assign m_axis_tdata  = out_beat_q.data;
  assign m_axis_tuser  = out_beat_q.user;

  // The beat register has no reset, so TLAST is held low without TVALID to
  // keep it known from reset on.
  assign m_axis_tlast  = out_beat_q.last && out_valid_q;

  // ==========================================================================
  // Symbol accounting
  // ==========================================================================

  // Several symbols can be discarded in one cycle, so drops are queued and
  // reported one a cycle.
  logic [SYM_CNT_W-1:0] open_syms_q;
  logic [SYM_CNT_W-1:0] drop_queue_q;
  logic [SYM_CNT_W-1:0] open_next;
  logic [SYM_CNT_W-1:0] drops_now;
  logic                 done;
  logic                 keep_open;

  assign done = handshake && out_beat_q.last;

  always_comb begin
    open_next = open_syms_q + SYM_CNT_W'(in_accept) - SYM_CNT_W'(done);
    drops_now = SYM_CNT_W'(in_marker || in_full) + SYM_CNT_W'(done && out_beat_q.user.truncated);
    keep_open = pkt_open_q && !done;
    if (soft_rst) begin
      drops_now = drops_now + open_next - SYM_CNT_W'(keep_open);
      open_next = SYM_CNT_W'(keep_open);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_syms_q         <= '0;
      drop_queue_q        <= '0;
      obuf_regs_delivered <= 1'b0;
      obuf_regs_dropped   <= 1'b0;
    end else begin
      open_syms_q         <= open_next;
      drop_queue_q        <= drop_queue_q + drops_now - SYM_CNT_W'(drop_queue_q != '0);
      obuf_regs_dropped   <= drop_queue_q != '0;
      obuf_regs_delivered <= done && !out_beat_q.user.truncated;
    end
  end

endmodule
