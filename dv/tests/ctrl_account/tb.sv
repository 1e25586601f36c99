// ============================================================================
// tb.sv : symbol drops and superframe numbers over soft resets
// ============================================================================

module tb;
  import amr_pkg::*;

  localparam int unsigned CYCLES = 60_000;
  localparam int unsigned DRAIN = 4_000;

  // ==========================================================================
  // Harness
  // ==========================================================================

  logic                   clk = 1'b0;
  logic                   rst_n;
  logic                   soft_rst;
  logic [   SF_SEQ_W-1:0] sched_sf_seq;
  logic                   sched_sym_framed;
  logic                   sched_sym_abandoned;
  logic                   dly_sym_dropped;
  logic                   align_sym_dropped;
  logic                   dmp_sym_valid;
  logic                   dmp_sym_first;
  logic                   obuf_sym_dropped;
  logic                   axis_tvalid;
  logic                   axis_tready;
  logic                   axis_tlast;
  logic [AXIS_USER_W-1:0] obuf_axis_tuser;
  logic [AXIS_USER_W-1:0] account_axis_tuser;
  logic [   SF_SEQ_W-1:0] account_sf_seq;
  logic                   account_sym_dropped;

  always #1 clk = ~clk;

  amr_ctrl_account dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .soft_rst           (soft_rst),
      .sched_sf_seq       (sched_sf_seq),
      .sched_sym_framed   (sched_sym_framed),
      .sched_sym_abandoned(sched_sym_abandoned),
      .dly_sym_dropped    (dly_sym_dropped),
      .align_sym_dropped  (align_sym_dropped),
      .fft_sym_dropped    (1'b0),
      .dmp_sym_valid      (dmp_sym_valid),
      .dmp_sym_first      (dmp_sym_first),
      .obuf_sym_dropped   (obuf_sym_dropped),
      .axis_tvalid        (axis_tvalid),
      .axis_tready        (axis_tready),
      .axis_tlast         (axis_tlast),
      .obuf_axis_tuser    (obuf_axis_tuser),
      .account_axis_tuser (account_axis_tuser),
      .account_sf_seq     (account_sf_seq),
      .account_sym_dropped(account_sym_dropped)
  );

  // ==========================================================================
  // Stand-ins for the data path
  // ==========================================================================

  // A framed symbol arrives at the output buffer, or is lost on the way by
  // one of the three reporters, a random time later.
  typedef struct {
    longint when;
    int     fate;
  } symbol_t;

  symbol_t flight[$];
  int errors = 0;
  longint framed = 0;
  longint arrived = 0;
  longint lost = 0;
  longint flushed = 0;
  longint obuf_drops = 0;
  longint seen_drops = 0;
  int soft_resets = 0;
  int expected_base = 0;
  int base_at_open = 0;
  bit pkt_open = 0;

  function automatic void fail(string text);
    $error("%s", text);
    errors++;
  endfunction

  initial begin
    longint now;
    int soft_left;
    now = 0;
    soft_left = 0;

    rst_n = 1'b0;
    soft_rst = 1'b0;
    sched_sf_seq = '0;
    sched_sym_framed = 1'b0;
    sched_sym_abandoned = 1'b0;
    dly_sym_dropped = 1'b0;
    align_sym_dropped = 1'b0;
    dmp_sym_valid = 1'b0;
    dmp_sym_first = 1'b0;
    obuf_sym_dropped = 1'b0;
    axis_tvalid = 1'b0;
    axis_tready = 1'b0;
    axis_tlast = 1'b0;
    obuf_axis_tuser = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (now < CYCLES + DRAIN) begin
      axis_user_t user;
      bit quiet;
      bit closed;
      quiet  = now >= CYCLES;
      closed = axis_tvalid && axis_tready && axis_tlast;

      // Count what the last edge showed
      if (account_sym_dropped) seen_drops++;
      if (pkt_open && !closed && account_axis_tuser[79:72] !== 8'(base_at_open + 3)) begin
        fail($sformatf("cycle %0d: packet sf_seq %0d, expected %0d", now,
                       account_axis_tuser[79:72], 8'(base_at_open + 3)));
      end
      if (account_sf_seq !== 8'(expected_base + sched_sf_seq)) begin
        fail($sformatf("cycle %0d: STATUS sf_seq %0d, expected %0d", now, account_sf_seq,
                       8'(expected_base + sched_sf_seq)));
      end

      sched_sym_framed = 1'b0;
      sched_sym_abandoned = 1'b0;
      dly_sym_dropped = 1'b0;
      align_sym_dropped = 1'b0;
      dmp_sym_valid = 1'b0;
      dmp_sym_first = 1'b0;
      obuf_sym_dropped = 1'b0;

      // Soft reset: the data path forgets every symbol in flight
      if (soft_left > 0) begin
        soft_left--;
        if (soft_left == 0) soft_rst = 1'b0;
      end else if (!quiet && $urandom_range(0, 12_000) == 0) begin
        soft_rst = 1'b1;
        soft_left = $urandom_range(1, 6);
        soft_resets++;
        expected_base += sched_sf_seq + 1;
        flushed += flight.size();
        flight.delete();
      end

      if (!soft_rst) begin
        if (!quiet && $urandom_range(0, 199) == 0) begin
          symbol_t s;
          s.when = now + $urandom_range(1_500, 3_000);
          s.fate = $urandom_range(0, 19);
          sched_sym_framed = 1'b1;
          framed++;
          flight.push_back(s);
        end
        for (int i = 0; i < flight.size(); i++) begin
          if (flight[i].when <= now) begin
            case (flight[i].fate)
              0: sched_sym_abandoned = 1'b1;
              1: dly_sym_dropped = 1'b1;
              2: align_sym_dropped = 1'b1;
              default: begin
                if (dmp_sym_valid) continue;
                dmp_sym_valid = 1'b1;
                dmp_sym_first = 1'b1;
              end
            endcase
            if (flight[i].fate < 3) lost++;
            else arrived++;
            flight.delete(i);
            break;
          end
        end
        if (!quiet && $urandom_range(0, 99) == 0) sched_sf_seq = sched_sf_seq + 8'd1;
      end else begin
        sched_sf_seq = '0;
      end

      // Drops the output buffer counts on its own
      if ($urandom_range(0, 299) == 0 && !quiet) begin
        obuf_sym_dropped = 1'b1;
        obuf_drops++;
      end

      // Packets on the output, with sf_seq 3 in the buffer's numbering
      if (axis_tvalid && axis_tready && axis_tlast) begin
        pkt_open = 1'b0;
        axis_tvalid = 1'b0;
      end
      if (!axis_tvalid && !soft_rst && $urandom_range(0, 3) == 0) begin
        axis_tvalid = 1'b1;
        base_at_open = expected_base;
        pkt_open = 1'b1;
      end
      axis_tready = $urandom_range(0, 2) != 0;
      axis_tlast = $urandom_range(0, 5) == 0;
      user = '0;
      user.sf_seq = 8'd3;
      obuf_axis_tuser = user;

      @(negedge clk);
      now++;
    end

    if (flight.size() != 0) fail("symbols still in flight at the end");
    if (seen_drops != lost + flushed + obuf_drops) begin
      fail($sformatf("%0d drops counted, expected %0d lost + %0d flushed + %0d from the buffer",
                     seen_drops, lost, flushed, obuf_drops));
    end
    if (framed != arrived + lost + flushed) fail("stand-in lost a symbol");
    if (soft_resets < 2 || flushed == 0 || lost == 0) fail("too few resets or losses drawn");
    $display("framed %0d, arrived %0d, lost %0d, flushed %0d, buffer drops %0d, soft resets %0d",
             framed, arrived, lost, flushed, obuf_drops, soft_resets);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
