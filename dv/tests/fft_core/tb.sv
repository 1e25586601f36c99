// ============================================================================
// tb.sv : FFT core testbench against a double-precision transform
// ============================================================================

interface amr_fft_core_if
  import amr_pkg::*;
(
    input logic clk
);
  logic                                 rst_n;
  logic                                 in_valid;
  logic                                 in_first;
  cplx_t      [LANES-1:0]               in_sample;
  logic                                 out_valid;
  logic                                 out_first;
  logic                                 out_last;
  cplx_wide_t [LANES-1:0]               out_bin;
  logic       [LANES-1:0][FFT_LOG2-1:0] out_k;
  logic                                 out_overflow;
endinterface

// Operand width of the core, 18 in the file list of fft_core_fine
`ifndef AMR_FFT_TB_MUL_W
`define AMR_FFT_TB_MUL_W 16
`endif

module tb;

  import amr_pkg::*;
  import amr_fft_tb_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int MUL_W = `AMR_FFT_TB_MUL_W;
  localparam int LATENCY = 287;
  localparam int WATCHDOG = 200_000;
  localparam real SQNR_MIN_DB = 60.0;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  amr_fft_core_if bus (.clk(clk));

  amr_fft_core #(
      .MUL_W(MUL_W)
  ) u_dut (
      .clk         (clk),
      .rst_n       (bus.rst_n),
      .flush       (1'b0),
      .in_valid    (bus.in_valid),
      .in_first    (bus.in_first),
      .in_sample   (bus.in_sample),
      .out_valid   (bus.out_valid),
      .out_first   (bus.out_first),
      .out_last    (bus.out_last),
      .out_bin     (bus.out_bin),
      .out_k       (bus.out_k),
      .out_overflow(bus.out_overflow)
  );

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  class scoreboard;

    window  expected     [$];
    longint start_cycle  [$];
    int     checked;
    int     errors;
    real    max_error;
    real    signal_power;
    real    noise_power;

    window  pending      [$];

    function void push(input window win);
      pending.push_back(win);
    endfunction

    // The start cycle is taken where the monitor sees the first input beat,
    // so that both ends of the latency are sampled alike.
    function void started(input longint cycle);
      if (pending.size() == 0) begin
        fail("input window not announced by the driver");
        return;
      end
      expected.push_back(pending.pop_front());
      start_cycle.push_back(cycle);
    endfunction

    function void flush();
      pending.delete();
      expected.delete();
      start_cycle.delete();
    endfunction

    function void fail(input string text);
      errors++;
      $error("%s", text);
    endfunction

    function void compare(input real got_re[N], input real got_im[N], input bit overflow,
                          input longint first_cycle);
      window win;
      longint start;
      real err_re;
      real err_im;
      if (expected.size() == 0) begin
        fail("output window with none expected");
        return;
      end
      win   = expected.pop_front();
      start = start_cycle.pop_front();
      checked++;
      if (first_cycle - start != LATENCY) begin
        fail($sformatf("window %0d latency %0d, expected %0d", win.id, first_cycle - start, LATENCY
             ));
      end
      if (overflow != win.expect_overflow) begin
        fail($sformatf(
             "window %0d kind %s overflow %0b, expected %0b",
             win.id,
             win.kind.name(),
             overflow,
             win.expect_overflow
             ));
      end
      if (!win.check_values) return;
      for (int k = 0; k < N; k++) begin
        err_re = got_re[k] - win.bin_re[k] / CORE_SCALE;
        err_im = got_im[k] - win.bin_im[k] / CORE_SCALE;
        if (err_re < 0) err_re = -err_re;
        if (err_im < 0) err_im = -err_im;
        if (err_re > max_error) max_error = err_re;
        if (err_im > max_error) max_error = err_im;
        if (err_re > CORE_TOL || err_im > CORE_TOL) begin
          fail($sformatf(
               "window %0d bin %0d got (%0.0f, %0.0f) expected (%0.1f, %0.1f)",
               win.id,
               k,
               got_re[k],
               got_im[k],
               win.bin_re[k] / CORE_SCALE,
               win.bin_im[k] / CORE_SCALE
               ));
          return;
        end
        if (win.kind == WIN_OFDM_M12 && is_active(k)) begin
          signal_power += (win.bin_re[k] ** 2 + win.bin_im[k] ** 2) / (CORE_SCALE ** 2);
          noise_power += err_re ** 2 + err_im ** 2;
        end
      end
    endfunction

  endclass

  // ==========================================================================
  // Driver
  // ==========================================================================

  class driver;

    virtual amr_fft_core_if vif;
    scoreboard              board;
    int                     next_id;

    function new(input virtual amr_fft_core_if vif, input scoreboard board);
      this.vif   = vif;
      this.board = board;
    endfunction

    task idle(input int cycles);
      repeat (cycles) begin
        @(posedge vif.clk);
        vif.in_valid <= 1'b0;
        vif.in_first <= $urandom_range(1);
        for (int l = 0; l < LANES; l++) begin
          vif.in_sample[l] <= $urandom;
        end
      end
    endtask

    task send(input win_kind_e kind);
      window win;
      win = new(kind, next_id++);
      for (int t = 0; t < WIN; t++) begin
        @(posedge vif.clk);
        if (t == 0) board.push(win);
        vif.in_valid <= 1'b1;
        vif.in_first <= (t == 0);
        for (int l = 0; l < LANES; l++) begin
          vif.in_sample[l].re <= SAMPLE_W'(win.sample_re[LANES*t+l]);
          vif.in_sample[l].im <= SAMPLE_W'(win.sample_im[LANES*t+l]);
        end
      end
    endtask

  endclass

  // ==========================================================================
  // Monitor
  // ==========================================================================

  class monitor;

    virtual amr_fft_core_if vif;
    scoreboard              board;
    real                    got_re      [N];
    real                    got_im      [N];
    int                     beat;
    bit                     collecting;
    longint                 first_cycle;

    function new(input virtual amr_fft_core_if vif, input scoreboard board);
      this.vif   = vif;
      this.board = board;
    endfunction

    function void abandon();
      collecting = 1'b0;
    endfunction

    function void sample (input longint cycle);
      int k1;
      if (vif.in_valid && vif.in_first) board.started(cycle);
      if (!vif.out_valid) begin
        if (collecting) board.fail("out_valid fell inside a window");
        collecting = 1'b0;
        return;
      end
      if (vif.out_first) begin
        if (collecting) board.fail("out_first inside a window");
        collecting  = 1'b1;
        beat        = 0;
        first_cycle = cycle;
      end else if (!collecting) begin
        board.fail("out_valid without out_first");
        return;
      end
      k1 = 0;
      for (int b = 0; b < 8; b++) k1 |= ((beat >> b) & 1) << (7 - b);
      for (int l = 0; l < LANES; l++) begin
        if (int'(vif.out_k[l]) != k1 + 256 * l) begin
          board.fail($sformatf(
                     "beat %0d lane %0d k %0d, expected %0d", beat, l, vif.out_k[l], k1 + 256 * l));
        end
        got_re[k1+256*l] = real'($signed(vif.out_bin[l].re));
        got_im[k1+256*l] = real'($signed(vif.out_bin[l].im));
      end
      if (vif.out_last != (beat == WIN - 1)) board.fail($sformatf("out_last at beat %0d", beat));
      if (vif.out_last) begin
        board.compare(got_re, got_im, vif.out_overflow, first_cycle);
        collecting = 1'b0;
      end
      beat++;
    endfunction

  endclass

  // ==========================================================================
  // Sequence
  // ==========================================================================

  scoreboard board;
  driver     drv;
  monitor    mon;
  longint    cycle;

  // Sampled mid-cycle, clear of the edge where the driver and the design
  // update
  always @(negedge clk) begin
    cycle++;
    if (mon.vif.rst_n) mon.sample(cycle);
    if (cycle > WATCHDOG) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  task automatic send_gap(input win_kind_e kind, input int gap);
    drv.send(kind);
    drv.idle(gap);
  endtask

  initial begin
    real sqnr_db;
    win_kind_e kinds[6];
    kinds = '{WIN_RANDOM, WIN_OFDM_FULL, WIN_OFDM_M12, WIN_TRAIN, WIN_TONE_FULL, WIN_CONST_FULL};
    board = new();
    drv   = new(bus, board);
    mon   = new(bus, board);
    cycle = 0;
    drv.vif.rst_n <= 1'b0;
    drv.vif.in_valid <= 1'b0;
    drv.vif.in_first <= 1'b0;
    drv.vif.in_sample <= '0;
    drv.idle(5);
    drv.vif.rst_n <= 1'b1;
    drv.idle(3);

    // Direct-sum cross-check of the model on one window
    begin
      window win;
      vec_t  xre;
      vec_t  xim;
      real   bre;
      real   bim;
      win = new(WIN_RANDOM, -1);
      for (int n = 0; n < N; n++) begin
        xre[n] = win.sample_re[n];
        xim[n] = win.sample_im[n];
      end
      for (int i = 0; i < 4; i++) begin
        int k;
        k = $urandom_range(N - 1);
        fft_model::direct_bin(xre, xim, k, bre, bim);
        if ((bre - win.bin_re[k]) ** 2 + (bim - win.bin_im[k]) ** 2 > 1.0e-6) begin
          board.fail($sformatf("model transform disagrees with the direct sum at bin %0d", k));
        end
      end
    end

    // Back to back
    for (int i = 0; i < 8; i++) send_gap((i % 2) ? WIN_OFDM_FULL : WIN_RANDOM, 0);
    drv.idle(400);

    // Slot spacing, accuracy at -12 dBFS
    for (int i = 0; i < 8; i++) send_gap(WIN_OFDM_M12, 32);

    // Random kinds and gaps
    for (int i = 0; i < 24; i++) begin
      send_gap(kinds[$urandom_range(5)], ($urandom_range(3) == 0) ? 0 : $urandom_range(600));
    end
    drv.idle(400);

    // Reset with windows in flight, then traffic again
    send_gap(WIN_OFDM_FULL, 0);
    drv.send(WIN_RANDOM);
    drv.idle(100);
    drv.vif.rst_n <= 1'b0;
    drv.idle(3);
    board.flush();
    mon.abandon();
    // Reset ends in the cycle of the first beat
    fork
      drv.send(WIN_OFDM_FULL);
      begin
        @(posedge clk);
        drv.vif.rst_n <= 1'b1;
      end
    join
    send_gap(WIN_RANDOM, 32);
    send_gap(WIN_CONST_FULL, 0);
    send_gap(WIN_OFDM_FULL, 0);
    drv.idle(LATENCY + WIN + 20);

    if (board.expected.size() != 0 || board.pending.size() != 0)
      board.fail($sformatf("%0d windows never left", board.expected.size()));
    sqnr_db = 10.0 * $log10(board.signal_power / board.noise_power);
    $display(
        "operands %0d bits, windows checked %0d, largest error %0.2f LSB, SQNR at -12 dBFS %0.2f dB",
        MUL_W, board.checked, board.max_error, sqnr_db);
    if (sqnr_db < SQNR_MIN_DB) board.fail("quantization noise above the limit");
    if (board.checked < 40) board.fail("too few windows checked");
    if (u_dut.u_amr_fft_core_checker.failures != 0) board.fail("checker assertions failed");
    if (board.errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
