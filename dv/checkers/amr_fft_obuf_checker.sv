// ============================================================================
// amr_fft_obuf_checker.sv : output buffer ownership and bank assertions
// ============================================================================

module amr_fft_obuf_checker
  import amr_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      w1_valid_q,
    input logic                                      w1_first_q,
    input logic                                      write_keep,
    input logic                                      drop_first,
    input logic                                      write_buf_q,
    input logic [               1:0]                 full_q,
    input logic                                      r1_valid_q,
    input logic                                      r1_buf_q,
    input logic [TONES_PER_BEAT-1:0]                 r1_pilot_q,
    input logic [TONES_PER_BEAT-1:0][TONE_IDX_W-1:0] r1_k_q,
    input logic [               7:0]                 w1_bin_low_q,
    input logic [         LANES-1:0]                 w1_store_q,
    input logic [         LANES-1:0]                 bank_we
);

  // Read by the testbench so that a failed assertion also fails the test
  int unsigned failures = 0;

  // Set by a test that breaks the window spacing rule on purpose, and the
  // count of dropped windows of every slot type that the test reads
  bit          allow_drop = 1'b0;
  int unsigned drops = 0;

  always @(posedge clk) begin
    if (rst_n && drop_first) drops++;
  end

  function automatic logic [2:0] bank_of(input logic [TONE_IDX_W-1:0] k);
    return 3'((k + (k >> 8)) & 11'h7);
  endfunction

  // ==========================================================================
  // Ownership
  // ==========================================================================

  // A buffer holding a symbol that has not been read completely is never
  // written.
  no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) write_keep |-> !full_q[write_buf_q])
  else begin
    failures++;
    $error("buffer %0d written before its symbol was read", write_buf_q);
  end

  // Under the window spacing rule no result is ever dropped.
  spacing_kept :
  assert property (@(posedge clk) disable iff (!rst_n) drop_first |-> allow_drop)
  else begin
    failures++;
    $error("window dropped: the window spacing rule was broken");
  end

  drop_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
    w1_valid_q && !w1_first_q |-> write_keep == $past(
      write_keep
  ))
  else begin
    failures++;
    $error("a result was partly written");
  end

  read_owned :
  assert property (@(posedge clk) disable iff (!rst_n) r1_valid_q |-> full_q[r1_buf_q])
  else begin
    failures++;
    $error("buffer %0d read while not full", r1_buf_q);
  end

  read_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    r1_valid_q && write_keep |-> r1_buf_q != write_buf_q)
  else begin
    failures++;
    $error("buffer %0d read and written in one cycle", r1_buf_q);
  end

  // ==========================================================================
  // Banks
  // ==========================================================================

  // The eight bins written in one cycle lie 256 apart and take eight
  // different banks, each through its own write enable.
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    write_bank_enabled :
    assert property (@(posedge clk) disable iff (!rst_n)
      write_keep && w1_store_q[l] |-> bank_we[bank_of(
        {3'(l), w1_bin_low_q}
    )])
    else begin
      failures++;
      $error("lane %0d written without its bank's enable", l);
    end

    for (genvar m = l + 1; m < LANES; m++) begin : g_other_lane
      write_banks_differ :
      assert property (@(posedge clk) disable iff (!rst_n)
        write_keep && w1_store_q[l] && w1_store_q[m] |-> bank_of(
          {3'(l), w1_bin_low_q}
      ) != bank_of(
          {3'(m), w1_bin_low_q}
      ))
      else begin
        failures++;
        $error("lanes %0d and %0d of a write cycle share a bank", l, m);
      end
    end
  end

  for (genvar i = 0; i < TONES_PER_BEAT; i++) begin : g_tone
    for (genvar j = i + 1; j < TONES_PER_BEAT; j++) begin : g_other
      read_banks_differ :
      assert property (@(posedge clk) disable iff (!rst_n)
        r1_valid_q && !r1_pilot_q[i] && !r1_pilot_q[j] |->
          bank_of(
          r1_k_q[i]
      ) != bank_of(
          r1_k_q[j]
      ))
      else begin
        failures++;
        $error("tones %0d and %0d of a beat read one bank", i, j);
      end
    end
  end

endmodule

bind amr_fft_obuf amr_fft_obuf_checker u_amr_fft_obuf_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .w1_valid_q  (w1_valid_q),
    .w1_first_q  (w1_first_q),
    .write_keep  (write_keep),
    .drop_first  (drop_first),
    .write_buf_q (write_buf_q),
    .full_q      (full_q),
    .r1_valid_q  (r1_valid_q),
    .r1_buf_q    (r1_buf_q),
    .r1_pilot_q  (r1_pilot_q),
    .r1_k_q      (r1_k_q),
    .w1_bin_low_q(w1_bin_low_q),
    .w1_store_q  (w1_store_q),
    .bank_we     (bank_we)
);
