// ============================================================================
// tb.sv : APB register block against the register map
// ============================================================================

module tb;
  import amr_pkg::*;

  import "DPI-C" function int regs_header_count();
  import "DPI-C" function void regs_header_entry(
    input  int index,
    output int offset,
    output int reset,
    output int mask
  );
  import "DPI-C" function int regs_header_count_offset(input int event_index);
  import "DPI-C" function int regs_header_event_count();
  import "DPI-C" function int regs_header_frame_field(
    input  int field,
    output int shift
  );

  localparam int unsigned EVENTS = 20;
  localparam int unsigned LOG_OVERFLOW_BIT = EVENTS;
  localparam int unsigned EV_WIN_DROPPED = 19;
  localparam int unsigned LOG_DEPTH = 16;

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic                   psel = 1'b0;
  logic                   penable = 1'b0;
  logic                   pwrite = 1'b0;
  logic     [       11:0] paddr = '0;
  logic     [       31:0] pwdata = '0;
  logic     [        3:0] pstrb = '0;
  logic     [       31:0] prdata;
  logic                   pready;
  logic                   pslverr;
  cfg_t                   regs_cfg;
  logic                   soft_rst;
  logic                   soft_rst_next;
  logic                   sf_boundary = 1'b0;
  logic                   apply_now = 1'b0;
  logic                   sf_created = 1'b0;
  logic     [        7:0] sf_created_seq = '0;
  cfg_eq_t  [SF_CFGS-1:0] sf_eq;
  cfg_dmp_t [SF_CFGS-1:0] sf_dmp;
  status_t                status = '0;
  events_t                events = '0;
  logic                   win_dropped = 1'b0;
  logic                   irq;

  always #1 clk = ~clk;

  amr_regs dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .s_apb_psel              (psel),
      .s_apb_penable           (penable),
      .s_apb_pwrite            (pwrite),
      .s_apb_paddr             (paddr),
      .s_apb_pwdata            (pwdata),
      .s_apb_pstrb             (pstrb),
      .s_apb_pprot             (3'b000),
      .s_apb_prdata            (prdata),
      .s_apb_pready            (pready),
      .s_apb_pslverr           (pslverr),
      .regs_cfg                (regs_cfg),
      .regs_sf_eq              (sf_eq),
      .regs_sf_dmp             (sf_dmp),
      .regs_soft_rst           (soft_rst),
      .regs_soft_rst_next      (soft_rst_next),
      .ctrl_regs_sf_boundary   (sf_boundary),
      .ctrl_regs_apply_now     (apply_now),
      .ctrl_regs_sf_created    (sf_created),
      .ctrl_regs_sf_created_seq(sf_created_seq),
      .ctrl_regs_status        (status),
      .unit_regs_events        (events),
      .ctrl_regs_win_dropped   (win_dropped),
      .regs_irq                (irq)
  );

  // ==========================================================================
  // Register model, typed from the register map
  // ==========================================================================

  typedef enum {
    K_CONST,
    K_STATUS,
    K_CONTROL,
    K_CONFIG,
    K_W1C,
    K_LOG_DATA,
    K_LOG_STATUS
  } kind_e;

  typedef struct {
    string name;
    int    offset;
    int    reset;
    int    mask;
    kind_e kind;
  } reg_t;

  reg_t map[$] = '{
      '{"ID", 'h000, 'h414D524F, 'hFFFFFFFF, K_CONST},
      '{"VERSION", 'h004, 'h00010000, 'hFFFFFFFF, K_CONST},
      '{"CTRL", 'h008, 0, 'h00000003, K_CONTROL},
      '{"STATUS", 'h00C, 0, 'h0000FF07, K_STATUS},
      '{"IRQ_STATUS", 'h010, 0, 'h001FFFFF, K_W1C},
      '{"IRQ_ENABLE", 'h014, 0, 'h001FFFFF, K_CONTROL},
      '{"LOG_DATA", 'h018, 0, 'h801F00FF, K_LOG_DATA},
      '{"LOG_STATUS", 'h01C, 0, 'h0000011F, K_LOG_STATUS},
      '{"COND_GAIN", 'h040, 'h010C0100, 'h030F0FFF, K_CONFIG},
      '{"COND_LEVEL", 'h044, 'h02040040, 'h0FFF0FFF, K_CONFIG},
      '{"COND_SETTLE", 'h048, 'h00000400, 'h0000FFFF, K_CONFIG},
      '{"DET", 'h050, 'h00302666, 'h00FFFFFF, K_CONFIG},
      '{"EST_CTRL", 'h060, 'h00000401, 'h0000FF01, K_CONFIG},
      '{"EST_BETA", 'h064, 'h8000F000, 'hFFFFFFFF, K_CONFIG},
      '{"EST_CHECK", 'h068, 'h06004000, 'hFFFFFFFF, K_CONFIG},
      '{"FRAME", 'h080, 'h103F0040, 'hFF3F07FF, K_CONFIG},
      '{"LIMITS", 'h084, 'h00001032, 'h0000FFFF, K_CONFIG},
      '{"WATCHDOG", 'h088, 'h00100000, 'h00FFFFFF, K_CONFIG},
      '{"EQ_EVM", 'h090, 'h40002000, 'hFFFFFFFF, K_CONFIG},
      '{"EQ_LOOP", 'h094, 'h01140F28, 'h011F1F3F, K_CONFIG},
      '{"EQ_TIMING", 'h098, 'h00000411, 'h00000FF1, K_CONFIG},
      '{"DMP", 'h0A0, 'h00000410, 'h00000FFF, K_CONFIG},
      '{"EST_EPS", 'h0C0, 0, 'hFFFFFFFF, K_STATUS},
      '{"EST_BETA_RE", 'h0C4, 0, 'hFFFFFFFF, K_STATUS},
      '{"EST_BETA_IM", 'h0C8, 0, 'hFFFFFFFF, K_STATUS},
      '{"EST_REJECT", 'h0CC, 0, 'h0000003F, K_STATUS},
      '{"EST_C11", 'h0D0, 0, 'hFFFFFFFF, K_STATUS},
      '{"EST_C12", 'h0D4, 0, 'hFFFFFFFF, K_STATUS},
      '{"EST_C21", 'h0D8, 0, 'hFFFFFFFF, K_STATUS},
      '{"EST_C22", 'h0DC, 0, 'hFFFFFFFF, K_STATUS},
      '{"EST_NCO_STEP", 'h0E0, 0, 'hFFFFFFFF, K_STATUS},
      '{"EVM", 'h0E4, 0, 'h0000FFFF, K_STATUS},
      '{"LOOP_DELTA", 'h0E8, 0, 'hFFFFFFFF, K_STATUS}
  };

  class regs_model;
    int value[int];
    int staged_active[int];
    longint unsigned count[EVENTS];
    int log_type[$];
    int log_seq[$];
    bit log_overflow;
    int irq_status;

    function void reset();
      foreach (map[i]) begin
        value[map[i].offset] = map[i].reset;
        staged_active[map[i].offset] = map[i].reset;
      end
      foreach (count[i]) count[i] = 0;
      log_type.delete();
      log_seq.delete();
      log_overflow = 0;
      irq_status   = 0;
    endfunction

    // Configuration seen by the units, built from the active register copies
    function cfg_t active_cfg(bit enable);
      cfg_t c = '0;
      int   v;
      v = staged_active['h040];
      c.cond.gain = v[11:0];
      c.cond.dc_shift = v[19:16];
      c.cond.dc_enable = v[24];
      c.cond.gain_step_enable = v[25];
      v = staged_active['h044];
      c.cond.gain_low = v[11:0];
      c.cond.gain_high = v[27:16];
      c.cond.gain_settle = 16'(staged_active['h048]);
      v = staged_active['h050];
      c.det.threshold = v[15:0];
      c.det.plateau_min = v[23:16];
      v = staged_active['h060];
      c.est.window_enable = v[0];
      c.est.weak_shift = v[15:8];
      v = staged_active['h064];
      c.est.im_beta_max = v[15:0];
      c.est.image_max = v[31:16];
      v = staged_active['h068];
      c.est.spread_max = v[15:0];
      c.est.offset_max = v[31:16];
      v = staged_active['h080];
      c.ctrl.n_data = v[10:0];
      c.ctrl.mod_mask = v[21:16];
      c.ctrl.backoff = v[31:24];
      v = staged_active['h084];
      c.ctrl.holdover_max = v[3:0];
      c.ctrl.hdr_fail_max = v[7:4];
      c.ctrl.evm_loss_count = v[15:8];
      c.ctrl.watchdog = 24'(staged_active['h088]);
      v = staged_active['h090];
      c.eq.evm_erase = v[15:0];
      c.eq.evm_loss = v[31:16];
      v = staged_active['h094];
      c.eq.min_pilots = v[5:0];
      c.eq.loop_kp = v[12:8];
      c.eq.loop_ki = v[20:16];
      c.eq.smooth_enable = v[24];
      v = staged_active['h098];
      c.eq.timing_enable = v[0];
      c.eq.timing_kt = v[7:4];
      c.eq.timing_kr = v[11:8];
      v = staged_active['h0A0];
      c.dmp.llr_scale = v[7:0];
      c.dmp.dc_guard = v[11:8];
      c.ctrl.enable = enable;
      return c;
    endfunction

    function void copy_staged();
      foreach (map[i])
      if (map[i].kind == K_CONFIG) staged_active[map[i].offset] = value[map[i].offset];
    endfunction
  endclass

  regs_model model = new();
  cfg_t copies_at_reset;
  int errors = 0;
  int checks = 0;

  function automatic void fail(string text);
    $error("%s", text);
    errors++;
  endfunction

  // SOFT_RST takes at every edge out of reset the value that
  // regs_soft_rst_next showed before it
  logic next_at_edge;
  bit   next_taken = 1'b0;

  always @(posedge clk) begin
    next_at_edge = soft_rst_next;
    next_taken   = (rst_n === 1'b1);
  end

  always @(negedge clk) begin
    if (next_taken && rst_n === 1'b1 && soft_rst !== next_at_edge)
      fail($sformatf("SOFT_RST %b after an edge before which its next value was %b", soft_rst,
                     next_at_edge));
  end

  function automatic int find_reg(int offset);
    foreach (map[i]) if (map[i].offset == offset) return i;
    return -1;
  endfunction

  // ==========================================================================
  // APB master
  // ==========================================================================

  task automatic apb(input bit write, input int addr, input int data, input bit [3:0] strb,
                     output int rdata, output bit err);
    int waits = 0;
    repeat ($urandom_range(0, 2)) @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = 12'(addr);
    pwdata  = write ? data : $urandom;
    pstrb   = write ? strb : 4'b0000;
    @(negedge clk);
    penable = 1'b1;
    // Sample at the edge that ends the access phase
    @(posedge clk);
    while (!pready) begin
      @(posedge clk);
      if (++waits > 50) fail("PREADY stuck low");
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    checks++;
  endtask

  task automatic write_reg(int addr, int data, bit [3:0] strb = 4'hF, bit expect_err = 0);
    int r;
    bit err;
    apb(1, addr, data, strb, r, err);
    if (err != expect_err)
      fail($sformatf("write %03h: PSLVERR %0d, expected %0d", addr, err, expect_err));
  endtask

  task automatic read_reg(int addr, output int data, input bit expect_err = 0);
    bit err;
    apb(0, addr, 0, 0, data, err);
    if (err != expect_err)
      fail($sformatf("read %03h: PSLVERR %0d, expected %0d", addr, err, expect_err));
  endtask

  task automatic expect_reg(int addr, int expected, string what);
    int data;
    read_reg(addr, data);
    if (data !== expected)
      fail($sformatf("%s: %03h reads %08h, expected %08h", what, addr, data, expected));
  endtask

  task automatic check_cfg(bit enable, string what);
    cfg_t expected = model.active_cfg(enable);
    if (regs_cfg !== expected)
      fail($sformatf("%s: configuration %p, expected %p", what, regs_cfg, expected));
  endtask

  task automatic check_copies(cfg_t expected[SF_CFGS], string what);
    for (int i = 0; i < SF_CFGS; i++) begin
      checks++;
      if (sf_eq[i] !== expected[i].eq || sf_dmp[i] !== expected[i].dmp)
        fail($sformatf(
             "%s: copy %0d holds %p %p, expected %p %p",
             what,
             i,
             sf_eq[i],
             sf_dmp[i],
             expected[i].eq,
             expected[i].dmp
             ));
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic do_reset();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (pready !== 1'b0) fail("PREADY high in reset");
    rst_n = 1'b1;
    model.reset();
  endtask

  // The header's table against the map, then against the hardware
  task automatic header_and_reset_values();
    int n = regs_header_count();
    int shift;
    int mask;
    if (n != map.size()) fail($sformatf("header lists %0d registers, map %0d", n, map.size()));
    for (int i = 0; i < n && i < map.size(); i++) begin
      int offset, reset, fields;
      regs_header_entry(i, offset, reset, fields);
      if (offset != map[i].offset || reset != map[i].reset || fields != map[i].mask) begin
        fail($sformatf(
             "header %s: %03h %08h %08h, map %03h %08h %08h",
             map[i].name,
             offset,
             reset,
             fields,
             map[i].offset,
             map[i].reset,
             map[i].mask
             ));
      end
      expect_reg(offset, reset, {"reset value of ", map[i].name});
    end
    if (regs_header_event_count() != EVENTS) fail("header event count");
    for (int e = 0; e < EVENTS; e++) begin
      if (regs_header_count_offset(e) != 'h100 + 4 * e) fail("header counter offset");
      expect_reg('h100 + 4 * e, 0, "counter reset");
    end
    mask = regs_header_frame_field(0, shift);
    if (mask != 'h7FF || shift != 0) fail("header N_DATA field");
    mask = regs_header_frame_field(2, shift);
    if (mask != 'hFF000000 || shift != 24) fail("header BACKOFF field");
    check_cfg(0, "after reset");
    if (soft_rst !== 1'b0 || irq !== 1'b0) fail("soft reset or irq set after reset");
  endtask

  // A creation report writes the copy of its sf_seq, and no other, with the
  // groups active in the cycle before the report. The boundary of a
  // superframe created from a detection comes with the report, and one
  // cycle ahead of it is still too late for the copy.
  task automatic superframe_copies();
    cfg_t expected[SF_CFGS];
    cfg_t older;
    int   lead;
    int   seq;
    foreach (expected[i]) expected[i] = copies_at_reset;
    check_copies(expected, "copies before any superframe");
    for (int round = 0; round < 16; round++) begin
      seq  = $urandom_range(0, 255);
      lead = round % 4;
      foreach (map[i]) begin
        if (map[i].offset inside {'h090, 'h094, 'h098, 'h0A0}) begin
          int data = $urandom;
          write_reg(map[i].offset, data);
          model.value[map[i].offset] = data & map[i].mask;
        end
      end
      older = model.active_cfg(0);
      @(negedge clk);
      sf_boundary = 1'b1;
      if (lead == 0) begin
        sf_created     = 1'b1;
        sf_created_seq = 8'(seq);
      end
      @(negedge clk);
      sf_boundary = 1'b0;
      sf_created  = 1'b0;
      model.copy_staged();
      if (lead != 0) begin
        repeat (lead - 1) @(negedge clk);
        sf_created     = 1'b1;
        sf_created_seq = 8'(seq);
        @(negedge clk);
        sf_created = 1'b0;
      end
      expected[seq%SF_CFGS] = lead >= 2 ? model.active_cfg(0) : older;
      check_copies(expected, $sformatf("report %0d cycles after the boundary", lead));
    end
  endtask

  // Random writes with random strobes, shadowed until a boundary
  task automatic read_write_and_shadow();
    // Every register once in map order, then random ones
    for (int round = 0; round < map.size() + 40; round++) begin
      int i = round < map.size() ? round : $urandom_range(0, map.size() - 1);
      int data = $urandom;
      bit [3:0] strb = 4'($urandom_range(0, 15));
      int smask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
      case (map[i].kind)
        K_CONFIG: begin
          write_reg(map[i].offset, data, strb);
          model.value[map[i].offset] = ((model.value[map[i].offset] & ~smask) | (data & smask))
                                     & map[i].mask;
        end
        K_CONST, K_STATUS, K_LOG_DATA: write_reg(map[i].offset, data, strb, 1);
        default: ;
      endcase
      if (map[i].kind == K_CONFIG)
        expect_reg(map[i].offset, model.value[map[i].offset], map[i].name);
    end
    // Nothing reaches the units before a boundary
    check_cfg(0, "before the boundary");
    @(negedge clk);
    sf_boundary = 1'b1;
    @(negedge clk);
    sf_boundary = 1'b0;
    model.copy_staged();
    check_cfg(0, "after the boundary");

    // Immediate while disabled or searching
    apply_now = 1'b1;
    write_reg('h080, 'h050A0123);
    model.value['h080] = 'h050A0123 & 'hFF3F07FF;
    @(negedge clk);
    model.copy_staged();
    check_cfg(0, "apply now");
    apply_now = 1'b0;

    // A boundary in the access cycle of a write copies the older value
    psel = 1'b1;
    pwrite = 1'b1;
    paddr = 12'h0A0;
    pwdata = 32'h77;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    sf_boundary = 1'b1;
    model.copy_staged();
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    sf_boundary = 1'b0;
    model.value['h0A0] = 'h77;
    check_cfg(0, "boundary in the write cycle");
    sf_boundary = 1'b1;
    @(negedge clk);
    sf_boundary = 1'b0;
    model.copy_staged();
    check_cfg(0, "next boundary");

    superframe_copies();

    // Control register
    write_reg('h008, 3);
    if (soft_rst !== 1'b1 || regs_cfg.ctrl.enable !== 1'b1) fail("control bits not applied");
    repeat (20) @(negedge clk);
    if (soft_rst !== 1'b1) fail("soft reset bit did not hold");
    write_reg('h008, 1, 4'b0010);
    if (soft_rst !== 1'b1) fail("strobe ignored on control");
    write_reg('h008, 0);
    if (soft_rst !== 1'b0 || regs_cfg.ctrl.enable !== 1'b0) fail("control bits not cleared");
  endtask

  task automatic unmapped();
    for (int round = 0; round < 30; round++) begin
      int addr = $urandom_range(0, 'hFFF);
      int data;
      if (find_reg(addr) >= 0 || (addr >= 'h100 && addr < 'h100 + 4 * EVENTS && addr % 4 == 0))
        continue;
      read_reg(addr, data, 1);
      if (data != 0) fail("unmapped read returned data");
      write_reg(addr, $urandom, 4'hF, 1);
    end
    // A write to a read-only register leaves it unchanged
    write_reg('h000, 0, 4'hF, 1);
    expect_reg('h000, 'h414D524F, "ID after a write");
  endtask

  task automatic status_fields();
    for (int round = 0; round < 5; round++) begin
      status_t s;
      s = status_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      s.state = ctrl_state_e'($urandom_range(0, 4));
      status = s;
      expect_reg('h00C, {16'd0, s.sf_seq, 5'd0, s.state}, "STATUS");
      expect_reg('h0C0, {s.est.eps_frac, s.est.eps_hat}, "EST_EPS");
      expect_reg('h0C4, 32'(s.est.beta_re), "EST_BETA_RE");
      expect_reg('h0C8, 32'(s.est.beta_im), "EST_BETA_IM");
      expect_reg('h0CC, 32'(s.est.reject), "EST_REJECT");
      expect_reg('h0D0, 32'(s.est.set.c11), "EST_C11");
      expect_reg('h0D4, 32'(s.est.set.c12), "EST_C12");
      expect_reg('h0D8, 32'(s.est.set.c21), "EST_C21");
      expect_reg('h0DC, 32'(s.est.set.c22), "EST_C22");
      expect_reg('h0E0, s.est.set.nco_step, "EST_NCO_STEP");
      expect_reg('h0E4, 32'(s.evm), "EVM");
      expect_reg('h0E8, s.loop_delta, "LOOP_DELTA");
    end
    status = '0;
  endtask

  // Pulse one event field for a cycle
  function automatic events_t one_event(int e, int sat_lanes = 1);
    events_t v = '0;
    case (e)
      0: v.sat_lanes = 8'(sat_lanes);
      1: v.gain_step = 1;
      2: v.sync_found = 1;
      3: v.est_done = 1;
      4: v.est_rejected = 1;
      5: v.dly_corrected = 1;
      6: v.dly_uncorrectable = 1;
      7: v.fft_overflow = 1;
      8: v.ch_corrected = 1;
      9: v.ch_uncorrectable = 1;
      10: v.ch_refresh_skipped = 1;
      11: v.sym_erased = 1;
      12: v.hdr_ok = 1;
      13: v.hdr_fail = 1;
      14: v.slip = 1;
      15: v.sym_delivered = 1;
      16: v.sym_dropped = 1;
      17: v.lock_lost = 1;
      18: v.watchdog = 1;
      default: ;
    endcase
    return v;
  endfunction

  function automatic bit logged(int e);
    return e inside {4, 6, 7, 9, 10, 13, 14, 16, 17, 18, 19};
  endfunction

  task automatic counters_and_irq();
    int data;
    // Random events; every field counted, saturated lanes counted per sample
    write_reg('h014, 'h1FFFFF);
    for (int cycle = 0; cycle < 400; cycle++) begin
      events_t v = events_t'({$urandom, $urandom}) & events_t'({$urandom, $urandom});
      bit      w = 1'($urandom_range(3) == 0);
      @(negedge clk);
      events = v;
      win_dropped = w;
      model.count[0] += $countones(v.sat_lanes);
      for (int e = 1; e < EVENTS; e++) model.count[e] += $countones(one_event(e) & v);
      model.count[EV_WIN_DROPPED] += w;
      for (int e = 0; e < EVENTS; e++)
      if ((one_event(e, 8'hFF) & v) != 0) model.irq_status |= 1 << e;
      if (w) model.irq_status |= 1 << EV_WIN_DROPPED;
    end
    @(negedge clk);
    events = '0;
    win_dropped = 1'b0;
    repeat (3) @(negedge clk);
    for (int e = 0; e < EVENTS; e++)
      expect_reg('h100 + 4 * e, int'(model.count[e]), $sformatf("counter %0d", e));
    if (irq !== 1'b1) fail("irq low with enabled status bits");
    read_reg('h010, data);
    if ((data & 'hFFFFF) != model.irq_status)
      fail($sformatf("IRQ_STATUS %05h, expected %05h", data, model.irq_status));

    // Clearing by writing, and a clear that meets an event keeps the event
    write_reg('h100 + 4 * 3, 'h1234);
    expect_reg('h100 + 4 * 3, 0, "cleared counter");
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = 12'h100 + 4 * 12;
    pwdata = 0;
    pstrb  = 4'hF;
    events = one_event(12);
    @(negedge clk);
    events  = '0;
    penable = 1'b1;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    repeat (2) @(negedge clk);
    expect_reg('h100 + 4 * 12, 1, "clear meeting an event");

    // Saturation at all ones
    force dut.u_counters.count_apb_value[2] = 32'hFFFF_FFFE;
    @(negedge clk);
    release dut.u_counters.count_apb_value[2];
    repeat (3) begin
      @(negedge clk);
      events = one_event(2);
    end
    @(negedge clk);
    events = '0;
    repeat (3) @(negedge clk);
    expect_reg('h100 + 4 * 2, 'hFFFF_FFFF, "saturated counter");

    // Write one to clear, with a bit set again in the same cycle
    write_reg('h010, 'h1FFFFF);
    repeat (2) @(negedge clk);
    expect_reg('h010, 0, "IRQ_STATUS after clearing");
    if (irq !== 1'b0) begin
      repeat (2) @(negedge clk);
      if (irq !== 1'b0) fail("irq high with no status");
    end
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = 12'h010;
    pwdata = 1 << 13;
    pstrb  = 4'hF;
    events = one_event(13);
    @(negedge clk);
    events  = '0;
    penable = 1'b1;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    repeat (2) @(negedge clk);
    // The hdr_fail entry may find the log full, so the overflow bit is left out
    read_reg('h010, data);
    if ((data & 'hFFFFF) != 1 << 13) fail($sformatf("W1C meeting an event: %05h", data));
    // Byte strobes limit the clear
    write_reg('h010, 'h1FFFFF, 4'b0000);
    read_reg('h010, data);
    if ((data & 'hFFFFF) != 1 << 13) fail($sformatf("W1C without strobes: %05h", data));
    write_reg('h014, 0);
    repeat (2) @(negedge clk);
    if (irq !== 1'b0) fail("irq high while disabled");
    write_reg('h010, 'h1FFFFF);
  endtask

  task automatic error_log();
    int data;
    int expected_type[$];
    int expected_seq [$];
    // Drain whatever the random phase logged
    for (int i = 0; i < 40; i++) begin
      read_reg('h018, data);
      if (!data[31]) break;
    end
    write_reg('h01C, 'h100);
    expect_reg('h01C, 0, "log empty");
    expect_reg('h018, 0, "empty log read");

    // Typed entries in order, with the superframe number of the moment
    for (int i = 0; i < 10; i++) begin
      int e;
      do e = $urandom_range(0, EVENTS - 1); while (!logged(e));
      status.sf_seq = 8'($urandom);
      @(negedge clk);
      events = one_event(e) | one_event(3);
      win_dropped = (e == EV_WIN_DROPPED);
      @(negedge clk);
      events = '0;
      win_dropped = 1'b0;
      repeat (3) @(negedge clk);
      expected_type.push_back(e);
      expected_seq.push_back(status.sf_seq);
    end
    expect_reg('h01C, 10, "log level");
    foreach (expected_type[i]) begin
      expect_reg('h018, {1'b1, 10'd0, 5'(expected_type[i]), 8'd0, 8'(expected_seq[i])}, $sformatf(
                 "log entry %0d", i));
    end
    expect_reg('h018, 0, "log drained");

    // Overflow: the entry that finds the log full is dropped and flagged
    for (int i = 0; i < LOG_DEPTH + 3; i++) begin
      @(negedge clk);
      events = one_event(17);
      @(negedge clk);
      events = '0;
      repeat (2) @(negedge clk);
    end
    repeat (3) @(negedge clk);
    expect_reg('h01C, 'h100 | LOG_DEPTH, "log full with overflow");
    read_reg('h010, data);
    if (!data[LOG_OVERFLOW_BIT]) fail("no overflow interrupt");
    write_reg('h01C, 'h100);
    expect_reg('h01C, LOG_DEPTH, "overflow cleared");
    for (int i = 0; i < LOG_DEPTH; i++) begin
      read_reg('h018, data);
      if (data[31] != 1'b1 || data[20:16] != 17) fail("overflowed log content");
    end
    expect_reg('h01C, 0, "log empty again");
  endtask

  // rst_n alone in mid-traffic, and an access in the first cycle after it
  task automatic reset_in_traffic();
    int data;
    write_reg('h080, 'h01020304);
    write_reg('h008, 'h2);
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = 12'h080;
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b0;
    #0.5;
    if (pready !== 1'b0) fail("PREADY high in reset");
    @(negedge clk);
    if (pready !== 1'b0 || soft_rst !== 1'b0) fail("outputs active in reset");
    psel = 1'b0;
    penable = 1'b0;
    rst_n = 1'b1;
    model.reset();
    // Setup in the first cycle out of reset, access in the next
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = 12'h080;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    if (pready !== 1'b1) fail("PREADY low in the first access after reset");
    if (prdata !== 32'h103F0040 || pslverr !== 1'b0) fail($sformatf("first read %08h", prdata));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    expect_reg('h008, 0, "control after reset");
    check_cfg(0, "after reset in traffic");

    // Setup inside reset, access in the first cycle after it
    write_reg('h080, 'h01020304);
    rst_n  = 1'b0;
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = 12'h080;
    repeat (2) @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    model.reset();
    begin
      int waits = 0;
      @(posedge clk);
      while (!pready) begin
        @(posedge clk);
        if (++waits > 50) fail("PREADY stuck low after reset");
      end
    end
    if (prdata !== model.value['h080] || pslverr !== 1'b0)
      fail($sformatf("access begun in reset read %08h, PSLVERR %0d", prdata, pslverr));
    checks++;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    check_cfg(0, "after an access begun in reset");
  endtask

  initial begin
    do_reset();
    copies_at_reset = model.active_cfg(0);
    @(negedge clk);
    header_and_reset_values();
    read_write_and_shadow();
    unmapped();
    status_fields();
    counters_and_irq();
    error_log();
    reset_in_traffic();
    $display("%0d accesses, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

  initial begin
    repeat (50_000) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
