// ============================================================================
// tb.sv : SECDED encoder and decoder against a reference code
// ============================================================================

module tb;

  localparam int unsigned WIDTHS = 4;
  localparam int unsigned WIDTH_LIST[WIDTHS] = '{8, 26, 64, 280};
  localparam int unsigned RANDOM_WORDS = 300;
  localparam int unsigned PAIR_WORDS = 3;

  // ==========================================================================
  // Reference code
  // ==========================================================================

  // Built on the textbook layout (position p holds a check bit when p is a
  // power of two) and then packed as {overall parity, checks, data}.
  class secded_ref #(
      int unsigned DATA_W = 8
  );
    localparam int unsigned CODE_W = amr_pkg::secded_code_w(DATA_W);
    localparam int unsigned CHECK_W = CODE_W - DATA_W - 1;

    static function logic [CODE_W-1:0] encode(logic [DATA_W-1:0] data);
      logic        [   CODE_W:0] word;
      logic        [CHECK_W-1:0] check;
      int unsigned               next;
      word = '0;
      next = 0;
      for (int unsigned p = 1; p <= DATA_W + CHECK_W; p++) begin
        if ((p & (p - 1)) != 0) begin
          word[p] = data[next];
          next++;
        end
      end
      for (int unsigned j = 0; j < CHECK_W; j++) begin
        check[j] = 1'b0;
        for (int unsigned p = 1; p <= DATA_W + CHECK_W; p++) begin
          if (p[j] && (p & (p - 1)) != 0) check[j] ^= word[p];
        end
      end
      return {^{check, data}, check, data};
    endfunction

    // Hamming position of a code bit (0 for the overall parity bit)
    static function int unsigned position(int unsigned code_bit);
      int unsigned seen;
      if (code_bit == CODE_W - 1) return 0;
      if (code_bit >= DATA_W) return 1 << (code_bit - DATA_W);
      seen = 0;
      for (int unsigned p = 3; p <= DATA_W + CHECK_W; p++) begin
        if ((p & (p - 1)) != 0) begin
          if (seen == code_bit) return p;
          seen++;
        end
      end
      return 0;
    endfunction
  endclass

  // ==========================================================================
  // One bench per width
  // ==========================================================================

  int unsigned errors;
  int unsigned checks;
  bit [WIDTHS-1:0] done;

  for (genvar w = 0; w < WIDTHS; w++) begin : g_width
    localparam int unsigned DATA_W = WIDTH_LIST[w];
    localparam int unsigned CODE_W = amr_pkg::secded_code_w(DATA_W);

    typedef secded_ref#(DATA_W) ref_t;

    logic [DATA_W-1:0] enc_data;
    logic [CODE_W-1:0] enc_code;
    logic [CODE_W-1:0] dec_code;
    logic [DATA_W-1:0] dec_data;
    logic              dec_corrected;
    logic              dec_uncorrectable;

    amr_secded_enc #(
        .DATA_W(DATA_W)
    ) u_enc (
        .data(enc_data),
        .code(enc_code)
    );

    amr_secded_dec #(
        .DATA_W(DATA_W)
    ) u_dec (
        .code         (dec_code),
        .data         (dec_data),
        .corrected    (dec_corrected),
        .uncorrectable(dec_uncorrectable)
    );

    // Apply a code word with the given flips and check the verdict
    task automatic try_word(logic [DATA_W-1:0] data, logic [CODE_W-1:0] flips);
      logic        [CODE_W-1:0] code;
      int unsigned              weight;
      code = ref_t::encode(data);
      weight = $countones(flips);
      enc_data = data;
      dec_code = code ^ flips;
      #1;
      checks++;
      if (enc_code !== code) begin
        $error("width %0d: encoder gives %h for %h, expected %h", DATA_W, enc_code, data, code);
        errors++;
      end
      if (weight <= 1 && dec_data !== data) begin
        $error("width %0d: decoder gives %h for %h with flips %h", DATA_W, dec_data, data, flips);
        errors++;
      end
      // Three flips look like one, unless they point past the last position.
      if (weight == 3) begin
        int unsigned syndrome;
        syndrome = 0;
        for (int unsigned i = 0; i < CODE_W; i++) begin
          if (flips[i]) syndrome ^= ref_t::position(i);
        end
        if (dec_corrected !== (syndrome < CODE_W) || dec_uncorrectable !== (syndrome >= CODE_W))
        begin
          $error("width %0d: flags %b%b with three flips %h", DATA_W, dec_corrected,
                 dec_uncorrectable, flips);
          errors++;
        end
      end else if (dec_corrected !== (weight == 1) || dec_uncorrectable !== (weight == 2)) begin
        $error("width %0d: flags %b%b with %0d flips %h", DATA_W, dec_corrected, dec_uncorrectable,
               weight, flips);
        errors++;
      end
    endtask

    initial begin
      logic [DATA_W-1:0] data;
      #1;

      // Corners with every single flip
      for (int unsigned word = 0; word < RANDOM_WORDS + 2; word++) begin
        if (word == 0) data = '0;
        else if (word == 1) data = '1;
        else
          for (int unsigned i = 0; i < DATA_W; i++) begin
            data[i] = 1'($urandom);
          end
        try_word(data, '0);
        for (int unsigned i = 0; i < CODE_W; i++) begin
          try_word(data, CODE_W'(1) << i);
        end
      end

      // Every double flip on a few words
      for (int unsigned word = 0; word < PAIR_WORDS; word++) begin
        for (int unsigned i = 0; i < DATA_W; i++) begin
          data[i] = 1'($urandom);
        end
        for (int unsigned i = 0; i < CODE_W; i++) begin
          for (int unsigned j = i + 1; j < CODE_W; j++) begin
            try_word(data, (CODE_W'(1) << i) | (CODE_W'(1) << j));
          end
        end
      end

      // Random triple flips
      for (int unsigned word = 0; word < RANDOM_WORDS * 10; word++) begin
        logic [CODE_W-1:0] flips;
        for (int unsigned i = 0; i < DATA_W; i++) begin
          data[i] = 1'($urandom);
        end
        flips = '0;
        while ($countones(flips) < 3) flips[$urandom_range(CODE_W-1)] = 1'b1;
        try_word(data, flips);
      end
      done[w] = 1'b1;
    end
  end

  initial begin
    wait (&done);
    if (errors == 0 && checks > 0) begin
      $display("checked %0d words", checks);
      $display("TEST PASSED");
    end else begin
      $error("%0d errors in %0d words", errors, checks);
    end
    $finish;
  end

  // Watchdog
  initial begin
    #10000000;
    $fatal(1, "watchdog expired");
  end

endmodule
