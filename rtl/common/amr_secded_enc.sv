// ============================================================================
// amr_secded_enc.sv : Hamming SECDED encoder
// ============================================================================

module amr_secded_enc #(
    parameter  int unsigned DATA_W = 64,
    localparam int unsigned CODE_W = amr_pkg::secded_code_w(DATA_W)
) (
    input  logic [DATA_W-1:0] data,
    output logic [CODE_W-1:0] code
);

  localparam int unsigned CHECK_W = CODE_W - DATA_W - 1;

  // Hamming position of a data bit, counting from 1 and skipping powers of two
  function automatic int unsigned data_pos(input int unsigned index);
    int unsigned pos;
    int unsigned seen;
    pos  = 2;
    seen = 0;
    while (seen <= index) begin
      pos++;
      if ((pos & (pos - 1)) != 0) begin
        seen++;
      end
    end
    return pos;
  endfunction

  function automatic logic [DATA_W-1:0] check_mask(input int unsigned check_index);
    logic [DATA_W-1:0] mask;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      mask[i] = ((data_pos(i) >> check_index) & 1) != 0;
    end
    return mask;
  endfunction

  // Data bits whose position has even weight, since those are the ones the
  // overall parity sees an odd number of times
  function automatic logic [DATA_W-1:0] overall_mask();
    logic [DATA_W-1:0] mask;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      mask[i] = !(^data_pos(i));
    end
    return mask;
  endfunction

  logic [CHECK_W-1:0] check;

  for (genvar j = 0; j < CHECK_W; j++) begin : g_check
    localparam logic [DATA_W-1:0] MASK = check_mask(j);
    assign check[j] = ^(data & MASK);
  end

  assign code = {^(data & overall_mask()), check, data};

endmodule
