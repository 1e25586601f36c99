// ============================================================================
// tb.sv : demapper soft bits, packing and erasure against a model
// ============================================================================

`timescale 1ns / 1ps

package dmp_llr_pkg;
  import amr_pkg::*;

  // ==========================================================================
  // Reference constellation and soft bits
  // ==========================================================================

  function automatic int tone_bits(mod_e modulation);
    case (modulation)
      MOD_BPSK:   return 1;
      MOD_QPSK:   return 2;
      MOD_QAM16:  return 4;
      MOD_QAM64:  return 6;
      MOD_QAM256: return 8;
      default:    return 10;
    endcase
  endfunction

  function automatic real point_scale(mod_e modulation);
    int m = tone_bits(modulation);
    if (m == 1) return 1.0;
    return 1.0 / $sqrt(2.0 * ((2.0 ** m) - 1.0) / 3.0);
  endfunction

  // Level of axis index idx and the Gray bit i of that level
  function automatic real axis_level(int levels, int idx, real scale);
    return (levels - 1 - 2 * idx) * scale;
  endfunction

  function automatic int gray_bit(int bits, int idx, int i);
    int gray = idx ^ (idx >> 1);
    return (gray >> (bits - 1 - i)) & 1;
  endfunction

  function automatic real snr_value(logic [SNR_W-1:0] snr);
    return (16.0 + snr[3:0]) * (2.0 ** ($signed({1'b0, snr[8:4]}) - 18));
  endfunction

  function automatic real gain_value(eq_gain_t gain);
    return (1.0 + gain.mantissa / 4096.0) * (2.0 ** gain.exponent);
  endfunction

  // The demapper limits z to 128 levels either side of the axis
  localparam real Z_LIMIT_LEVELS = 128.0;

  function automatic int round_away(real value);
    if (value >= 0.0) return int'($floor(value + 0.5));
    return -int'($floor(-value + 0.5));
  endfunction

  // Exact max-log soft bits of z = y / g by search over the levels of each
  // axis, weighted by the SNR field g^2 / sigma^2
  function automatic void tone_llrs(mod_e modulation, real y_re, real y_im, real inverse_gain,
                                    real snr, int scale, output int llr[10]);
    int  m = tone_bits(modulation);
    int  axis_bits = (m == 1) ? 1 : m / 2;
    int  levels = 1 << axis_bits;
    real s = point_scale(modulation);
    real limit = Z_LIMIT_LEVELS * s;
    for (int n = 0; n < 10; n++) llr[n] = 0;
    for (int axis = 0; axis < ((m == 1) ? 1 : 2); axis++) begin
      real y = ((axis == 0) ? y_re : y_im) * inverse_gain;
      if (y > limit) y = limit;
      if (y < -limit) y = -limit;
      for (int i = 0; i < axis_bits; i++) begin
        real d0 = 1.0e30;
        real d1 = 1.0e30;
        real value;
        int  out;
        for (int idx = 0; idx < levels; idx++) begin
          real d = (y - axis_level(levels, idx, s)) ** 2;
          if (gray_bit(axis_bits, idx, i) == 0) begin
            if (d < d0) d0 = d;
          end else begin
            if (d < d1) d1 = d;
          end
        end
        value = (d1 - d0) * snr * scale / 16.0;
        out   = round_away(value);
        if (out > 31) out = 31;
        if (out < -31) out = -31;
        llr[axis*axis_bits+i] = out;
      end
    end
  endfunction

  // ==========================================================================
  // Symbol transaction
  // ==========================================================================

  class dmp_symbol;
    rand bit                           header;
    rand mod_e                         modulation;
    rand int unsigned                  snr_exp_base;
    rand bit                           sym_erase;
    rand bit                           desc_erase;
    rand bit                           est_rejected;
    rand int unsigned                  erase_permille;
    bit               [           1:0] coef_id;
    bit               [  SF_SEQ_W-1:0] sf_seq;
    bit               [DATA_IDX_W-1:0] data_index;
    cplx_t                             tone           [DATA_TONES];
    bit               [     SNR_W-1:0] snr            [DATA_TONES];
    eq_gain_t                          gain           [DATA_TONES];
    bit                                erase          [DATA_TONES];

    constraint c_mod {modulation inside {[MOD_BPSK : MOD_QAM1024]};}
    constraint c_snr {snr_exp_base inside {[4 : 29]};}
    constraint c_flags {
      sym_erase dist {
        1 := 1,
        0 := 9
      };
      desc_erase dist {
        1 := 1,
        0 := 19
      };
      erase_permille inside {[0 : 50]};
    }

    function void post_randomize();
      mod_e m = header ? MOD_BPSK : modulation;
      int   bits = tone_bits(m);
      int   axis_bits = (bits == 1) ? 1 : bits / 2;
      int   levels = 1 << axis_bits;
      real  s = point_scale(m);
      real  noise = 0.05 + ($urandom_range(0, 100) / 400.0);
      for (int d = 0; d < DATA_TONES; d++) begin
        real re;
        real im;
        real g;
        gain[d] = draw_gain();
        g = 1.0 / gain_value(gain[d]);
        re = axis_level(levels, $urandom_range(0, levels - 1), s);
        im = (bits == 1) ? 0.0 : axis_level(levels, $urandom_range(0, levels - 1), s);
        re = g * (re + noise * s * gauss());
        im = g * (im + noise * s * gauss());
        // A few outliers far outside the constellation
        if ($urandom_range(0, 199) == 0) begin
          re = ($urandom_range(0, 1) ? 1.0 : -1.0) * ($urandom_range(0, 390) / 100.0);
        end
        tone[d].re = to_fixed(re);
        tone[d].im = to_fixed(im);
        snr[d]     = {5'(snr_exp_base + $urandom_range(0, 2)), 4'($urandom_range(0, 15))};
        erase[d]   = $urandom_range(0, 999) < erase_permille;
      end
    endfunction

    // Half the tones carry the unit gain of the zero code, the others a
    // random gain, a few of them faded by up to the largest code
    static function eq_gain_t draw_gain();
      eq_gain_t gain;
      case ($urandom_range(
          0, 19
      ))
        0, 1, 2, 3, 4, 5, 6, 7, 8, 9: gain = '0;
        10: gain = '1;
        11, 12:
        gain = '{exponent: GAIN_EXP_W'($urandom_range(4, 15)), mantissa: GAIN_MANT_W'($urandom)};
        default:
        gain = '{exponent: GAIN_EXP_W'($urandom_range(0, 3)), mantissa: GAIN_MANT_W'($urandom)};
      endcase
      return gain;
    endfunction

    static function real gauss();
      real u1 = ($urandom_range(1, 1000000)) / 1000001.0;
      real u2 = ($urandom_range(0, 1000000)) / 1000001.0;
      return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * 3.14159265358979 * u2);
    endfunction

    static function logic signed [15:0] to_fixed(real v);
      real scaled = v * 8192.0;
      if (scaled > 32767.0) scaled = 32767.0;
      if (scaled < -32768.0) scaled = -32768.0;
      return 16'(round_away(scaled));
    endfunction
  endclass

endpackage

module tb;
  import amr_pkg::*;
  import dmp_llr_pkg::*;

  localparam int unsigned WATCHDOG = 200000;
  localparam int unsigned SUPERFRAMES = 14;

  logic                           clk;
  logic                           rst_n;
  cfg_dmp_t     [    SF_CFGS-1:0] sf_cfg;
  logic                           eq_dmp_valid;
  eq_beat_t                       eq_dmp_beat;
  logic                           ctrl_dmp_verdict_valid;
  hdr_verdict_t                   ctrl_dmp_verdict;
  logic                           ctrl_dmp_set_valid;
  logic         [            1:0] ctrl_dmp_set_id;
  logic signed  [      EPS_W-1:0] ctrl_dmp_eps_hat;
  logic                           dmp_ctrl_hdr_valid;
  hdr_llr_t                       dmp_ctrl_hdr;
  logic                           dmp_obuf_valid;
  llr_beat_t                      dmp_obuf_beat;
  logic         [SYM_BEATS_W-1:0] dmp_obuf_sym_beats;
  logic                           dmp_regs_erased;

  amr_demapper dut (.*);

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ==========================================================================
  // Expected streams
  // ==========================================================================

  typedef struct {
    int         llr[$];
    bit         erase[$];
    int         beats;
    axis_user_t info;
    bit         drop;
  } expect_data_t;

  typedef struct {
    int       llr[DATA_TONES];
    bit       erase[DATA_TONES];
    bit [7:0] sf_seq;
  } expect_hdr_t;

  expect_data_t data_queue          [$];
  expect_hdr_t  hdr_queue           [$];
  int           errors = 0;
  int           checked_llrs = 0;
  int           erased_expected = 0;
  int           erased_seen = 0;
  int           hdr_beats_seen = 0;
  int           cycle = 0;
  int           symbols_seen = 0;
  int           drops_seen = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Data tone indices in stream order: k = -560 to 560 without DC and the
  // pilots at +-(10 + 20 i)
  int data_k[DATA_TONES];

  initial begin
    automatic int d = 0;
    for (int k = -560; k <= 560; k++) begin
      automatic int a = (k < 0) ? -k : k;
      if (k == 0 || (a >= 10 && (a - 10) % 20 == 0)) continue;
      data_k[d++] = k;
    end
  end

  // Offset of each coefficient set in 2^-12 subcarrier, 0 after reset
  int set_eps[4] = '{0, 0, 0, 0};

  function automatic int guard_centre(int eps);
    return int'($floor(-real'(eps) / 4096.0 + 0.5));
  endfunction

  function automatic int centre_distance(int d, int centre);
    int distance = data_k[d] - centre;
    return (distance < 0) ? -distance : distance;
  endfunction

  // Twice the variance beside the guard is half the weight
  function automatic logic [SNR_W-1:0] beside_snr(logic [SNR_W-1:0] snr);
    if (snr[8:4] == 0) return snr;
    return {snr[8:4] - 5'd1, snr[3:0]};
  endfunction

  function automatic void fail(string text);
    errors++;
    if (errors < 20) $error("%s", text);
  endfunction

  function automatic void build_expect(dmp_symbol sym, int scale, int guard, mod_e modulation,
                                       bit keep);
    int bits = tone_bits(sym.header ? MOD_BPSK : modulation);
    bit sym_erased = sym.sym_erase || sym.desc_erase;
    int llr                                                  [10];
    if (sym.header) begin
      expect_hdr_t h;
      for (int d = 0; d < DATA_TONES; d++) begin
        tone_llrs(MOD_BPSK, sym.tone[d].re / 8192.0, sym.tone[d].im / 8192.0, gain_value(sym.gain[d]
                  ), snr_value(sym.snr[d]), scale, llr);
        h.erase[d] = sym.erase[d] || sym_erased;
        h.llr[d]   = h.erase[d] ? 0 : llr[0];
      end
      h.sf_seq = sym.sf_seq;
      hdr_queue.push_back(h);
    end else begin
      expect_data_t e;
      e.drop              = !keep;
      e.info              = '0;
      e.info.sf_seq       = sym.sf_seq;
      e.info.data_index   = sym.data_index;
      e.info.modulation   = modulation;
      e.info.sym_erased   = sym_erased;
      e.info.est_rejected = sym.est_rejected;
      e.beats             = (DATA_TONES * bits + LLRS_PER_BEAT - 1) / LLRS_PER_BEAT;
      if (keep) begin
        int centre = guard_centre(set_eps[sym.coef_id]);
        if (sym_erased) erased_expected++;
        for (int d = 0; d < DATA_TONES; d++) begin
          int distance = centre_distance(d, centre);
          logic [SNR_W-1:0] snr = (distance == guard + 1) ? beside_snr(sym.snr[d]) : sym.snr[d];
          tone_llrs(modulation, sym.tone[d].re / 8192.0, sym.tone[d].im / 8192.0, gain_value(
                    sym.gain[d]), snr_value(snr), scale, llr);
          for (int i = 0; i < bits; i++) begin
            bit erased = sym.erase[d] || sym_erased || distance <= guard;
            e.erase.push_back(erased);
            e.llr.push_back(erased ? 0 : llr[i]);
          end
        end
        while (e.llr.size() < e.beats * LLRS_PER_BEAT) begin
          e.llr.push_back(0);
          e.erase.push_back(1'b1);
        end
      end
      data_queue.push_back(e);
    end
  endfunction

  function automatic void check_llr(int seen, int expect_llr, string where);
    int diff = seen - expect_llr;
    int mag = (expect_llr < 0) ? -expect_llr : expect_llr;
    if (diff < 0) diff = -diff;
    checked_llrs++;
    if (real'(diff) > 1.0 + 0.02 * mag) begin
      fail($sformatf("%s: LLR %0d, expected %0d", where, seen, expect_llr));
    end
  endfunction

  // ==========================================================================
  // Monitors
  // ==========================================================================

  int data_beat = 0;

  always @(posedge clk) begin
    if (rst_n && dmp_obuf_valid) begin
      expect_data_t e;
      if (data_queue.size() == 0) begin
        fail("data beat with nothing expected");
      end else begin
        e = data_queue[0];
        if (data_beat == 0) begin
          if (!dmp_obuf_beat.user.first) fail("first beat without first bit");
          if (e.drop) begin
            if (dmp_obuf_sym_beats != 0 || !dmp_obuf_beat.last) fail("drop marker malformed");
            drops_seen++;
          end else if (dmp_obuf_sym_beats != SYM_BEATS_W'(e.beats)) begin
            fail($sformatf("symbol beats %0d, expected %0d", dmp_obuf_sym_beats, e.beats));
          end
        end else if (dmp_obuf_beat.user.first) begin
          fail("first bit on a later beat");
        end
        if (!e.drop) begin
          if (dmp_obuf_beat.user.sf_seq != e.info.sf_seq || dmp_obuf_beat.user.data_index !=
              e.info.data_index || dmp_obuf_beat.user.modulation != e.info.modulation ||
              dmp_obuf_beat.user.sym_erased != e.info.sym_erased ||
              dmp_obuf_beat.user.est_rejected != e.info.est_rejected ||
              dmp_obuf_beat.user.truncated || dmp_obuf_beat.user.reserved != 0) begin
            fail($sformatf("symbol fields differ on beat %0d", data_beat));
          end
          for (int j = 0; j < LLRS_PER_BEAT; j++) begin
            automatic int n = data_beat * LLRS_PER_BEAT + j;
            automatic logic signed [LLR_W-1:0] value = dmp_obuf_beat.data[j*LLR_W+:LLR_W];
            if (dmp_obuf_beat.user.erase[j] != e.erase[n]) begin
              fail($sformatf("erase bit of LLR %0d is %0b", n, dmp_obuf_beat.user.erase[j]));
            end
            if (value == -32) fail("value -32 sent");
            check_llr(int'(value), e.llr[n], $sformatf("symbol %0d LLR %0d", symbols_seen, n));
          end
          if (dmp_obuf_beat.last != (data_beat == e.beats - 1)) begin
            fail($sformatf("last bit wrong on beat %0d of %0d", data_beat, e.beats));
          end
        end
        if (dmp_obuf_beat.last) begin
          void'(data_queue.pop_front());
          data_beat = 0;
          symbols_seen++;
        end else begin
          data_beat++;
        end
      end
    end
    if (rst_n && dmp_regs_erased) erased_seen++;
  end

  int hdr_beat = 0;

  always @(posedge clk) begin
    if (rst_n && dmp_ctrl_hdr_valid) begin
      if (hdr_queue.size() == 0) begin
        fail("header beat with nothing expected");
      end else begin
        if (dmp_ctrl_hdr.index != 11'(4 * hdr_beat)) fail("header index wrong");
        if (dmp_ctrl_hdr.first != (hdr_beat == 0)) fail("header first wrong");
        if (dmp_ctrl_hdr.last != (hdr_beat == DATA_TONES / 4 - 1)) fail("header last wrong");
        if (dmp_ctrl_hdr.sf_seq != hdr_queue[0].sf_seq) fail("header sf_seq wrong");
        for (int l = 0; l < 4; l++) begin
          automatic int d = 4 * hdr_beat + l;
          if (dmp_ctrl_hdr.erase[l] != hdr_queue[0].erase[d]) fail("header erase wrong");
          check_llr(int'($signed(dmp_ctrl_hdr.llr[l])), hdr_queue[0].llr[d], $sformatf(
                    "header tone %0d", d));
        end
        hdr_beats_seen++;
        if (dmp_ctrl_hdr.last) begin
          void'(hdr_queue.pop_front());
          hdr_beat = 0;
        end else begin
          hdr_beat++;
        end
      end
    end
  end

  // ==========================================================================
  // Driver
  // ==========================================================================

  task automatic send_symbol(dmp_symbol sym);
    for (int b = 0; b < DATA_TONES / 4; b++) begin
      eq_dmp_valid                  <= 1'b1;
      eq_dmp_beat                   <= '0;
      eq_dmp_beat.first             <= (b == 0);
      eq_dmp_beat.last              <= (b == DATA_TONES / 4 - 1);
      eq_dmp_beat.sym_erase         <= sym.sym_erase;
      eq_dmp_beat.desc.sf_seq       <= sym.sf_seq;
      eq_dmp_beat.desc.slot_type    <= sym.header ? SLOT_HDR : SLOT_DATA;
      eq_dmp_beat.desc.data_index   <= sym.data_index;
      eq_dmp_beat.desc.erase        <= sym.desc_erase;
      eq_dmp_beat.desc.est_rejected <= sym.est_rejected;
      eq_dmp_beat.desc.coef_id      <= sym.coef_id;
      for (int l = 0; l < 4; l++) begin
        eq_dmp_beat.tone[l]         <= sym.tone[4*b+l];
        eq_dmp_beat.snr[l]          <= sym.snr[4*b+l];
        eq_dmp_beat.inverse_gain[l] <= sym.gain[4*b+l];
        eq_dmp_beat.erase[l]        <= sym.erase[4*b+l];
        eq_dmp_beat.k[l]            <= TONE_IDX_W'(data_k[4*b+l]);
      end
      @(posedge clk);
    end
    eq_dmp_valid <= 1'b0;
    // Pilot beats of the next symbol leave a gap at the equalizer output
    repeat (14) @(posedge clk);
  endtask

  // Offsets from -4.5 to +4.5, with the halfway points between tones and
  // the largest offsets drawn often
  function automatic int draw_eps();
    case ($urandom_range(
        0, 3
    ))
      0: return 2048 * $urandom_range(0, 18) - 18432;
      1: return $urandom_range(0, 1) ? 18432 : -18432;
      default: return $urandom_range(0, 36864) - 18432;
    endcase
  endfunction

  task automatic arm_set(int id, int eps);
    ctrl_dmp_set_valid <= 1'b1;
    ctrl_dmp_set_id    <= 2'(id);
    ctrl_dmp_eps_hat   <= EPS_W'(eps);
    @(posedge clk);
    ctrl_dmp_set_valid <= 1'b0;
    set_eps[id] = eps;
  endtask

  // Locals of this block are declared automatic, so that their initial
  // values are taken again in every superframe. A plain declaration here is
  // static and is set once, which left every superframe with the first
  // one's modulation and verdict in the coverage build.
  initial begin
    automatic dmp_symbol sym;
    automatic int        scales[6] = '{1, 4, 16, 40, 100, 255};

    rst_n                  = 1'b0;
    eq_dmp_valid           = 1'b0;
    eq_dmp_beat            = '0;
    ctrl_dmp_verdict_valid = 1'b0;
    ctrl_dmp_verdict       = '0;
    ctrl_dmp_set_valid     = 1'b0;
    ctrl_dmp_set_id        = '0;
    ctrl_dmp_eps_hat       = '0;
    sf_cfg                 = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    for (int sf = 0; sf < SUPERFRAMES; sf++) begin
      automatic mod_e modulation = mod_e'(sf % 6);
      automatic bit   ok = (sf % 5) != 3;
      automatic int   data_symbols = 1 + $urandom_range(0, 2);
      automatic int   guard = $urandom_range(0, 15);
      automatic int   set_id = (sf + 1) % 4;
      automatic int   scale = scales[$urandom_range(0, 5)];
      automatic int   copy = (sf + 3) % SF_CFGS;
      sf_cfg[copy].llr_scale <= 8'(scale);
      sf_cfg[copy].dc_guard  <= DC_GUARD_W'(guard);
      // The first superframe keeps the reset set
      if (sf != 0) arm_set(set_id, draw_eps());
      else set_id = 0;
      @(posedge clk);

      sym = new();
      if (!sym.randomize() with {header == 1;}) $fatal(1, "randomize failed");
      sym.sf_seq = 8'(sf + 3);
      build_expect(sym, scale, guard, MOD_BPSK, 1'b1);
      send_symbol(sym);

      // The next superframe's copy is written while this one's data
      // symbols arrive, and changes neither their scale nor their guard
      sf_cfg[(copy+1)%SF_CFGS].llr_scale <= 8'(scales[$urandom_range(0, 5)]);
      sf_cfg[(copy+1)%SF_CFGS].dc_guard  <= DC_GUARD_W'($urandom_range(0, 15));

      // Verdict up to 8 cycles after the last header soft bit, while the
      // first data symbol is already arriving
      fork
        begin
          while (hdr_queue.size() != 0) @(posedge clk);
          repeat ($urandom_range(0, 7)) @(posedge clk);
          ctrl_dmp_verdict_valid <= 1'b1;
          ctrl_dmp_verdict <= '{ok: ok, modulation: modulation, sf_seq: 8'(sf + 3), n_data: '0};
          @(posedge clk);
          ctrl_dmp_verdict_valid <= 1'b0;
        end
      join_none

      for (int n = 0; n < data_symbols; n++) begin
        sym = new();
        if (!sym.randomize() with {
              header == 0;
              modulation == local:: modulation;
            }) begin
          $fatal(1, "randomize failed");
        end
        sym.sf_seq     = 8'(sf + 3);
        sym.data_index = 10'(n);
        sym.coef_id    = 2'(set_id);
        build_expect(sym, scale, guard, modulation, ok);
        // A midamble set armed while this symbol is on its way, which the
        // next symbol takes
        if (n == 0 && data_symbols > 1) begin
          fork
            begin
              repeat (20) @(posedge clk);
              arm_set((set_id + 1) % 4, draw_eps());
            end
          join_none
          send_symbol(sym);
          set_id = (set_id + 1) % 4;
        end else begin
          send_symbol(sym);
        end
      end
    end

    repeat (60) @(posedge clk);
    if (data_queue.size() != 0 || hdr_queue.size() != 0) fail("symbols missing at the end");
    if (erased_seen != erased_expected) begin
      fail($sformatf("erased events %0d, expected %0d", erased_seen, erased_expected));
    end
    if (drops_seen == 0) fail("no dropped symbol exercised");
    $display("dmp_llr: %0d symbols, %0d drops, %0d LLRs checked", symbols_seen, drops_seen,
             checked_llrs);
    if (errors == 0) $display("TEST PASSED");
    else $error("dmp_llr: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
