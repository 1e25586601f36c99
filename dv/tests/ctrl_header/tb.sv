// ============================================================================
// tb.sv : header combining and CRC check of the frame controller
// ============================================================================

module tb;
  import amr_pkg::*;

  localparam int unsigned HEADERS = 60;
  localparam int unsigned TIMEOUT_CYCLES = 400_000;
  localparam int unsigned VERDICT_LATENCY_MAX = 8;

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic                        copy_valid = 1'b0;
  logic         [SF_SEQ_W-1:0] copy_sf_seq = '0;
  logic         [N_DATA_W-1:0] copy_n_data = '0;
  logic         [         5:0] copy_mod_mask = '0;
  logic                        hdr_valid = 1'b0;
  hdr_llr_t                    hdr_beat = '0;
  logic                        verdict_valid;
  hdr_verdict_t                verdict;

  always #1 clk = ~clk;

  amr_ctrl_header dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sched_hdr_copy_valid   (copy_valid),
      .sched_hdr_copy_sf_seq  (copy_sf_seq),
      .sched_hdr_copy_n_data  (copy_n_data),
      .sched_hdr_copy_mod_mask(copy_mod_mask),
      .dmp_hdr_valid          (hdr_valid),
      .dmp_hdr_beat           (hdr_beat),
      .hdr_dmp_verdict_valid  (verdict_valid),
      .hdr_dmp_verdict        (verdict)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================

  class header_model;
    bit scrambler[1064];

    function new();
      bit [14:0] state = 15'h6A1F;
      for (int d = 0; d < 1064; d++) begin
        bit b = state[14] ^ state[13];
        state = {state[13:0], b};
        scrambler[d] = b;
      end
    endfunction

    // CRC-16 with polynomial 0x1021, byte-wise from a table
    function bit [15:0] crc16(bit [47:0] info);
      bit [15:0] table_value[256];
      bit [15:0] crc = 16'hFFFF;
      for (int i = 0; i < 256; i++) begin
        bit [15:0] v = 16'(i) << 8;
        for (int k = 0; k < 8; k++) v = v[15] ? ((v << 1) ^ 16'h1021) : (v << 1);
        table_value[i] = v;
      end
      for (int byte_index = 5; byte_index >= 0; byte_index--) begin
        bit [7:0] data = info[8*byte_index+:8];
        crc = (crc << 8) ^ table_value[crc[15:8]^data];
      end
      return crc;
    endfunction

    function bit [63:0] make_word(int n_data, int modulation, int seq);
      bit [63:0] w = '0;
      w[63:54] = 10'(n_data - 1);
      w[53:51] = 3'(modulation);
      w[50:43] = 8'(seq);
      w[15:0]  = crc16(w[63:16]);
      return w;
    endfunction

    // Combine the sixteen copies and decide each bit
    function bit [63:0] decide(int llr[1064], bit erased[1064]);
      int sum[64];
      bit [63:0] w;
      foreach (sum[i]) sum[i] = 0;
      for (int d = 0; d < 1024; d++) begin
        if (!erased[d]) sum[d%64] += scrambler[d] ? -llr[d] : llr[d];
      end
      for (int i = 0; i < 64; i++) w[63-i] = (sum[i] > 0) ? 1'b0 : 1'b1;
      return w;
    endfunction

    function bit check(bit [63:0] w, int copy_n_data, bit [5:0] mask);
      bit crc_ok = crc16(w[63:16]) == w[15:0];
      bit n_ok = int'(w[63:54]) + 1 == copy_n_data;
      bit mod_ok = w[53:51] <= 5 && mask[w[53:51]];
      return crc_ok && n_ok && mod_ok;
    endfunction
  endclass

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  class header_case;
    rand int unsigned n_data;
    rand int unsigned modulation;
    rand int unsigned seq;
    rand int unsigned amplitude;
    rand int unsigned noise_pct;
    rand int unsigned erase_pct;
    rand int unsigned fault;
    rand bit [5:0] mask;
    constraint c_ranges {
      n_data inside {[1 : 1024]};
      modulation inside {[0 : 7]};
      seq < 256;
      amplitude inside {[2 : 20]};
      noise_pct inside {[0 : 150]};
      erase_pct inside {[0 : 30]};
      fault inside {[0 : 4]};
    }

    // The header's own modulation is usually allowed by the mask
    function void post_randomize();
      if (modulation <= 5) mask[modulation] = $urandom_range(0, 9) != 0;
    endfunction
  endclass

  function automatic int gauss_noise(int sigma_x100);
    real u1, u2, g;
    u1 = ($urandom_range(1, 1_000_000)) / 1_000_000.0;
    u2 = ($urandom_range(0, 1_000_000)) / 1_000_000.0;
    g  = $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307 * u2);
    return $rtoi(g * sigma_x100 / 100.0 + (g >= 0 ? 0.5 : -0.5));
  endfunction

  header_model model = new();
  int errors = 0;
  int passes = 0;
  int fails = 0;
  int last_beat_cycle;
  int cycle = 0;
  bit expect_ok;
  bit [SF_SEQ_W-1:0] expect_seq;
  bit [63:0] expect_word;
  bit waiting = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Scoreboard
  always @(posedge clk) begin
    if (rst_n && verdict_valid) begin
      if (!waiting) begin
        $error("verdict without a header");
        errors++;
      end else begin
        if (cycle - last_beat_cycle > VERDICT_LATENCY_MAX) begin
          $error("verdict %0d cycles after the last beat", cycle - last_beat_cycle);
          errors++;
        end
        if (verdict.ok !== expect_ok || verdict.sf_seq !== expect_seq
            || verdict.n_data !== N_DATA_W'(int'(expect_word[63:54]) + 1)
            || verdict.modulation !== mod_e'(expect_word[53:51])) begin
          $error("verdict ok=%0d seq=%0d n=%0d mod=%0d, expected ok=%0d seq=%0d word=%h",
                 verdict.ok, verdict.sf_seq, verdict.n_data, verdict.modulation, expect_ok,
                 expect_seq, expect_word);
          errors++;
        end
        if (verdict.ok) passes++;
        else fails++;
        waiting = 0;
      end
    end
  end

  task automatic send_header(header_case hc);
    bit [63:0] sent;
    int llr[1064];
    bit erased[1064];
    int copy_n;

    sent = model.make_word(hc.n_data, hc.modulation, hc.seq);
    if (hc.fault == 1) sent[$urandom_range(0, 63)] ^= 1'b1;
    copy_n = hc.n_data;
    if (hc.fault == 2) copy_n = (hc.n_data % 1024) + 1;

    for (int d = 0; d < 1064; d++) begin
      int b = (d < 1024) ? sent[63-(d%64)] : 0;
      int v = (1 - 2 * b) * (model.scrambler[d] ? -1 : 1);
      int x = v * int'(hc.amplitude) + gauss_noise(int'(hc.noise_pct) * int'(hc.amplitude));
      // Tones past 1,023 are ignored, so they may carry strong noise
      if (hc.fault == 4 && d >= 1024) x = $urandom_range(0, 62) - 31;
      if (x > 31) x = 31;
      if (x < -31) x = -31;
      erased[d] = $urandom_range(0, 99) < hc.erase_pct;
      llr[d] = erased[d] ? 0 : x;
    end
    // Every copy of one bit erased leaves a zero sum
    if (hc.fault == 3) begin
      int b = $urandom_range(0, 63);
      for (int d = b; d < 1024; d += 64) begin
        erased[d] = 1;
        llr[d] = 0;
      end
    end
    expect_word = model.decide(llr, erased);
    expect_ok   = model.check(expect_word, copy_n, hc.mask);
    expect_seq  = SF_SEQ_W'(hc.seq);

    @(negedge clk);
    copy_valid    = 1'b1;
    copy_sf_seq   = SF_SEQ_W'(hc.seq);
    copy_n_data   = N_DATA_W'(copy_n);
    copy_mod_mask = hc.mask;
    @(negedge clk);
    copy_valid = 1'b0;

    for (int beat = 0; beat < 266; beat++) begin
      while ($urandom_range(
          0, 3
      ) == 0) begin
        hdr_valid = 1'b0;
        hdr_beat  = 'x;
        @(negedge clk);
      end
      hdr_valid       = 1'b1;
      hdr_beat        = '0;
      hdr_beat.index  = 11'(4 * beat);
      hdr_beat.first  = beat == 0;
      hdr_beat.last   = beat == 265;
      hdr_beat.sf_seq = SF_SEQ_W'(hc.seq);
      for (int lane = 0; lane < 4; lane++) begin
        int d = 4 * beat + lane;
        // Erased positions carry garbage, which must be ignored
        hdr_beat.llr[lane]   = erased[d] ? LLR_W'($urandom) : LLR_W'(llr[d]);
        hdr_beat.erase[lane] = erased[d];
      end
      if (beat == 265) begin
        waiting = 1;
        last_beat_cycle = cycle;
      end
      @(negedge clk);
    end
    hdr_valid = 1'b0;
    repeat (12) @(negedge clk);
    if (waiting) begin
      $error("no verdict for header seq %0d", hc.seq);
      errors++;
      waiting = 0;
    end
  endtask

  initial begin
    header_case hc;
    hc = new();
    // Check value of this CRC over the ASCII digits 1 to 6
    if (model.crc16(48'h313233343536) != 16'h2EF4) $fatal(1, "CRC model broken");
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    for (int i = 0; i < HEADERS; i++) begin
      if (!hc.randomize()) $fatal(1, "randomize failed");
      // Every other header is sent intact with an allowed modulation
      if (i % 2 == 0) begin
        hc.fault = 0;
        hc.modulation = hc.modulation % 6;
        hc.mask[hc.modulation] = 1'b1;
      end
      send_header(hc);
    end
    $display("headers: %0d passed, %0d failed, %0d errors", passes, fails, errors);
    if (passes < 10 || fails < 10) begin
      $error("too few passing or failing headers");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
