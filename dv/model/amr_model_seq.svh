// ============================================================================
// amr_model_seq.svh : known sequences, tone maps, constellations, CRC
// ============================================================================

localparam int N_FFT = 2048;
localparam int N_CP = 256;
localparam int N_SLOT = 2304;
localparam int K_MAX = 560;
localparam int N_ACTIVE = 1120;
localparam int N_PILOT = 56;
localparam int N_DATA_TONE = 1064;
localparam int N_SYNC_TONE = 70;
localparam int MID_PERIOD = 64;
localparam int LLR_PER_BEAT = 48;

localparam int SEED_SYNC = 'h0F3A;
localparam int SEED_TRAIN = 'h2B51;
localparam int SEED_CE = 'h4C27;
localparam int SEED_PILOT = 'h1D63;
localparam int SEED_HDR = 'h6A1F;

class amr_model_seq;

  // ==========================================================================
  // Tables, built once
  // ==========================================================================

  static bit ready = 0;
  static int sync_bit[];
  static int train_bit[];
  static int ce_bit[];
  static int pilot_bit[];
  static int hdr_scr[];
  static int pilot_k[N_PILOT];
  static int data_k[N_DATA_TONE];
  static int active_k[N_ACTIVE];
  static bit is_pilot[int];

  static function void prbs15(int seed, int count, ref int bits[]);
    int state = seed;
    bits = new[count];
    for (int i = 0; i < count; i++) begin
      int b = ((state >> 14) ^ (state >> 13)) & 1;
      state   = ((state << 1) | b) & 'h7FFF;
      bits[i] = b;
    end
  endfunction

  static function void init();
    int p = 0, d = 0, a = 0;
    if (ready) return;
    prbs15(SEED_SYNC, N_SYNC_TONE, sync_bit);
    prbs15(SEED_TRAIN, K_MAX, train_bit);
    prbs15(SEED_CE, N_ACTIVE, ce_bit);
    prbs15(SEED_PILOT, N_PILOT, pilot_bit);
    prbs15(SEED_HDR, N_DATA_TONE, hdr_scr);
    for (int i = 27; i >= 0; i--) pilot_k[p++] = -(10 + 20 * i);
    for (int i = 0; i <= 27; i++) pilot_k[p++] = 10 + 20 * i;
    foreach (pilot_k[i]) is_pilot[pilot_k[i]] = 1;
    for (int k = -K_MAX; k <= K_MAX; k++) begin
      if (k == 0) continue;
      active_k[a++] = k;
      if (!is_pilot.exists(k)) data_k[d++] = k;
    end
    ready = 1;
  endfunction

  static function real bpsk(int b);
    return b ? -1.0 : 1.0;
  endfunction

  // Training value of tone k for the given half, zero off the half
  static function real train_value(int k, bit lower);
    init();
    if (!lower && k >= 1 && k <= K_MAX) return bpsk(train_bit[k-1]);
    if (lower && k <= -1 && k >= -K_MAX) return bpsk(train_bit[-k-1]);
    return 0.0;
  endfunction

  static function real ce_value(int a);
    init();
    return bpsk(ce_bit[a]);
  endfunction

  static function real pilot_value(int p);
    init();
    return bpsk(pilot_bit[p]);
  endfunction

  // ==========================================================================
  // Constellations
  // ==========================================================================

  static function int bits_of(int modulation);
    case (modulation)
      0: return 1;
      1: return 2;
      2: return 4;
      3: return 6;
      4: return 8;
      default: return 10;
    endcase
  endfunction

  static function real qam_scale(int m);
    if (m == 1) return 1.0;
    return 1.0 / $sqrt(2.0 * ((1 << m) - 1) / 3.0);
  endfunction

  // Axis level of Gray bits g (first bit most significant), unscaled
  static function int axis_level(int g, int nb);
    int idx = 0, b = 0;
    for (int i = nb - 1; i >= 0; i--) begin
      b ^= (g >> i) & 1;
      idx |= b << i;
    end
    return (1 << nb) - 1 - 2 * idx;
  endfunction

  // Point of bits[first .. first+m-1]
  static function cplx_r map_point(const ref int bits[], input int first, input int m);
    int gi = 0, gq = 0, h;
    real s = qam_scale(m);
    if (m == 1) return c_make(bpsk(bits[first]), 0.0);
    h = m / 2;
    for (int i = 0; i < h; i++) begin
      gi = (gi << 1) | bits[first+i];
      gq = (gq << 1) | bits[first+h+i];
    end
    return c_make(s * axis_level(gi, h), s * axis_level(gq, h));
  endfunction

  // Max-log LLRs of one tone, positive for bit 0
  static function void llr_tone(cplx_r y, int m, real sigma2, ref real llr[]);
    int  h = (m == 1) ? 1 : m / 2;
    real s = qam_scale(m);
    llr = new[m];
    for (int axis = 0; axis < ((m == 1) ? 1 : 2); axis++) begin
      real v = axis ? y.im : y.re;
      for (int i = 0; i < h; i++) begin
        real d0 = 1.0e300, d1 = 1.0e300;
        for (int g = 0; g < (1 << h); g++) begin
          real lv = s * axis_level(g, h);
          real d = (v - lv) * (v - lv);
          if ((g >> (h - 1 - i)) & 1) begin
            if (d < d1) d1 = d;
          end else begin
            if (d < d0) d0 = d;
          end
        end
        llr[axis*h+i] = (d1 - d0) / sigma2;
      end
    end
  endfunction

  // Nearest constellation point, for EVM
  static function cplx_r slice(cplx_r y, int m);
    real s = qam_scale(m);
    int l;
    cplx_r p;
    if (m == 1) return c_make((y.re >= 0) ? 1.0 : -1.0, 0.0);
    l = 1 << (m / 2);
    p.re = s * slice_axis(y.re / s, l);
    p.im = s * slice_axis(y.im / s, l);
    return p;
  endfunction

  static function real slice_axis(real v, int l);
    int q = 2 * int'($floor((v + l) / 2.0)) - l + 1;
    if (q > l - 1) q = l - 1;
    if (q < -(l - 1)) q = -(l - 1);
    return q;
  endfunction

  // ==========================================================================
  // Header word
  // ==========================================================================

  // CRC-16, polynomial 0x1021, initial 0xFFFF, MSB first over W[63:16]
  static function bit [15:0] crc16(bit [47:0] info);
    bit [15:0] crc = 16'hFFFF;
    for (int i = 47; i >= 0; i--) begin
      bit fb = crc[15] ^ info[i];
      crc = {crc[14:0], 1'b0};
      if (fb) crc ^= 16'h1021;
    end
    return crc;
  endfunction

  static function bit [63:0] header_word(int n_data, int modulation, int far_seq);
    bit [47:0] info;
    info[47:38] = 10'(n_data - 1);
    info[37:35] = 3'(modulation);
    info[34:27] = 8'(far_seq);
    info[26:0]  = '0;
    return {info, crc16(info)};
  endfunction

  // Data slots a superframe frames for an N_DATA value, 0 taken as 1 and
  // a value above 1,024 as 1,024
  static function int framed_n_data(int n_data);
    return (n_data < 1) ? 1 : (n_data > 1024) ? 1024 : n_data;
  endfunction
endclass
