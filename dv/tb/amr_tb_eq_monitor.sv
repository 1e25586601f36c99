// ============================================================================
// amr_tb_eq_monitor.sv : equalizer output tones for the EVM figures
// ============================================================================

module amr_tb_eq_monitor
  import amr_pkg::*;
  import amr_tb_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     eq_dmp_valid,
    input eq_beat_t eq_dmp_beat
);

  amr_tb_eq_symbol open_symbol;

  // Symbols cut by rst_n are left unfinished and discarded
  always @(posedge clk or negedge rst_n) begin
    if (rst_n !== 1'b1) begin
      open_symbol = null;
    end else if (eq_dmp_valid === 1'b1) begin
      if (eq_dmp_beat.first) begin
        open_symbol = new();
        open_symbol.desc = eq_dmp_beat.desc;
        open_symbol.erased = eq_dmp_beat.sym_erase;
      end
      if (open_symbol != null) begin
        for (int t = 0; t < TONES_PER_BEAT; t++) open_symbol.add(eq_dmp_beat, t);
        if (eq_dmp_beat.last) begin
          amr_tb_eq_probe::symbols.push_back(open_symbol);
          open_symbol = null;
        end
      end
    end
  end

endmodule

bind amr_ofdm_rx amr_tb_eq_monitor u_amr_tb_eq_monitor (.*);
