// ============================================================================
// amr_secded_dec.sv : Hamming SECDED decoder
// ============================================================================

module amr_secded_dec #(
    parameter  int unsigned DATA_W = 64,
    localparam int unsigned CODE_W = amr_pkg::secded_code_w(DATA_W)
) (
    input  logic [CODE_W-1:0] code,
    output logic [DATA_W-1:0] data,
    output logic              corrected,
    output logic              uncorrectable
);

  localparam int unsigned CHECK_W = CODE_W - DATA_W - 1;
  localparam int unsigned LAST_POS = DATA_W + CHECK_W;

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

  logic [ DATA_W-1:0] code_data;
  logic [CHECK_W-1:0] code_check;
  logic [CHECK_W-1:0] syndrome;
  logic               parity_odd;
  logic               position_valid;
  logic [ DATA_W-1:0] flip;

  assign code_data  = code[DATA_W-1:0];
  assign code_check = code[CODE_W-2:DATA_W];

  // Syndrome and overall parity
  for (genvar j = 0; j < CHECK_W; j++) begin : g_syndrome
    localparam logic [DATA_W-1:0] MASK = check_mask(j);
    assign syndrome[j] = code_check[j] ^ (^(code_data & MASK));
  end

  assign parity_odd = ^code;

  // Classification
  // A syndrome beyond the last position is reported as uncorrectable,
  // because only three or more flipped bits can produce it.
  assign position_valid = syndrome <= CHECK_W'(LAST_POS);
  assign corrected = parity_odd && position_valid;
  assign uncorrectable = parity_odd ? !position_valid : (syndrome != '0);

  // Correction
  for (genvar i = 0; i < DATA_W; i++) begin : g_flip
    assign flip[i] = parity_odd && (syndrome == CHECK_W'(data_pos(i)));
  end

  assign data = code_data ^ flip;

endmodule
