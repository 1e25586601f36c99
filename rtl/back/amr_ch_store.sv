// ============================================================================
// amr_ch_store.sv : channel store, banked data tones and pilot flops
// ============================================================================

module amr_ch_store
  import amr_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic  [TONES_PER_BEAT-1:0]                 wr_valid,
    input  logic  [TONES_PER_BEAT-1:0]                 wr_pilot,
    input  logic  [TONES_PER_BEAT-1:0][TONE_IDX_W-1:0] wr_index,
    input  cplx_t [TONES_PER_BEAT-1:0]                 wr_h,
    input  logic  [TONES_PER_BEAT-1:0]                 rd_valid,
    input  logic  [TONES_PER_BEAT-1:0]                 rd_pilot,
    input  logic  [TONES_PER_BEAT-1:0][TONE_IDX_W-1:0] rd_index,
    output cplx_t [TONES_PER_BEAT-1:0]                 rd_h,
    output logic  [TONES_PER_BEAT-1:0]                 rd_bad,
    output logic                                       rd_corrected,
    output logic                                       rd_uncorrectable
);

  // Data tones sit in bank a mod 8 at row a / 8 (a is the active tone
  // number), pilots in flops by pilot number. Four consecutive data tones
  // always fall in four different banks.
  localparam int unsigned BANKS = 8;
  localparam int unsigned BANK_W = 3;
  localparam int unsigned ROWS = ACTIVE_TONES / BANKS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned DATA_W = 2 * TONE_W;
  localparam int unsigned CODE_W = secded_code_w(DATA_W);
  localparam int unsigned PILOT_IDX_W = 6;

  // ==========================================================================
  // Encoders
  // ==========================================================================

  logic [TONES_PER_BEAT-1:0][CODE_W-1:0] wr_code;

  for (genvar l = 0; l < TONES_PER_BEAT; l++) begin : g_enc
    amr_secded_enc #(
        .DATA_W(DATA_W)
    ) u_enc (
        .data(wr_h[l]),
        .code(wr_code[l])
    );
  end

  // ==========================================================================
  // Data banks
  // ==========================================================================

  logic [BANKS-1:0]             bank_en;
  logic [BANKS-1:0]             bank_we;
  logic [BANKS-1:0][ ROW_W-1:0] bank_addr;
  logic [BANKS-1:0][CODE_W-1:0] bank_wdata;
  logic [BANKS-1:0][CODE_W-1:0] bank_rdata;

  // Writes win a bank over reads. The pipeline timing keeps them apart.
  always_comb begin
    bank_en    = '0;
    bank_we    = '0;
    bank_addr  = '0;
    bank_wdata = '0;
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      if (rd_valid[l] && !rd_pilot[l]) begin
        bank_en[rd_index[l][BANK_W-1:0]]   = 1'b1;
        bank_addr[rd_index[l][BANK_W-1:0]] = ROW_W'(rd_index[l] >> BANK_W);
      end
    end
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      if (wr_valid[l] && !wr_pilot[l]) begin
        bank_en[wr_index[l][BANK_W-1:0]]    = 1'b1;
        bank_we[wr_index[l][BANK_W-1:0]]    = 1'b1;
        bank_addr[wr_index[l][BANK_W-1:0]]  = ROW_W'(wr_index[l] >> BANK_W);
        bank_wdata[wr_index[l][BANK_W-1:0]] = wr_code[l];
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    amr_ram_sp #(
        .DEPTH(ROWS),
        .WIDTH(CODE_W)
    ) u_ram (
        .clk  (clk),
        .en   (bank_en[b]),
        .we   (bank_we[b]),
        .addr (bank_addr[b]),
        .wdata(bank_wdata[b]),
        .rdata(bank_rdata[b])
    );
  end

  // ==========================================================================
  // Pilot flops
  // ==========================================================================

  logic [PILOT_TONES-1:0][CODE_W-1:0] pilot_q;

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      if (wr_valid[l] && wr_pilot[l]) begin
        pilot_q[PILOT_IDX_W'(wr_index[l])] <= wr_code[l];
      end
    end
  end

  // ==========================================================================
  // Read selection and decoders
  // ==========================================================================

  logic [TONES_PER_BEAT-1:0]             rd_valid_q;
  logic [TONES_PER_BEAT-1:0]             rd_pilot_q;
  logic [TONES_PER_BEAT-1:0][BANK_W-1:0] rd_bank_q;
  logic [TONES_PER_BEAT-1:0][CODE_W-1:0] rd_pilot_code_q;
  logic [TONES_PER_BEAT-1:0][CODE_W-1:0] rd_code;
  logic [TONES_PER_BEAT-1:0][DATA_W-1:0] rd_data;
  logic [TONES_PER_BEAT-1:0]             rd_fixed;
  logic [TONES_PER_BEAT-1:0]             rd_broken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= '0;
    end else begin
      rd_valid_q <= rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    rd_pilot_q <= rd_pilot;
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      rd_bank_q[l] <= rd_index[l][BANK_W-1:0];
      rd_pilot_code_q[l] <= (rd_index[l] < TONE_IDX_W'(PILOT_TONES)) ? pilot_q[PILOT_IDX_W'(rd_index[l])] : '0;
    end
  end

  for (genvar l = 0; l < TONES_PER_BEAT; l++) begin : g_dec
    assign rd_code[l] = rd_pilot_q[l] ? rd_pilot_code_q[l] : bank_rdata[rd_bank_q[l]];

    amr_secded_dec #(
        .DATA_W(DATA_W)
    ) u_dec (
        .code         (rd_code[l]),
        .data         (rd_data[l]),
        .corrected    (rd_fixed[l]),
        .uncorrectable(rd_broken[l])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_corrected     <= 1'b0;
      rd_uncorrectable <= 1'b0;
    end else begin
      rd_corrected     <= |(rd_fixed & rd_valid_q);
      rd_uncorrectable <= |(rd_broken & rd_valid_q);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      rd_h[l]   <= rd_data[l];
      rd_bad[l] <= rd_broken[l] && rd_valid_q[l];
    end
  end

endmodule
